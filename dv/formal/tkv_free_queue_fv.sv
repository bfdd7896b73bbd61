// Sorted free queue against a shadow of one tracked block and the block count,
// with the append beside an insert or remove
module tkv_free_queue_fv
  import tkv_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_clear,
    input count_t i_pop_n,
    input logic   i_ins_valid,
    input logic   i_rem_valid,
    input block_t i_op_block,
    input logic   i_app_valid,
    input block_t i_app_block,
    input logic   i_tail_valid,
    input block_t i_tail_block
);

  localparam int unsigned DEPTH = TKV_QUEUE_DEPTH;

  block_t  [DEPTH-1:0] queue;
  qcount_t             count;
  logic                op_within;
  logic                evict_valid;
  block_t              evict_block;

  tkv_free_queue u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_pop_n      (i_pop_n),
      .i_ins_valid  (i_ins_valid),
      .i_rem_valid  (i_rem_valid),
      .i_op_block   (i_op_block),
      .o_op_within  (op_within),
      .i_app_valid  (i_app_valid),
      .i_app_block  (i_app_block),
      .i_tail_valid (i_tail_valid),
      .i_tail_block (i_tail_block),
      .o_block      (queue),
      .o_count      (count),
      .o_evict_valid(evict_valid),
      .o_evict_block(evict_block)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Tracked block, any value, fixed for the whole trace
  block_t tracked_r;

  always_ff @(posedge i_clk) begin
    tracked_r <= tracked_r;
  end

  // Queue contents seen at the ports, and the view with this cycle's append
  logic   full;
  logic   view_full;
  logic   op_queued;
  logic   op_in_view;
  logic   op_within_view;
  logic   tracked_queued;
  logic   tracked_popped;
  logic   above_all;
  logic   sorted;
  block_t view_last;

  assign full = (count == qcount_t'(DEPTH));
  assign view_full = full || (i_app_valid && (count == qcount_t'(DEPTH - 1)));

  always_comb begin
    op_queued = 1'b0;
    tracked_queued = 1'b0;
    tracked_popped = 1'b0;
    above_all = 1'b1;
    sorted = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (qcount_t'(i) < count) begin
        op_queued = op_queued || (queue[i] == i_op_block);
        tracked_queued = tracked_queued || (queue[i] == tracked_r);
        tracked_popped = tracked_popped || ((queue[i] == tracked_r) && (count_t'(i) < i_pop_n));
        above_all = above_all && (queue[i] < i_app_block);
        if ((i + 1 < DEPTH) && (qcount_t'(i + 1) < count) && !(queue[i] < queue[(i+1)%DEPTH])) begin
          sorted = 1'b0;
        end
      end
    end
    op_in_view = op_queued || (i_app_valid && (i_app_block == i_op_block));
    view_last = i_app_valid ? i_app_block : queue[count-1];
    op_within_view = i_app_valid && !(i_app_block < i_op_block);
    for (int i = 0; i < DEPTH; i++) begin
      if ((qcount_t'(i) < count) && !(queue[i] < i_op_block)) op_within_view = 1'b1;
    end
  end

  // Micro-op rules of the free map
  always_comb begin
    if (i_rst_n) begin
      assume (i_pop_n <= count_t'(count));
      assume (!(i_ins_valid && i_rem_valid));
      if (i_ins_valid || i_rem_valid) assume ((i_pop_n == '0) && !i_tail_valid);
      if (i_ins_valid) assume (!op_in_view);
      if (i_ins_valid && view_full) assume (op_within_view);
      if (i_rem_valid) assume (op_in_view);
      if (i_tail_valid) assume ((i_pop_n == count_t'(count)) && !i_app_valid);
      if (i_app_valid) assume (!full && ((i_pop_n == count_t'(count)) || above_all));
    end
  end

  // Shadow of the tracked block and of the number of queued blocks
  logic    tracked_in_r;
  logic    tracked_nxt;
  qcount_t count_expect_r;
  qcount_t count_expect_nxt;

  always_comb begin
    // A pop takes only entries that were queued before, and the append comes
    // ahead of an insert or remove, so those and the eviction can meet the
    // appended block
    tracked_nxt = tracked_in_r;
    if (tracked_popped) tracked_nxt = 1'b0;
    if (i_app_valid && (i_app_block == tracked_r)) tracked_nxt = 1'b1;
    if (i_ins_valid && (i_op_block == tracked_r)) tracked_nxt = 1'b1;
    if (evict_valid && (evict_block == tracked_r)) tracked_nxt = 1'b0;
    if (i_rem_valid && (i_op_block == tracked_r)) tracked_nxt = 1'b0;
    if (i_tail_valid && (i_tail_block == tracked_r)) tracked_nxt = 1'b1;
    if (i_clear) tracked_nxt = 1'b0;

    count_expect_nxt = count_expect_r + qcount_t'(i_ins_valid) - qcount_t'(evict_valid)
        - qcount_t'(i_rem_valid) - qcount_t'(i_pop_n) + qcount_t'(i_app_valid)
        + qcount_t'(i_tail_valid);
    if (i_clear) count_expect_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_in_r   <= 1'b0;
      count_expect_r <= '0;
    end else begin
      tracked_in_r   <= tracked_nxt;
      count_expect_r <= count_expect_nxt;
    end
  end

  // Properties
  always_comb begin
    if (started_r) begin
      assert (sorted);
      assert (count <= qcount_t'(DEPTH));
      assert (count == count_expect_r);
      assert (tracked_queued == tracked_in_r);
      if (i_rst_n) begin
        assert (op_within == op_within_view);
        assert (evict_valid == (i_ins_valid && view_full));
        if (evict_valid) assert (evict_block == view_last);
      end
    end
  end

endmodule
