// Exclusive ownership of one tracked page across the free maps and the order table
module tkv_top_own_fv
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 4096,
    parameter int unsigned MAX_ORDER = 4,
    parameter int unsigned TAG_W = 1,
    parameter int unsigned RSP_SLOTS = 2,
    parameter int unsigned NUM_RSV = 2,
    parameter logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] RSV_BASE = {32'd24, 32'd5},
    parameter logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] RSV_COUNT = {32'd4072, 32'd2},
    // Last cycle, counted from the first, in which initialization may still run
    parameter int unsigned INIT_LIMIT = 96,
    // Cycles from the end of initialization in which new requests may come,
    // and in which the rules are checked
    parameter int unsigned TRAFFIC_CYCLES = 1,
    parameter int unsigned CHECK_CYCLES = 22,
    // Cycles after the first in which the reset may not yet have reached the logic
    parameter int unsigned RESET_CYCLES = 8,
    // Cycles simulated from reset before the proof starts
    parameter int unsigned PREFIX_CYCLES = 66
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_req_valid,
    input logic [         TAG_W-1:0] i_req_tag,
    input logic [               1:0] i_req_op,
    input logic [   TKV_ORDER_W-1:0] i_req_order,
    input logic [   TKV_COUNT_W-1:0] i_req_count,
    input logic [TKV_REQ_PAGE_W-1:0] i_req_page,
    input logic                      i_rsp_ready
);

  localparam int unsigned PAGE_BITS = $clog2(NUM_PAGES);
  localparam int unsigned CYCLE_W = $clog2(INIT_LIMIT + 2);

  typedef logic [PAGE_BITS-1:0] pool_page_t;

  logic                                      req_ready;
  logic                                      rsp_valid;
  logic [         TAG_W-1:0]                 rsp_tag;
  logic [               2:0]                 rsp_status;
  logic [   TKV_COUNT_W-1:0]                 rsp_count;
  logic [ TKV_BATCH_MAX-1:0][TKV_PAGE_W-1:0] rsp_page;
  logic                                      pready;
  logic [TKV_APB_DATA_W-1:0]                 prdata;
  logic                                      pslverr;
  logic                                      irq;

  // Request pages keep bits 5:0, 12 and 31 only. The free pool lies in the
  // first leaf word, and the other two bits give pages past the pool and past
  // the page field. A free of any other page would hit a reserved page in
  // another word of the order table, which is left out to keep the solver fast.
  logic [TKV_REQ_PAGE_W-1:0]                 req_page;

  assign req_page = {i_req_page[31], 18'd0, i_req_page[12], 6'd0, i_req_page[5:0]};

  tkv_top #(
      .NUM_PAGES  (NUM_PAGES),
      .MAX_ORDER  (MAX_ORDER),
      .NUM_STREAMS(1),
      .TAG_W      (TAG_W),
      .RSP_SLOTS  (RSP_SLOTS),
      .NUM_RSV    (NUM_RSV),
      .RSV_BASE   (RSV_BASE),
      .RSV_COUNT  (RSV_COUNT)
  ) u_top (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (i_req_valid),
      .o_req_ready (req_ready),
      .i_req_tag   (i_req_tag),
      .i_req_op    (i_req_op),
      .i_req_order (i_req_order),
      .i_req_count (i_req_count),
      .i_req_page  (req_page),
      .o_rsp_valid (rsp_valid),
      .i_rsp_ready (i_rsp_ready),
      .o_rsp_tag   (rsp_tag),
      .o_rsp_status(rsp_status),
      .o_rsp_count (rsp_count),
      .o_rsp_page  (rsp_page),
      .i_psel      (1'b0),
      .i_penable   (1'b0),
      .i_pwrite    (1'b0),
      .i_paddr     ('0),
      .i_pwdata    ('0),
      .i_pstrb     ('0),
      .i_pprot     ('0),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_irq       (irq)
  );

  // Reset in the first cycle only
  logic               started_r = 1'b0;
  logic [CYCLE_W-1:0] cycle_r = '0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (cycle_r != CYCLE_W'(INIT_LIMIT + 1)) cycle_r <= cycle_r + 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
  end

  // Requests hold their payload until accepted
  logic                      held_r;
  logic [         TAG_W-1:0] held_tag_r;
  logic [               1:0] held_op_r;
  logic [   TKV_ORDER_W-1:0] held_order_r;
  logic [   TKV_COUNT_W-1:0] held_count_r;
  logic [TKV_REQ_PAGE_W-1:0] held_page_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= i_req_valid && !req_ready;
    end
    held_tag_r   <= i_req_tag;
    held_op_r    <= i_req_op;
    held_order_r <= i_req_order;
    held_count_r <= i_req_count;
    held_page_r  <= i_req_page;
  end

  // Traffic and check windows
  // Both are counted from the end of initialization rather than from reset,
  // so the proof covers the same traffic whatever the initialization takes.
  localparam int unsigned WINDOW_W = $clog2(CHECK_CYCLES + 1);

  logic [WINDOW_W-1:0] since_done_r;

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      since_done_r <= '0;
    end else if (u_top.init_done && (cycle_r >= CYCLE_W'(RESET_CYCLES))
        && (since_done_r != WINDOW_W'(CHECK_CYCLES))) begin
      since_done_r <= since_done_r + 1'b1;
    end
  end

  always_comb begin
    if (!held_r && (since_done_r >= WINDOW_W'(TRAFFIC_CYCLES))) assume (!i_req_valid);
    if (i_rst_n && held_r) begin
      assume (i_req_valid);
      assume (i_req_tag == held_tag_r);
      assume (i_req_op == held_op_r);
      assume (i_req_order == held_order_r);
      assume (i_req_count == held_count_r);
      assume (i_req_page == held_page_r);
    end
  end

  `include "tkv_top_own_rules.svh"

  // Shadow owner of the tracked page
  // The shadow starts empty at every clear of the maps and the table, which
  // is where their contents become known, and ignores the cycles before the
  // first clear, in which the logic may still run on its unknown start state.
  logic   alive_r;
  logic   free_r;
  logic   live_r;
  order_t order_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r.valid <= 1'b0;
    end else begin
      check_r <= check;
    end

    if (!started_r) begin
      alive_r <= 1'b0;
    end else if (init_clear) begin
      alive_r <= 1'b1;
      free_r  <= 1'b0;
      live_r  <= 1'b0;
    end else begin
      free_r <= (free_r && (taken == '0)) || (inserted != '0);
      live_r <= (live_r && !released) || marked;
      if (inserted != '0) begin
        order_r <= insert_order;
      end else if (marked) begin
        order_r <= mark.order;
      end
    end
  end

  // Ownership rules
  logic [MAX_ORDER-1:0] own_order;
  logic                 apart;
  logic                 exclusive;
  logic                 owned;

  always_comb begin
    own_order = MAX_ORDER'(1) << order_r;

    // No two free blocks on the page
    apart = ((inserted & (inserted - 1'b1)) == '0)
        && !(free_r && (inserted != '0) && ((taken & own_order) == '0))
        && (held_twice == '0) && ((held == '0) || (free_r && (held == own_order)));

    // Never free and allocated at once, nor on a reserved page
    exclusive = !marked_twice && !(marked && (free_r || live_r || (inserted != '0)))
        && !((inserted != '0) && live_r) && !(reserved && ((inserted != '0) || marked));

    // Pops, removes and passed checks at the order that holds the page
    owned = ((taken == '0) || (free_r && (taken == own_order)))
        && (!released || (live_r && (order_r == check_r.order)));
  end

  // The first cycles are left out, because the logic may run on its unknown
  // start state until the reset reaches it, and clear the maps on it.
  always_comb begin
    if ((cycle_r >= CYCLE_W'(RESET_CYCLES)) && alive_r && !init_clear
        && (since_done_r != WINDOW_W'(CHECK_CYCLES))) begin
      assert (apart);
      assert (exclusive);
      assert (owned);
    end
  end

  // The pool is built exactly when initialization ends
  always_comb begin
    if ((cycle_r >= CYCLE_W'(RESET_CYCLES)) && alive_r && init_done && (since_done_r == '0)) begin
      assert (!live_r && (free_r == !reserved) && (reserved || (order_r == initial_order)));
    end
  end

  // The simulated prefix must end before the first micro-op, because the
  // tracked page is not known there
  logic micro_op;

  always_comb begin
    micro_op = mark.valid || check.valid || (tail_valid != '0);
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (map_upd[m].valid || (pop_n[m] != '0)) micro_op = 1'b1;
    end
    if ((cycle_r >= CYCLE_W'(RESET_CYCLES)) && (cycle_r <= CYCLE_W'(PREFIX_CYCLES))) begin
      assert (!micro_op);
    end
  end

  // Initialization must end early enough to leave the traffic window
  always_comb begin
    if (started_r) assert (init_done || (cycle_r <= CYCLE_W'(INIT_LIMIT)));
  end

endmodule
