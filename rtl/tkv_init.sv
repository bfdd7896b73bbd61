// Pool initializer
//
// After reset we pulse o_clear to every map and the order table, wait for their
// clear to finish, and then walk the pool from page 0 in address order. Each
// step of the walk takes two cycles: the first compares the current page with
// every reserved range, the second either skips to the end of a covering range
// or emits the largest aligned block that touches no range. A re-run on i_start
// drops o_done at once and waits for the engine to go idle before it clears.
// Every run works on the ranges of its start, which are the reset values after
// a reset and the register values at the REINIT write otherwise.
module tkv_init
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 20,
    parameter int unsigned MAX_ORDER = 10,
    parameter int unsigned NUM_RSV   = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                   i_start,
    input logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] i_rsv_base,
    input logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] i_rsv_count,

    output logic      o_clear_ahead,
    output logic      o_clear,
    input  logic      i_busy,
    input  logic      i_idle,
    output init_blk_t o_blk,
    output logic      o_done
);

  localparam int unsigned POOL_LOG2 = $clog2(NUM_PAGES);
  // Wide enough to hold NUM_PAGES itself, which marks the end of the walk
  localparam int unsigned POS_W = POOL_LOG2 + 1;
  localparam int unsigned RSV_END_W = TKV_REQ_PAGE_W + 1;
  localparam logic [POS_W-1:0] POOL_END = POS_W'(NUM_PAGES);

  // The clear and the blocks reach the maps through copies one cycle later,
  // and i_busy and i_idle come back through the registered flags of every
  // unit and a register of the top. So we trust i_busy from the fourth cycle
  // after the clear pulse, and i_idle from the eighth after the last block.
  // Before a clear, the engine must be idle for IDLE_CYCLES cycles in a row.
  localparam int unsigned CLEAR_CYCLES = 4;
  localparam int unsigned DRAIN_CYCLES = 7;
  localparam int unsigned IDLE_CYCLES = 5;
  localparam int unsigned SETTLE_W = $clog2(DRAIN_CYCLES + 1);

  typedef logic [POS_W-1:0] pos_t;

  typedef enum logic [2:0] {
    INIT_QUIESCE,
    INIT_CLEAR,
    INIT_CLEAR_WAIT,
    INIT_WALK,
    INIT_DRAIN,
    INIT_DONE
  } init_state_e;

  // Control state
  init_state_e                                     state_r;
  init_state_e                                     state_nxt;
  logic        [ SETTLE_W-1:0]                     settle_r;
  logic        [ SETTLE_W-1:0]                     settle_nxt;
  logic                                            clear_ahead_r;
  logic                                            clear_r;
  logic                                            clear_nxt;
  logic                                            done_r;
  logic                                            done_nxt;
  pos_t                                            page_r;
  pos_t                                            page_nxt;
  logic                                            decide_r;
  logic                                            decide_nxt;
  logic                                            blk_valid_r;
  logic                                            blk_valid_nxt;

  // Range set-up, two stages
  logic        [  NUM_RSV-1:0]                     rsv_live_r;
  logic        [  NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] rsv_base_r;
  logic        [  NUM_RSV-1:0][     RSV_END_W-1:0] rsv_end_r;
  pos_t        [  NUM_RSV-1:0]                     rsv_lo_r;
  pos_t        [  NUM_RSV-1:0]                     rsv_hi_r;
  logic                                            rsv_load;
  logic                                            rsv_fresh_r;

  // Compare stage of the walk
  logic        [  NUM_RSV-1:0]                     covered_r;
  logic        [  NUM_RSV-1:0]                     ahead_r;
  pos_t        [  NUM_RSV-1:0]                     gap_r;
  pos_t        [MAX_ORDER-1:0]                     step_r;

  // Decide stage of the walk
  logic                                            any_covered;
  pos_t                                            skip_to;
  logic        [MAX_ORDER-1:0]                     fits;
  order_t                                          best_order;
  logic                                            blk_free;
  logic                                            walk_end;
  order_t                                          blk_order_r;
  block_t                                          blk_block_r;
  order_t                                          blk_order_nxt;
  block_t                                          blk_block_nxt;

  // Range set-up
  //
  // The ranges are sampled once a run, in the first cycle after reset and at
  // i_start, and held until the next run. A register write during a run
  // therefore never reaches the walk, which would otherwise see one range
  // change half way or a base without its new count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_fresh_r <= 1'b1;
    end else begin
      rsv_fresh_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsv_fresh_r || i_start) begin
      for (int i = 0; i < NUM_RSV; i++) begin
        rsv_live_r[i] <= (i_rsv_count[i] != '0) && (i_rsv_base[i] < TKV_REQ_PAGE_W'(NUM_PAGES));
        rsv_base_r[i] <= i_rsv_base[i];
        rsv_end_r[i]  <= RSV_END_W'(i_rsv_base[i]) + RSV_END_W'(i_rsv_count[i]);
      end
    end
  end

  // Ranges are clipped to the pool. A range that is empty or lies wholly beyond
  // the pool becomes [NUM_PAGES, NUM_PAGES), so the walk never sees it.
  assign rsv_load = (state_r != INIT_WALK);

  always_ff @(posedge i_clk) begin
    if (rsv_load) begin
      for (int i = 0; i < NUM_RSV; i++) begin
        if (!rsv_live_r[i]) begin
          rsv_lo_r[i] <= POOL_END;
          rsv_hi_r[i] <= POOL_END;
        end else begin
          rsv_lo_r[i] <= pos_t'(rsv_base_r[i]);
          rsv_hi_r[i] <= (rsv_end_r[i] >= RSV_END_W'(NUM_PAGES)) ? POOL_END : pos_t'(rsv_end_r[i]);
        end
      end
    end
  end

  // Compare stage
  //
  // Runs every cycle on page_r. The decide stage only looks at it in the second
  // cycle of a step, after page_r has been stable for one cycle.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_RSV; i++) begin
      covered_r[i] <= (page_r >= rsv_lo_r[i]) && (page_r < rsv_hi_r[i]);
      ahead_r[i]   <= (page_r < rsv_lo_r[i]);
      gap_r[i]     <= rsv_lo_r[i] - page_r;
    end
    for (int m = 0; m < MAX_ORDER; m++) begin
      step_r[m] <= page_r + (pos_t'(1) << m);
    end
  end

  // Decide stage
  //
  // A block of order m fits when page_r is aligned to it and no range starts
  // inside it. A range ahead of page_r starts inside the block exactly when its
  // gap is below 2^m. Ranges behind page_r cannot reach it, because the page
  // is not covered.
  always_comb begin
    any_covered = |covered_r;
    skip_to = POOL_END;
    for (int i = NUM_RSV - 1; i >= 0; i--) begin
      if (covered_r[i]) skip_to = rsv_hi_r[i];
    end

    for (int m = 0; m < MAX_ORDER; m++) begin
      fits[m] = ((page_r & ((pos_t'(1) << m) - pos_t'(1))) == '0);
      for (int i = 0; i < NUM_RSV; i++) begin
        if (ahead_r[i] && ((gap_r[i] >> m) == '0)) fits[m] = 1'b0;
      end
    end

    best_order = '0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (fits[m]) best_order = order_t'(m);
    end
  end

  assign walk_end = (page_r >= POOL_END);
  assign blk_free = !blk_valid_r || !i_busy;

  // Sequencer
  always_comb begin
    state_nxt     = state_r;
    settle_nxt    = settle_r;
    clear_nxt     = 1'b0;
    done_nxt      = done_r;
    page_nxt      = page_r;
    decide_nxt    = decide_r;
    blk_valid_nxt = blk_valid_r && i_busy;
    blk_order_nxt = blk_order_r;
    blk_block_nxt = blk_block_r;

    unique case (state_r)
      // The count runs down over the first IDLE_CYCLES - 1 idle cycles, and
      // the last one moves on.
      INIT_QUIESCE: begin
        if (!i_idle) begin
          settle_nxt = SETTLE_W'(IDLE_CYCLES - 1);
        end else if (settle_r != '0) begin
          settle_nxt = settle_r - SETTLE_W'(1);
        end else begin
          state_nxt = INIT_CLEAR;
        end
      end

      INIT_CLEAR: begin
        clear_nxt  = 1'b1;
        done_nxt   = 1'b0;
        settle_nxt = SETTLE_W'(CLEAR_CYCLES);
        state_nxt  = INIT_CLEAR_WAIT;
      end

      INIT_CLEAR_WAIT: begin
        if (settle_r != '0) begin
          settle_nxt = settle_r - SETTLE_W'(1);
        end else if (!i_busy) begin
          page_nxt   = '0;
          decide_nxt = 1'b0;
          state_nxt  = INIT_WALK;
        end
      end

      INIT_WALK: begin
        if (!decide_r) begin
          if (!walk_end) begin
            decide_nxt = 1'b1;
          end else if (blk_free) begin
            settle_nxt = SETTLE_W'(DRAIN_CYCLES);
            state_nxt  = INIT_DRAIN;
          end
        end else if (any_covered) begin
          page_nxt   = skip_to;
          decide_nxt = 1'b0;
        end else if (blk_free) begin
          page_nxt      = step_r[best_order];
          decide_nxt    = 1'b0;
          blk_valid_nxt = 1'b1;
          blk_order_nxt = best_order;
          blk_block_nxt = block_t'(page_r) >> best_order;
        end
      end

      INIT_DRAIN: begin
        if (settle_r != '0) begin
          settle_nxt = settle_r - SETTLE_W'(1);
        end else if (i_idle) begin
          done_nxt  = 1'b1;
          state_nxt = INIT_DONE;
        end
      end

      INIT_DONE: begin
      end

      default: begin
        state_nxt = INIT_CLEAR;
      end
    endcase

    // Re-run from any state
    if (i_start) begin
      state_nxt     = INIT_QUIESCE;
      settle_nxt    = SETTLE_W'(IDLE_CYCLES - 1);
      done_nxt      = 1'b0;
      blk_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= INIT_CLEAR;
      settle_r    <= '0;
      clear_r     <= 1'b0;
      done_r      <= 1'b0;
      page_r      <= '0;
      decide_r    <= 1'b0;
      blk_valid_r <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      settle_r    <= settle_nxt;
      clear_r     <= clear_nxt;
      done_r      <= done_nxt;
      page_r      <= page_nxt;
      decide_r    <= decide_nxt;
      blk_valid_r <= blk_valid_nxt;
    end
  end

  // Early clear, high while the state is INIT_CLEAR. It resets high because
  // the initializer leaves reset in INIT_CLEAR.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_ahead_r <= 1'b1;
    end else begin
      clear_ahead_r <= (state_nxt == INIT_CLEAR);
    end
  end


  always_ff @(posedge i_clk) begin
    blk_order_r <= blk_order_nxt;
    blk_block_r <= blk_block_nxt;
  end

  // Outputs
  //
  // A held block goes out in the first cycle with i_busy low, so nothing is
  // ever presented to a map that is still clearing. The maps register their
  // clear once more inside, so they take it from o_clear_ahead, which leads
  // o_clear by one cycle.
  assign o_clear_ahead = clear_ahead_r;
  assign o_clear       = clear_r;
  assign o_done        = done_r;
  assign o_blk.valid   = blk_valid_r && !i_busy;
  assign o_blk.order   = blk_order_r;
  assign o_blk.block   = blk_block_r;

`ifndef SYNTHESIS
  localparam int unsigned CHECK_W = TKV_REQ_PAGE_W + 2;

  logic [CHECK_W-1:0] check_first;
  logic [CHECK_W-1:0] check_end;
  logic [CHECK_W-1:0] check_last_end_r;
  logic               check_rsv_hit;

  assign check_first = CHECK_W'(o_blk.block) << o_blk.order;
  assign check_end   = check_first + (CHECK_W'(1) << o_blk.order);

  always_comb begin
    check_rsv_hit = 1'b0;
    for (int i = 0; i < NUM_RSV; i++) begin
      if (rsv_live_r[i] && (CHECK_W'(rsv_base_r[i]) < check_end) &&
          (check_first < CHECK_W'(rsv_end_r[i])))
        check_rsv_hit = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_clear) begin
      check_last_end_r <= '0;
    end else if (o_blk.valid) begin
      check_last_end_r <= check_end;
    end
  end

  a_blk_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk.valid |-> !i_busy);

  a_blk_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_blk.valid |-> o_blk.order < order_t'(MAX_ORDER));

  a_blk_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_blk.valid |-> check_end <= CHECK_W'(NUM_PAGES));

  a_blk_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_blk.valid |-> check_first >= check_last_end_r);

  a_blk_not_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk.valid |-> !check_rsv_hit);

  a_clear_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear |=> !o_clear);

  a_done_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_blk.valid && !o_clear);
`endif

endmodule
