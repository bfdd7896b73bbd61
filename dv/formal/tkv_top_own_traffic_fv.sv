// Exclusive ownership of one tracked page under traffic, from the end of initialization
module tkv_top_own_traffic_fv
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 4096,
    parameter int unsigned MAX_ORDER = 4,
    parameter int unsigned TAG_W = 1,
    parameter int unsigned RSP_SLOTS = 2,
    parameter int unsigned NUM_RSV = 2,
    parameter logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] RSV_BASE = {32'd24, 32'd5},
    parameter logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] RSV_COUNT = {32'd4072, 32'd2},
    // First cycle with INIT_DONE high, counted from the reset cycle
    parameter int unsigned DONE_CYCLE = 96,
    // Requests that may be presented, and the cycles from the rise of
    // INIT_DONE in which they may start
    parameter int unsigned REQUESTS = 2,
    parameter int unsigned TRAFFIC_CYCLES = 3,
    // Cycles from the rise of INIT_DONE in which the rules are checked
    parameter int unsigned CHECK_CYCLES = 25,
    // Low page bits that a request may set, and the largest batch
    parameter int unsigned WINDOW_BITS = 5,
    parameter int unsigned BATCH_LIMIT = 2,
    // Requests that are frees, by position, the others being allocations
    parameter logic [REQUESTS-1:0] FREE_AT = 2'b10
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
  localparam int unsigned CYCLE_W = $clog2(DONE_CYCLE + CHECK_CYCLES + 2);
  localparam int unsigned REQUEST_W = $clog2(REQUESTS + 1);

  typedef logic [PAGE_BITS-1:0] pool_page_t;

  logic                                      req_valid;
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

  // Request pages stay inside the window, which holds the whole pool
  logic [TKV_REQ_PAGE_W-1:0]                 req_page;

  assign req_page = TKV_REQ_PAGE_W'(i_req_page[WINDOW_BITS-1:0]);

  // Cycle count and reset
  // The count starts in the reset cycle and stops once the check window is
  // over. The cycles before DONE_CYCLE are simulated by Yosys, which takes
  // no assumption, so the request valid is gated there instead.
  logic               started_r = 1'b0;
  logic [CYCLE_W-1:0] cycle_r = '0;
  logic               traffic_open;
  logic               first_cycle;
  logic               checking;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (cycle_r != CYCLE_W'(DONE_CYCLE + CHECK_CYCLES)) cycle_r <= cycle_r + 1'b1;
  end

  assign traffic_open = (cycle_r >= CYCLE_W'(DONE_CYCLE));
  assign first_cycle = (cycle_r == CYCLE_W'(DONE_CYCLE));
  assign checking = traffic_open && (cycle_r != CYCLE_W'(DONE_CYCLE + CHECK_CYCLES));
  assign req_valid = i_req_valid && traffic_open;

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
  end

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
      .i_req_valid (req_valid),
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

  // Requests hold their payload until accepted
  logic                      held_r;
  logic [         TAG_W-1:0] held_tag_r;
  logic [               1:0] held_op_r;
  logic [   TKV_ORDER_W-1:0] held_order_r;
  logic [   TKV_COUNT_W-1:0] held_count_r;
  logic [TKV_REQ_PAGE_W-1:0] held_page_r;
  logic [     REQUEST_W-1:0] presented_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= 1'b0;
      presented_r <= '0;
    end else begin
      held_r <= req_valid && !req_ready;
      if (req_valid && !held_r) presented_r <= presented_r + 1'b1;
    end
    held_tag_r   <= i_req_tag;
    held_op_r    <= i_req_op;
    held_order_r <= i_req_order;
    held_count_r <= i_req_count;
    held_page_r  <= i_req_page;
  end

  // Traffic window
  always_comb begin
    if (!held_r && ((presented_r == REQUEST_W'(REQUESTS))
        || (cycle_r >= CYCLE_W'(DONE_CYCLE + TRAFFIC_CYCLES)))) begin
      assume (!i_req_valid);
    end
    if (i_req_valid) begin
      assume (32'(i_req_order) < MAX_ORDER);
      assume ((i_req_op != OP_BATCH) || ((i_req_count != '0) && (32'(i_req_count) <= BATCH_LIMIT)));
      assume (i_req_op != OP_RSVD);
      if (!held_r && (presented_r < REQUEST_W'(REQUESTS))) begin
        assume ((i_req_op == OP_FREE) == FREE_AT[presented_r]);
      end
    end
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
  // In the first cycle of the proof the shadow is taken from the initial
  // pool, which the top_own proof shows the maps hold at the rise of
  // INIT_DONE. From then on it follows the micro-ops.
  logic   free_r;
  logic   live_r;
  order_t order_r;
  logic   free_now;
  logic   live_now;
  order_t order_now;

  assign free_now  = first_cycle ? !reserved : free_r;
  assign live_now  = first_cycle ? 1'b0 : live_r;
  assign order_now = first_cycle ? initial_order : order_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r.valid <= 1'b0;
    end else begin
      check_r <= check;
    end

    free_r  <= (free_now && (taken == '0)) || (inserted != '0);
    live_r  <= (live_now && !released) || marked;
    order_r <= order_now;
    if (inserted != '0) begin
      order_r <= insert_order;
    end else if (marked) begin
      order_r <= mark.order;
    end
  end

  // Ownership rules
  logic [MAX_ORDER-1:0] own_order;
  logic                 apart;
  logic                 exclusive;
  logic                 owned;

  always_comb begin
    own_order = MAX_ORDER'(1) << order_now;

    // No two free blocks on the page
    apart = ((inserted & (inserted - 1'b1)) == '0)
        && !(free_now && (inserted != '0) && ((taken & own_order) == '0))
        && (held_twice == '0) && ((held == '0) || (free_now && (held == own_order)));

    // Never free and allocated at once, nor on a reserved page
    exclusive = !marked_twice && !(marked && (free_now || live_now || (inserted != '0)))
        && !((inserted != '0) && live_now) && !(reserved && ((inserted != '0) || marked));

    // Pops, removes and passed checks at the order that holds the page
    owned = ((taken == '0) || (free_now && (taken == own_order)))
        && (!released || (live_now && (order_now == check_r.order)));
  end

  always_comb begin
    if (checking) begin
      assert (apart);
      assert (exclusive);
      assert (owned);
    end
  end

  // The proof starts exactly at the rise of INIT_DONE, with no micro-op
  // left over from the initializer
  always_comb begin
    if (started_r && (cycle_r >= CYCLE_W'(8)) && (cycle_r < CYCLE_W'(DONE_CYCLE))) begin
      assert (!init_done);
    end
    if (first_cycle) assert (init_done && u_top.engine_idle_r);
  end

  // The RAM model keeps word 0 only, which holds the whole pool at every
  // order, so no macro may touch another word once the proof has started
  logic [5:0] stray_read;
  logic [5:0] stray_write;

  assign stray_read = {
    u_top.g_map[0].u_map.u_leaf.g_regfile.u_ram.g_direct.g_row[0].g_rf64.u_macro.stray_read,
    u_top.g_map[1].u_map.u_leaf.g_regfile.u_ram.g_direct.g_row[0].g_rf64.u_macro.stray_read,
    u_top.g_map[2].u_map.u_leaf.g_regfile.u_ram.g_direct.g_row[0].g_rf64.u_macro.stray_read,
    u_top.u_order_table.g_table[0].u_ram.g_regfile.u_ram.g_direct.g_row[0].g_rf64.u_macro.stray_read,
    u_top.u_order_table.g_table[1].u_ram.g_regfile.u_ram.g_direct.g_row[0].g_rf64.u_macro.stray_read,
    u_top.u_order_table.g_table[2].u_ram.g_regfile.u_ram.g_direct.g_row[0].g_rf64.u_macro.stray_read
  };

  assign stray_write = {
    u_top.g_map[0].u_map.u_leaf.g_regfile.u_ram.g_direct.g_row[0].g_rf64.u_macro.stray_write,
    u_top.g_map[1].u_map.u_leaf.g_regfile.u_ram.g_direct.g_row[0].g_rf64.u_macro.stray_write,
    u_top.g_map[2].u_map.u_leaf.g_regfile.u_ram.g_direct.g_row[0].g_rf64.u_macro.stray_write,
    u_top.u_order_table.g_table[0].u_ram.g_regfile.u_ram.g_direct.g_row[0].g_rf64.u_macro.stray_write,
    u_top.u_order_table.g_table[1].u_ram.g_regfile.u_ram.g_direct.g_row[0].g_rf64.u_macro.stray_write,
    u_top.u_order_table.g_table[2].u_ram.g_regfile.u_ram.g_direct.g_row[0].g_rf64.u_macro.stray_write
  };

  always_comb begin
    if (cycle_r >= CYCLE_W'(DONE_CYCLE - 1)) assert ((stray_read == '0) && (stray_write == '0));
  end

  // Every request has finished by the end of the window
  // The idle flag lags the front end by two cycles, so the port must also
  // have been quiet for the last four. With REQUESTS no more than RSP_SLOTS
  // the port never waits for a slot, so this must hold for every trace.
  logic [3:0] valid_history_r;

  always_ff @(posedge i_clk) begin
    valid_history_r <= {valid_history_r[2:0], req_valid};
  end

  always_comb begin
    if (cycle_r == CYCLE_W'(DONE_CYCLE + CHECK_CYCLES - 1)) begin
      assert (u_top.engine_idle_r && (valid_history_r == '0) && !req_valid);
    end
  end

endmodule
