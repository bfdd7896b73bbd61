// Response slot ring of one stream
//
// A slot is taken at acceptance, filled once by whichever unit answers the
// request, and leaves on the response channel when it is the oldest slot and
// filled. Slots are used in ring order, so responses leave in acceptance order
// while the engine may fill them in any order. Pages are stored only by a write
// with a nonzero count and are masked by the count on the way out, so writers
// that never carry pages stay off the page registers.
module tkv_rsp_slots
  import tkv_pkg::*;
#(
    parameter int unsigned TAG_W = 8,
    parameter int unsigned RSP_SLOTS = 2,
    parameter int unsigned WRITERS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation at acceptance
    input  logic              i_alloc,
    input  logic  [TAG_W-1:0] i_alloc_tag,
    output slot_t             o_alloc_slot,
    output logic              o_free_next,

    // Slot writes, already filtered to this stream
    input rsp_wr_t [WRITERS-1:0] i_wr,

    // Response channel
    output logic                                        o_rsp_valid,
    input  logic                                        i_rsp_ready,
    output logic    [        TAG_W-1:0]                 o_rsp_tag,
    output status_e                                     o_rsp_status,
    output count_t                                      o_rsp_count,
    output logic    [TKV_BATCH_MAX-1:0][TKV_PAGE_W-1:0] o_rsp_page,

    output logic o_pending
);

  localparam int unsigned INDEX_W = (RSP_SLOTS > 1) ? $clog2(RSP_SLOTS) : 1;
  localparam logic [INDEX_W-1:0] LAST_SLOT = INDEX_W'(RSP_SLOTS - 1);

  typedef logic [TKV_BATCH_MAX-1:0][TKV_PAGE_W-1:0] pages_t;

  // Ring state
  logic    [  INDEX_W-1:0]              head_r;
  logic    [  INDEX_W-1:0]              head_nxt;
  logic    [  INDEX_W-1:0]              tail_r;
  logic    [  INDEX_W-1:0]              tail_nxt;
  logic    [RSP_SLOTS-1:0]              used_r;
  logic    [RSP_SLOTS-1:0]              used_nxt;
  logic    [RSP_SLOTS-1:0]              filled_r;
  logic    [RSP_SLOTS-1:0]              filled_nxt;

  // Slot payload, not reset
  logic    [RSP_SLOTS-1:0][  TAG_W-1:0] tag_r;
  status_e [RSP_SLOTS-1:0]              status_r;
  count_t  [RSP_SLOTS-1:0]              count_r;
  pages_t  [RSP_SLOTS-1:0]              page_r;

  logic                                 release_head;
  logic    [RSP_SLOTS-1:0][WRITERS-1:0] write_hit;
  logic    [RSP_SLOTS-1:0][WRITERS-1:0] page_hit;
  status_e [RSP_SLOTS-1:0]              write_status;
  count_t  [RSP_SLOTS-1:0]              write_count;
  pages_t  [RSP_SLOTS-1:0]              write_page;
  logic    [RSP_SLOTS-1:0]              write_en;
  logic    [RSP_SLOTS-1:0]              page_en;

  function automatic logic [INDEX_W-1:0] next_index(input logic [INDEX_W-1:0] index);
    return (index == LAST_SLOT) ? '0 : index + INDEX_W'(1);
  endfunction

  assign release_head = o_rsp_valid && i_rsp_ready;

  // Slot writes
  //
  // At most one writer hits a slot in a cycle, so the write data is an AND-OR
  // of the hits. A write with a count of zero leaves the page registers alone,
  // because the output masks every page at and beyond the count.
  always_comb begin
    for (int j = 0; j < RSP_SLOTS; j++) begin
      write_status[j] = status_e'('0);
      write_count[j]  = '0;
      write_page[j]   = '0;
      for (int w = 0; w < WRITERS; w++) begin
        write_hit[j][w] = i_wr[w].valid && (i_wr[w].slot == slot_t'(j));
        page_hit[j][w] = write_hit[j][w] && (i_wr[w].count != '0);
        write_status[j] =
            status_e'(write_status[j] | (i_wr[w].status & {$bits(status_e) {write_hit[j][w]}}));
        write_count[j] = write_count[j] | (i_wr[w].count & {TKV_COUNT_W{write_hit[j][w]}});
        write_page[j] = write_page[j] | (i_wr[w].page & {$bits(pages_t) {page_hit[j][w]}});
      end
      write_en[j] = |write_hit[j];
      page_en[j]  = |page_hit[j];
    end
  end

  // Ring update: release, then allocation, then writes
  always_comb begin
    head_nxt   = head_r;
    tail_nxt   = tail_r;
    used_nxt   = used_r;
    filled_nxt = filled_r;

    if (release_head) begin
      used_nxt[head_r]   = 1'b0;
      filled_nxt[head_r] = 1'b0;
      head_nxt           = next_index(head_r);
    end

    if (i_alloc) begin
      used_nxt[tail_r] = 1'b1;
      tail_nxt         = next_index(tail_r);
    end

    for (int j = 0; j < RSP_SLOTS; j++) begin
      if (write_en[j]) filled_nxt[j] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r   <= '0;
      tail_r   <= '0;
      used_r   <= '0;
      filled_r <= '0;
    end else begin
      head_r   <= head_nxt;
      tail_r   <= tail_nxt;
      used_r   <= used_nxt;
      filled_r <= filled_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) tag_r[tail_r] <= i_alloc_tag;
    for (int j = 0; j < RSP_SLOTS; j++) begin
      if (write_en[j]) begin
        status_r[j] <= write_status[j];
        count_r[j]  <= write_count[j];
      end
      if (page_en[j]) page_r[j] <= write_page[j];
    end
  end

  // The tail slot is free unless the ring is full, and a full ring frees its
  // head, which is the tail, when the head response is taken.
  assign o_alloc_slot = slot_t'(tail_r);
  assign o_free_next  = !used_r[tail_r] || release_head;
  assign o_pending    = |(used_r & ~filled_r);

  assign o_rsp_valid  = used_r[head_r] && filled_r[head_r];
  assign o_rsp_tag    = tag_r[head_r];
  assign o_rsp_status = status_r[head_r];
  assign o_rsp_count  = count_r[head_r];

  // Pages at and beyond the count read as zero. The mask is folded into the
  // head select, so each page bit costs one AND-OR over the slots.
  always_comb begin
    o_rsp_page = '0;
    for (int e = 0; e < TKV_BATCH_MAX; e++) begin
      for (int j = 0; j < RSP_SLOTS; j++) begin
        if ((head_r == INDEX_W'(j)) && (count_t'(e) < count_r[j])) begin
          o_rsp_page[e] = o_rsp_page[e] | page_r[j][e];
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar j = 0; j < RSP_SLOTS; j++) begin : g_check
    a_one_writer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_hit[j]));

    a_write_live_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     write_en[j] |-> (used_r[j] || (i_alloc && (tail_r == INDEX_W'(j)))) &&
                                     !filled_r[j]);
  end

  if (RSP_SLOTS < (1 << TKV_SLOT_W)) begin : g_check_range
    for (genvar w = 0; w < WRITERS; w++) begin : g_writer
      a_write_slot_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       i_wr[w].valid |-> i_wr[w].slot < slot_t'(RSP_SLOTS));
    end
  end

  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !used_r[tail_r]);

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp_tag
  ) && $stable(
      o_rsp_status
  ) && $stable(
      o_rsp_count
  ) && $stable(
      o_rsp_page
  ));
  // Acceptance order and contents
  // We number every allocation and keep the write of every slot beside the
  // ring, so a response must be the oldest request and carry exactly its own
  // write, with the pages beyond the count at zero.
  logic    [RSP_SLOTS-1:0][RSP_SLOTS:0] order_num_r;
  logic    [  RSP_SLOTS:0]              in_num_r;
  logic    [  RSP_SLOTS:0]              out_num_r;
  status_e [RSP_SLOTS-1:0]              seen_status_r;
  count_t  [RSP_SLOTS-1:0]              seen_count_r;
  pages_t  [RSP_SLOTS-1:0]              seen_page_r;
  logic                                 rsp_seen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_num_r  <= '0;
      out_num_r <= '0;
    end else begin
      in_num_r  <= in_num_r + (RSP_SLOTS + 1)'(i_alloc);
      out_num_r <= out_num_r + (RSP_SLOTS + 1)'(release_head);
    end
    if (i_alloc) order_num_r[tail_r] <= in_num_r;
    for (int j = 0; j < RSP_SLOTS; j++) begin
      for (int w = 0; w < WRITERS; w++) begin
        if (write_hit[j][w]) begin
          seen_status_r[j] <= i_wr[w].status;
          seen_count_r[j]  <= i_wr[w].count;
          seen_page_r[j]   <= i_wr[w].page;
        end
      end
    end
  end

  always_comb begin
    rsp_seen = (o_rsp_status == seen_status_r[head_r]) && (o_rsp_count == seen_count_r[head_r]);
    for (int e = 0; e < TKV_BATCH_MAX; e++) begin
      if (count_t'(e) < seen_count_r[head_r]) begin
        rsp_seen = rsp_seen && (o_rsp_page[e] == seen_page_r[head_r][e]);
      end else begin
        rsp_seen = rsp_seen && (o_rsp_page[e] == '0);
      end
    end
  end

  a_rsp_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rsp_valid |-> order_num_r[head_r] == out_num_r);

  a_rsp_written_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> rsp_seen);

  a_oldest_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (in_num_r != out_num_r) && filled_r[head_r] |-> o_rsp_valid);
`endif

endmodule
