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

  // Tracked page, any page of the pool, fixed for the whole trace
  pool_page_t tracked;

  always_ff @(posedge i_clk) begin
    tracked <= tracked;
  end

  // Micro-ops at the map and table ports, and the places a queue holds
  map_upd_t [MAX_ORDER-1:0]                      map_upd;
  count_t   [MAX_ORDER-1:0]                      pop_n;
  block_t   [MAX_ORDER-1:0][TKV_QUEUE_DEPTH-1:0] queue_block;
  qcount_t  [MAX_ORDER-1:0]                      queue_count;
  logic     [MAX_ORDER-1:0]                      tail_valid;
  block_t   [MAX_ORDER-1:0]                      tail_block;
  mark_t                                         mark;
  check_t                                        check;
  status_e                                       check_status;
  logic                                          init_clear;
  logic                                          init_done;
  logic     [MAX_ORDER-1:0]                      staged;
  logic     [MAX_ORDER-1:0]                      refilled;

  assign map_upd      = u_top.map_upd;
  assign pop_n        = u_top.pop_n;
  assign queue_block  = u_top.queue_block;
  assign queue_count  = u_top.queue_count;
  assign tail_valid   = u_top.tail_valid;
  assign tail_block   = u_top.tail_block;
  assign mark         = u_top.mark;
  assign check        = u_top.check;
  assign check_status = u_top.check_status;
  assign init_clear   = u_top.init_clear;
  assign init_done    = u_top.init_done;

  // A map drops the block bits above its own width at the port, so blocks
  // are compared as the pages they name inside the pool.
  function automatic logic covers(block_t block, int m);
    return pool_page_t'(32'(block) << m) == (tracked & ~pool_page_t'((32'd1 << m) - 1));
  endfunction

  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_stage
    logic   [TKV_WORD_BITS_W-1:0] position;
    block_t                       stage_block;
    logic                         stage_match;

    assign position = TKV_WORD_BITS_W'(tracked >> m);
    assign stage_block = (block_t'(u_top.g_map[m].u_map.stage_word_r) << TKV_WORD_BITS_W)
        | block_t'(position);
    assign stage_match = covers(stage_block, m);
    assign staged[m] = stage_match && (u_top.g_map[m].u_map.stage_r != 0)
        && u_top.g_map[m].u_map.stage_bits_r[position];

    // Block on its way from staging to the queue
    block_t refill_block;
    logic   refill_match;

    assign refill_block = block_t'(u_top.g_map[m].u_map.refill_block_r);
    assign refill_match = covers(refill_block, m);
    assign refilled[m] = refill_match && u_top.g_map[m].u_map.refill_valid_r;
  end

  // Tracked page in this cycle's micro-ops and in the queues
  logic   [MAX_ORDER-1:0] taken;
  logic   [MAX_ORDER-1:0] inserted;
  logic   [MAX_ORDER-1:0] held;
  logic   [MAX_ORDER-1:0] held_twice;
  logic                   marked;
  logic                   marked_twice;
  logic                   released;
  order_t                 insert_order;
  check_t                 check_r;

  always_comb begin
    taken = '0;
    inserted = '0;
    held = '0;
    held_twice = '0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (map_upd[m].valid && (map_upd[m].kind == UPD_REMOVE) && covers(map_upd[m].block, m)) begin
        taken[m] = 1'b1;
      end
      if (map_upd[m].valid && (map_upd[m].kind == UPD_INSERT) && covers(map_upd[m].block, m)) begin
        inserted[m] = 1'b1;
      end
      if (tail_valid[m] && covers(tail_block[m], m)) inserted[m] = 1'b1;
      for (int i = 0; i < TKV_QUEUE_DEPTH; i++) begin
        if ((count_t'(i) < pop_n[m]) && covers(queue_block[m][i], m)) taken[m] = 1'b1;
        if ((qcount_t'(i) < queue_count[m]) && covers(queue_block[m][i], m)) begin
          held_twice[m] = held_twice[m] || held[m];
          held[m] = 1'b1;
        end
      end
      held_twice[m] = held_twice[m] || (held[m] && staged[m]);
      held[m] = held[m] || staged[m];
      held_twice[m] = held_twice[m] || (held[m] && refilled[m]);
      held[m] = held[m] || refilled[m];
    end

    insert_order = '0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (inserted[m]) insert_order = order_t'(m);
    end

    marked = 1'b0;
    marked_twice = 1'b0;
    for (int i = 0; i < TKV_BATCH_MAX; i++) begin
      if (mark.valid && mark.mask[i] && covers(mark.block[i], int'(mark.order))) begin
        marked_twice = marked_twice || marked;
        marked = 1'b1;
      end
    end

    released = check_r.valid && (check_status == ST_OK) &&
        covers(block_t'(check_r.page >> check_r.order), int'(check_r.order));
  end

  // Initial pool at the tracked page, from the reserved ranges
  // The initial block of a page is the largest aligned block around it that
  // holds no reserved page, up to order MAX_ORDER-1.
  function automatic logic range_hit(int unsigned first, int unsigned size);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < NUM_RSV; i++) begin
      if ((RSV_COUNT[i] != '0) && (64'(RSV_BASE[i]) < 64'(first) + 64'(size))
          && (64'(first) < 64'(RSV_BASE[i]) + 64'(RSV_COUNT[i]))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  logic   reserved;
  order_t initial_order;

  always_comb begin
    reserved = range_hit(32'(tracked), 1);
    initial_order = '0;
    for (int m = 1; m < MAX_ORDER; m++) begin
      if (!range_hit(32'(tracked) & ~((32'd1 << m) - 1), 32'd1 << m)) initial_order = order_t'(m);
    end
  end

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
