// Order table checks against a shadow of one tracked block
module tkv_order_table_fv
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 256,
    parameter int unsigned MAX_ORDER = 4
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_clear,
    input ahead_t i_ahead,
    input mark_t  i_mark,
    input check_t i_check
);

  // Marks taken from a cycle in which o_busy is low
  localparam int unsigned MARK_RESERVE = 7;

  // Every block of a mark takes the same path through the buffer, so marks
  // of up to two blocks stand for all sizes and keep the solver fast
  localparam int unsigned MARK_SLOTS = 2;

  status_e check_status;
  logic    busy;
  logic    idle;

  tkv_order_table #(
      .NUM_PAGES   (NUM_PAGES),
      .MAX_ORDER   (MAX_ORDER),
      .MARK_RESERVE(MARK_RESERVE)
  ) u_table (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_ahead       (i_ahead),
      .i_mark        (i_mark),
      .i_check       (i_check),
      .o_check_status(check_status),
      .o_busy        (busy),
      .o_idle        (idle)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
  end

  // The RAMs start unknown, so a clear comes first, as from the initializer
  logic cleared_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cleared_r <= 1'b0;
    end else if (i_clear) begin
      cleared_r <= 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n && !cleared_r) assume (i_clear);
  end

  // Tracked block, any legal one, fixed for the whole trace
  order_t tracked_order_r;
  page_t  tracked_block_r;

  always_ff @(posedge i_clk) begin
    tracked_order_r <= tracked_order_r;
    tracked_block_r <= tracked_block_r;
  end

  always_comb begin
    assume (tracked_order_r < order_t'(MAX_ORDER));
    assume (32'(tracked_block_r) < (NUM_PAGES >> tracked_order_r));
  end

  // Mark and check of the tracked block in this cycle
  logic marks_tracked;
  logic checks_tracked;

  always_comb begin
    marks_tracked = 1'b0;
    for (int i = 0; i < TKV_BATCH_MAX; i++) begin
      if (i_mark.valid && i_mark.mask[i] && (i_mark.order == tracked_order_r)
          && (i_mark.block[i] == tracked_block_r)) begin
        marks_tracked = 1'b1;
      end
    end
    checks_tracked = i_check.valid && (i_check.order == tracked_order_r)
        && (i_check.page == (tracked_block_r << tracked_order_r));
  end

  // Shadow state of the tracked block
  logic live_r;
  logic check_r;
  logic check_tracked_r;
  logic expect_live_r;
  logic cleared;
  logic live_now;

  assign cleared  = check_r && check_tracked_r && (check_status == ST_OK);
  assign live_now = (live_r && !cleared) || marks_tracked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      live_r  <= 1'b0;
      check_r <= 1'b0;
    end else begin
      live_r  <= live_now;
      check_r <= i_check.valid;
    end
    check_tracked_r <= checks_tracked;
    expect_live_r   <= live_now;
  end

  // Clear and mark flow control
  logic                              clearing_r;
  logic [$clog2(MARK_RESERVE+1)-1:0] budget_r;
  logic [$clog2(MARK_RESERVE+1)-1:0] budget;

  assign budget = busy ? budget_r : ($clog2(MARK_RESERVE + 1))'(MARK_RESERVE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r <= 1'b0;
      budget_r   <= '0;
    end else begin
      clearing_r <= i_clear || (clearing_r && busy);
      budget_r   <= budget - ($clog2(MARK_RESERVE + 1))'(i_mark.valid);
    end
  end

  // Early reads of the last two cycles
  ahead_t [1:0] ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else begin
      ahead_r <= {ahead_r[0], i_ahead};
    end
  end

  // Marks, early reads and checks as the issue unit and the engine send them.
  // An early read may come without a check, and a check follows the early
  // read of its own page and order two cycles before.
  always_comb begin
    if (i_rst_n) begin
      if (i_clear || clearing_r) assume (!i_mark.valid && !i_check.valid && !i_ahead.valid);
      if (i_ahead.valid) begin
        assume (i_ahead.order < order_t'(MAX_ORDER));
        assume (32'(i_ahead.page) < NUM_PAGES);
        assume ((i_ahead.page & ((page_t'(1) << i_ahead.order) - page_t'(1))) == '0);
      end
      if (i_check.valid) begin
        assume (ahead_r[1].valid && (ahead_r[1].order == i_check.order)
            && (ahead_r[1].page == i_check.page));
      end
      if (i_mark.valid) begin
        assume (budget != '0);
        assume (i_mark.mask[TKV_BATCH_MAX-1:MARK_SLOTS] == '0);
        assume (i_mark.order < order_t'(MAX_ORDER));
        for (int i = 0; i < TKV_BATCH_MAX; i++) begin
          if (i_mark.mask[i]) assume (32'(i_mark.block[i]) < (NUM_PAGES >> i_mark.order));
        end
      end
      if (marks_tracked) assume (!(live_r && !cleared));
      if (i_check.valid) begin
        assume (i_check.order < order_t'(MAX_ORDER));
        assume (32'(i_check.page) < NUM_PAGES);
        assume ((i_check.page & ((page_t'(1) << i_check.order) - page_t'(1))) == '0);
      end
    end
  end

  // A check of the tracked block passes exactly when the block is live
  always_comb begin
    if (started_r && cleared_r && check_r && check_tracked_r) begin
      assert ((check_status == ST_OK) == expect_live_r);
    end
  end

endmodule
