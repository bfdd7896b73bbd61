// Response slot ring against a record of every accepted request
module tkv_rsp_slots_fv
  import tkv_pkg::*;
#(
    parameter int unsigned TAG_W = 4,
    parameter int unsigned RSP_SLOTS = 3,
    parameter int unsigned WRITERS = 3,
    parameter int unsigned PAGE_WRITER = 1,
    parameter int unsigned ALLOC_WRITER = 0
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_alloc,
    input logic    [  TAG_W-1:0] i_alloc_tag,
    input rsp_wr_t [WRITERS-1:0] i_wr,
    input logic                  i_rsp_ready
);

  // Request numbers in acceptance order, wide enough for every slot
  localparam int unsigned SEQ_W = 3;

  // Every page bit takes the same path, so two data bits per page are enough
  localparam int unsigned PAGE_DATA_W = 2;

  typedef logic [TKV_BATCH_MAX-1:0][TKV_PAGE_W-1:0] pages_t;
  typedef logic [SEQ_W-1:0] seq_t;

  slot_t               alloc_slot;
  logic                slot_free;
  logic                rsp_valid;
  logic    [TAG_W-1:0] rsp_tag;
  status_e             rsp_status;
  count_t              rsp_count;
  pages_t              rsp_page;
  logic                pending;

  tkv_rsp_slots #(
      .TAG_W      (TAG_W),
      .RSP_SLOTS  (RSP_SLOTS),
      .WRITERS     (WRITERS),
      .PAGE_WRITER (PAGE_WRITER),
      .ALLOC_WRITER(ALLOC_WRITER)
  ) u_slots (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_alloc     (i_alloc),
      .i_alloc_tag (i_alloc_tag),
      .o_alloc_slot(alloc_slot),
      .o_slot_free (slot_free),
      .i_wr        (i_wr),
      .o_rsp_valid (rsp_valid),
      .i_rsp_ready (i_rsp_ready),
      .o_rsp_tag   (rsp_tag),
      .o_rsp_status(rsp_status),
      .o_rsp_count (rsp_count),
      .o_rsp_page  (rsp_page),
      .o_pending   (pending)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Record of every outstanding request, by the slot it was given
  logic    [RSP_SLOTS-1:0]              busy_r;
  logic    [RSP_SLOTS-1:0]              written_r;
  seq_t    [RSP_SLOTS-1:0]              seq_r;
  logic    [RSP_SLOTS-1:0][  TAG_W-1:0] tag_r;
  status_e [RSP_SLOTS-1:0]              status_r;
  count_t  [RSP_SLOTS-1:0]              count_r;
  pages_t  [RSP_SLOTS-1:0]              page_r;
  seq_t                                 in_seq_r;
  seq_t                                 out_seq_r;

  logic                                 release_head;
  logic    [RSP_SLOTS-1:0]              is_oldest;
  logic    [RSP_SLOTS-1:0]              is_alloc;
  logic    [RSP_SLOTS-1:0][WRITERS-1:0] hit;
  logic    [    SEQ_W-1:0]              outstanding;

  assign release_head = rsp_valid && i_rsp_ready;
  assign outstanding  = in_seq_r - out_seq_r;

  always_comb begin
    for (int j = 0; j < RSP_SLOTS; j++) begin
      is_oldest[j] = busy_r[j] && (seq_r[j] == out_seq_r);
      is_alloc[j]  = i_alloc && (alloc_slot == slot_t'(j));
      for (int w = 0; w < WRITERS; w++) begin
        hit[j][w] = i_wr[w].valid && (i_wr[w].slot == slot_t'(j));
      end
    end
  end

  // The front end accepts only into a free slot, and the engine writes every
  // request once, after or in the cycle of its acceptance. Only the page
  // writer carries a count, with zero pages at and beyond it, and the
  // acceptance writer writes only the slot taken in the same cycle.
  always_comb begin
    if (i_rst_n) begin
      if (i_alloc) assume (slot_free);
      if (i_wr[ALLOC_WRITER].valid) assume (i_alloc && (i_wr[ALLOC_WRITER].slot == alloc_slot));
      for (int w = 0; w < WRITERS; w++) begin
        if (i_wr[w].valid) begin
          assume (i_wr[w].slot < slot_t'(RSP_SLOTS));
          assume (i_wr[w].count <= count_t'(TKV_BATCH_MAX));
          if (w != PAGE_WRITER) assume (i_wr[w].count == '0);
          for (int e = 0; e < TKV_BATCH_MAX; e++) begin
            assume (i_wr[w].page[e][TKV_PAGE_W-1:PAGE_DATA_W] == '0);
            if ((w == PAGE_WRITER) && (count_t'(e) >= i_wr[w].count))
              assume (i_wr[w].page[e] == '0);
          end
        end
      end
      for (int j = 0; j < RSP_SLOTS; j++) begin
        assume ((hit[j] & (hit[j] - 1'b1)) == '0);
        if (hit[j] != '0) assume (((busy_r[j] && !release_head) || is_alloc[j]) && !written_r[j]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= '0;
      written_r <= '0;
      in_seq_r  <= '0;
      out_seq_r <= '0;
    end else begin
      if (release_head) begin
        out_seq_r <= out_seq_r + seq_t'(1);
        for (int j = 0; j < RSP_SLOTS; j++) begin
          if (is_oldest[j]) begin
            busy_r[j]    <= 1'b0;
            written_r[j] <= 1'b0;
          end
        end
      end
      if (i_alloc) begin
        in_seq_r <= in_seq_r + seq_t'(1);
        for (int j = 0; j < RSP_SLOTS; j++) begin
          if (is_alloc[j]) begin
            busy_r[j] <= 1'b1;
            seq_r[j]  <= in_seq_r;
            tag_r[j]  <= i_alloc_tag;
          end
        end
      end
      for (int j = 0; j < RSP_SLOTS; j++) begin
        for (int w = 0; w < WRITERS; w++) begin
          if (hit[j][w]) begin
            written_r[j] <= 1'b1;
            status_r[j]  <= i_wr[w].status;
            count_r[j]   <= i_wr[w].count;
            page_r[j]    <= i_wr[w].page;
          end
        end
      end
    end
  end

  // Properties
  logic   oldest_written;
  logic   oldest_busy;
  pages_t expect_page;
  logic   rsp_matches;

  always_comb begin
    oldest_written = 1'b0;
    oldest_busy = 1'b0;
    rsp_matches = 1'b0;
    expect_page = '0;
    for (int j = 0; j < RSP_SLOTS; j++) begin
      if (is_oldest[j]) begin
        oldest_busy = 1'b1;
        oldest_written = written_r[j];
        for (int e = 0; e < TKV_BATCH_MAX; e++) begin
          if (count_t'(e) < count_r[j]) expect_page[e] = page_r[j][e];
        end
        rsp_matches = (rsp_tag == tag_r[j]) && (rsp_status == status_r[j])
            && (rsp_count == count_r[j]) && (rsp_page == expect_page);
      end
    end
  end

  // o_pending stands for the next cycle and the slots taken before its own
  // cycle, so it is compared with the record one cycle later, without the
  // slot taken in the cycle before, after a cycle out of reset
  logic                 pending_r;
  logic                 running_r;
  logic [RSP_SLOTS-1:0] alloc_r;
  logic                 kept_waiting;

  always_ff @(posedge i_clk) begin
    pending_r <= pending;
    running_r <= started_r && i_rst_n;
    alloc_r   <= is_alloc;
  end

  always_comb begin
    kept_waiting = 1'b0;
    for (int j = 0; j < RSP_SLOTS; j++) begin
      kept_waiting = kept_waiting || (busy_r[j] && !written_r[j] && !alloc_r[j]);
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (outstanding <= seq_t'(RSP_SLOTS));
      assert (slot_free == (outstanding < seq_t'(RSP_SLOTS)));
      if (i_alloc) assert (!busy_r[alloc_slot]);
      assert (oldest_busy == (outstanding != '0));
      assert (rsp_valid == (oldest_busy && oldest_written));
      if (rsp_valid) assert (rsp_matches);
      if (running_r) assert (pending_r == kept_waiting);
    end
  end

endmodule
