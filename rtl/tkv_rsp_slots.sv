// Response slot ring of one stream
//
// A slot is taken at acceptance, filled once by whichever unit answers the
// request, and leaves on the response channel when it is the oldest slot and
// filled. Slots are used in ring order, so responses leave in acceptance order
// while the engine may fill them in any order. Only one writer carries pages,
// and a per-slot flag says whether the slot's pages were loaded by the last
// write, so the head select needs no compare against the count.
module tkv_rsp_slots
  import tkv_pkg::*;
#(
    parameter int unsigned TAG_W = 8,
    parameter int unsigned RSP_SLOTS = 2,
    parameter int unsigned WRITERS = 3,
    parameter int unsigned PAGE_WRITER = 1,
    // Writer that only answers the slot taken in the same cycle, or WRITERS
    // for none
    parameter int unsigned ALLOC_WRITER = WRITERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation at acceptance
    input  logic              i_alloc,
    input  logic  [TAG_W-1:0] i_alloc_tag,
    output slot_t             o_alloc_slot,
    output logic              o_slot_free,

    // Slot writes, already filtered to this stream
    input rsp_wr_t [WRITERS-1:0] i_wr,

    // Response channel
    output logic                                        o_rsp_valid,
    input  logic                                        i_rsp_ready,
    output logic    [        TAG_W-1:0]                 o_rsp_tag,
    output status_e                                     o_rsp_status,
    output count_t                                      o_rsp_count,
    output logic    [TKV_BATCH_MAX-1:0][TKV_PAGE_W-1:0] o_rsp_page,

    // A slot taken before this cycle and not yet written, as it will stand in
    // the next cycle
    output logic o_pending
);

  localparam int unsigned INDEX_W = (RSP_SLOTS > 1) ? $clog2(RSP_SLOTS) : 1;
  localparam logic [INDEX_W-1:0] LAST_SLOT = INDEX_W'(RSP_SLOTS - 1);
  localparam logic [WRITERS-1:0] ALLOC_MASK = (ALLOC_WRITER < WRITERS) ?
      WRITERS'(1) << ALLOC_WRITER : '0;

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
  logic    [RSP_SLOTS-1:0]              pages_r;
  logic    [RSP_SLOTS-1:0]              pages_nxt;

  // Slot payload, not reset
  logic    [RSP_SLOTS-1:0][  TAG_W-1:0] tag_r;
  status_e [RSP_SLOTS-1:0]              status_r;
  count_t  [RSP_SLOTS-1:0]              count_r;
  pages_t  [RSP_SLOTS-1:0]              page_r;

  logic                                 release_head;
  logic    [RSP_SLOTS-1:0][WRITERS-1:0] write_hit;
  status_e [RSP_SLOTS-1:0]              write_status;
  count_t  [RSP_SLOTS-1:0]              write_count;
  logic    [RSP_SLOTS-1:0]              write_en;
  logic    [RSP_SLOTS-1:0]              page_en;
  logic    [RSP_SLOTS-1:0]              kept;
  logic    [RSP_SLOTS-1:0]              answered;

  function automatic logic [INDEX_W-1:0] next_index(input logic [INDEX_W-1:0] index);
    return (index == LAST_SLOT) ? '0 : index + INDEX_W'(1);
  endfunction

  assign release_head = o_rsp_valid && i_rsp_ready;

  // Slot writes
  //
  // At most one writer hits a slot in a cycle, so status and count are an
  // AND-OR of the hits. The page registers have the page writer alone and
  // load on its writes with a nonzero count.
  always_comb begin
    for (int j = 0; j < RSP_SLOTS; j++) begin
      write_status[j] = status_e'('0);
      write_count[j]  = '0;
      for (int w = 0; w < WRITERS; w++) begin
        write_hit[j][w] = i_wr[w].valid && (i_wr[w].slot == slot_t'(j));
        write_status[j] =
            status_e'(write_status[j] | (i_wr[w].status & {$bits(status_e) {write_hit[j][w]}}));
        write_count[j] = write_count[j] | (i_wr[w].count & {TKV_COUNT_W{write_hit[j][w]}});
      end
      write_en[j] = |write_hit[j];
      page_en[j]  = write_hit[j][PAGE_WRITER] && (i_wr[PAGE_WRITER].count != '0);
    end
  end

  // Ring update: release, then allocation, then writes
  always_comb begin
    head_nxt   = head_r;
    tail_nxt   = tail_r;
    used_nxt   = used_r;
    filled_nxt = filled_r;
    pages_nxt  = pages_r;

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
      if (write_en[j]) begin
        filled_nxt[j] = 1'b1;
        pages_nxt[j]  = page_en[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r   <= '0;
      tail_r   <= '0;
      used_r   <= '0;
      filled_r <= '0;
      pages_r  <= '0;
    end else begin
      head_r   <= head_nxt;
      tail_r   <= tail_nxt;
      used_r   <= used_nxt;
      filled_r <= filled_nxt;
      pages_r  <= pages_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) tag_r[tail_r] <= i_alloc_tag;
    for (int j = 0; j < RSP_SLOTS; j++) begin
      if (write_en[j]) begin
        status_r[j] <= write_status[j];
        count_r[j]  <= write_count[j];
      end
      if (page_en[j]) page_r[j] <= i_wr[PAGE_WRITER].page;
    end
  end

  // The tail slot is free unless the ring is full. A slot released in this
  // cycle is counted free from the next one.
  assign o_alloc_slot = slot_t'(tail_r);
  assign o_slot_free  = !used_r[tail_r];

  // Pending slots of the next cycle, without the slot taken now and without
  // the writer that answers at acceptance. That writer can only hit the slot
  // taken now, which is left out anyway, so dropping it changes no value and
  // keeps the decode of the accepted payload off the flag.
  always_comb begin
    for (int j = 0; j < RSP_SLOTS; j++) begin
      kept[j]     = used_r[j] && !(release_head && (head_r == INDEX_W'(j)));
      answered[j] = filled_r[j] || ((write_hit[j] & ~ALLOC_MASK) != '0);
    end
  end

  assign o_pending = |(kept & ~answered);

  assign o_rsp_valid  = used_r[head_r] && filled_r[head_r];
  assign o_rsp_tag    = tag_r[head_r];
  assign o_rsp_status = status_r[head_r];
  assign o_rsp_count  = count_r[head_r];

  // A response without pages reads zero through the flag, and entries at and
  // beyond the count were written as zero by the page writer.
  always_comb begin
    o_rsp_page = '0;
    for (int j = 0; j < RSP_SLOTS; j++) begin
      if ((head_r == INDEX_W'(j)) && pages_r[j]) begin
        o_rsp_page = o_rsp_page | page_r[j];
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

  // Only the page writer writes a count, and no page at or beyond it
  for (genvar w = 0; w < WRITERS; w++) begin : g_check_pages
    if (w == PAGE_WRITER) begin : g_page_writer
      for (genvar e = 0; e < TKV_BATCH_MAX; e++) begin : g_entry
        a_page_zero_past_count :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
                         i_wr[w].valid && (count_t'(e) >= i_wr[w].count) |->
                         i_wr[w].page[e] == '0);
      end
    end else begin : g_other
      a_no_pages :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       i_wr[w].valid |-> i_wr[w].count == '0);
    end
  end

  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !used_r[tail_r]);

  if (ALLOC_WRITER < WRITERS) begin : g_check_alloc_writer
    a_alloc_writer_new_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_wr[ALLOC_WRITER].valid |->
                     i_alloc && (i_wr[ALLOC_WRITER].slot == slot_t'(tail_r)));
  end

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
