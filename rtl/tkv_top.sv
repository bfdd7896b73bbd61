// Tilefish-KVPA page allocator top level
//
// The front end accepts one request per cycle into the issue unit, which fires
// allocations into the split engine and frees into the coalescing engine. Both
// engines act on the per-order free maps and the order table in a fixed-timing
// pipeline, so every micro-op reaches its map in acceptance order. The
// initializer owns the map update ports until the pool is built.
module tkv_top
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 20,
    parameter int unsigned MAX_ORDER = 10,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned TAG_W = 8,
    // Enough slots per stream for one request every two cycles in aggregate
    parameter int unsigned RSP_SLOTS = (NUM_STREAMS == 1) ? 6 : (NUM_STREAMS == 2) ? 3 : 2,
    parameter int unsigned NUM_RSV = 4,
    parameter logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] RSV_BASE = '0,
    parameter logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] RSV_COUNT = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request channels
    input  logic [NUM_STREAMS-1:0]                     i_req_valid,
    output logic [NUM_STREAMS-1:0]                     o_req_ready,
    input  logic [NUM_STREAMS-1:0][         TAG_W-1:0] i_req_tag,
    input  logic [NUM_STREAMS-1:0][               1:0] i_req_op,
    input  logic [NUM_STREAMS-1:0][   TKV_ORDER_W-1:0] i_req_order,
    input  logic [NUM_STREAMS-1:0][   TKV_COUNT_W-1:0] i_req_count,
    input  logic [NUM_STREAMS-1:0][TKV_REQ_PAGE_W-1:0] i_req_page,

    // Response channels
    output logic [NUM_STREAMS-1:0]                                    o_rsp_valid,
    input  logic [NUM_STREAMS-1:0]                                    i_rsp_ready,
    output logic [NUM_STREAMS-1:0][        TAG_W-1:0]                 o_rsp_tag,
    output logic [NUM_STREAMS-1:0][              2:0]                 o_rsp_status,
    output logic [NUM_STREAMS-1:0][  TKV_COUNT_W-1:0]                 o_rsp_count,
    output logic [NUM_STREAMS-1:0][TKV_BATCH_MAX-1:0][TKV_PAGE_W-1:0] o_rsp_page,

    // APB4 register port
    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  logic [TKV_APB_ADDR_W-1:0] i_paddr,
    input  logic [TKV_APB_DATA_W-1:0] i_pwdata,
    input  logic [               3:0] i_pstrb,
    input  logic [               2:0] i_pprot,
    output logic                      o_pready,
    output logic [TKV_APB_DATA_W-1:0] o_prdata,
    output logic                      o_pslverr,

    output logic o_irq
);

  // Marks that can still reach the order table from a cycle in which its
  // o_busy is low: the allocations in X2, X1 and the issue slot, and four in
  // the issue queue, in acceptance or granted.
  localparam int unsigned MARK_RESERVE = 7;

  // Issue queue between front end and issue unit
  logic                                             op_valid;
  op_t                                              op_head;
  logic                                             op_pop;

  // Fired operations
  logic                                             alloc_fire;
  logic                                             free_fire;
  op_t                                              fire_op;
  plan_t                                            fire_plan;
  ahead_t      [MAX_ORDER-1:0]                      ahead_map;
  ahead_t                                           ahead_table;
  op_t                                              op_next;
  logic                                             op_next_valid;
  logic                                             push_free;
  op_t                                              push_op;

  // Slot writes and error records
  rsp_wr_t                                          split_rsp;
  rsp_wr_t                                          merge_rsp;
  err_rec_t                                         decode_err;
  err_rec_t                                         check_err;

  // Free map ports, one per order
  block_t      [MAX_ORDER-1:0][TKV_QUEUE_DEPTH-1:0] queue_block;
  qcount_t     [MAX_ORDER-1:0]                      queue_count;
  count_t      [MAX_ORDER-1:0]                      pop_n;
  logic        [MAX_ORDER-1:0]                      tail_valid;
  block_t      [MAX_ORDER-1:0]                      tail_block;
  logic        [MAX_ORDER-1:0]                      probe_valid;
  block_t      [MAX_ORDER-1:0]                      probe_block;
  logic        [MAX_ORDER-1:0]                      probe_free;
  map_upd_t    [MAX_ORDER-1:0]                      merge_upd;
  map_upd_t    [MAX_ORDER-1:0]                      map_upd;
  logic        [MAX_ORDER-1:0]                      map_busy;
  logic        [MAX_ORDER-1:0]                      map_busy_soon;
  logic        [MAX_ORDER-1:0]                      map_refill;
  logic        [MAX_ORDER-1:0]                      map_idle;

  // Order table ports
  mark_t                                            mark;
  check_t                                           check;
  status_e                                          check_status;
  logic                                             table_busy;
  logic                                             table_idle;

  // Counts and initialization
  free_count_t [MAX_ORDER-1:0]                      free_count;
  merge_t                                           merge;
  init_blk_t                                        init_blk;
  logic                                             init_clear;
  logic                                             init_clear_ahead;
  logic                                             init_done;
  logic                                             init_start;
  logic                                             engine_busy_r;
  logic                                             engine_idle_r;
  logic                                             front_idle_r;
  logic                                             table_clear;
  logic                                             issue_clear;
  qcount_t     [MAX_ORDER-1:0]                      queue_room;
  logic        [MAX_ORDER-1:0]                      queue_stocked;
  logic        [MAX_ORDER-1:0]                      queue_short;
  logic                                             front_idle;
  logic                                             issue_idle;
  logic        [  NUM_STREAMS-1:0]                  front_req_ready;
  logic        [  NUM_STREAMS-1:0]                  front_rsp_valid;
  logic                                             port_open;

  logic        [  NUM_RSV-1:0][ TKV_REQ_PAGE_W-1:0] rsv_base;
  logic        [  NUM_RSV-1:0][ TKV_REQ_PAGE_W-1:0] rsv_count;

  // Reset pipeline
  //
  // i_rst_n reaches rst_in_r alone, and every unit and every map is reset by
  // its own copy of it one cycle later, so all of them leave reset at the same
  // edge. Each copy is a kept process in a generate block of its own, because
  // synthesis merges flops that load the same net, and it merges a vector
  // loaded by one process bit by bit even with the attribute. Simulation
  // starts the pipeline low so that the unit assertions stay off until the
  // held-low input arrives, and the logic does not depend on it.
  localparam int unsigned RST_TABLE = 0;
  localparam int unsigned RST_FRONT = 1;
  localparam int unsigned RST_ISSUE = 2;
  localparam int unsigned RST_SPLIT = 3;
  localparam int unsigned RST_MERGE = 4;
  localparam int unsigned RST_INIT = 5;
  localparam int unsigned RST_REGS = 6;
  localparam int unsigned RST_TOP = 7;
  localparam int unsigned RST_MAP = 8;
  localparam int unsigned RST_COPIES = RST_MAP + MAX_ORDER;

  logic [RST_COPIES-1:0] rst_copy;
  logic                  rst_table_n;
  logic                  rst_front_n;
  logic                  rst_issue_n;
  logic                  rst_split_n;
  logic                  rst_merge_n;
  logic                  rst_init_n;
  logic                  rst_regs_n;
  logic                  rst_top_n;

`ifndef SYNTHESIS
  /* verilator lint_off PROCASSINIT */
  logic rst_in_r = 1'b0;
  /* verilator lint_on PROCASSINIT */
`else
  logic rst_in_r;
`endif

  (* keep *)
  always_ff @(posedge i_clk) begin : p_rst_in
    rst_in_r <= i_rst_n;
  end

  for (genvar c = 0; c < RST_COPIES; c++) begin : g_rst_copy
`ifndef SYNTHESIS
    /* verilator lint_off PROCASSINIT */
    logic rst_n_r = 1'b0;
    /* verilator lint_on PROCASSINIT */
`else
    logic rst_n_r;
`endif

    (* keep *)
    always_ff @(posedge i_clk) begin : p_copy
      rst_n_r <= rst_in_r;
    end

    assign rst_copy[c] = rst_n_r;
  end

  assign rst_table_n = rst_copy[RST_TABLE];
  assign rst_front_n = rst_copy[RST_FRONT];
  assign rst_issue_n = rst_copy[RST_ISSUE];
  assign rst_split_n = rst_copy[RST_SPLIT];
  assign rst_merge_n = rst_copy[RST_MERGE];
  assign rst_init_n  = rst_copy[RST_INIT];
  assign rst_regs_n  = rst_copy[RST_REGS];
  assign rst_top_n   = rst_copy[RST_TOP];

  // Request and response handshakes
  //
  // The front end runs on for two cycles after the first edge that samples
  // i_rst_n low, so we close its handshakes at the ports. rst_in_r covers the
  // first of those cycles and the front end's own copy the second, which a
  // reset of one edge needs.
  assign port_open   = rst_in_r && rst_front_n;
  assign o_req_ready = front_req_ready & {NUM_STREAMS{port_open}};
  assign o_rsp_valid = front_rsp_valid & {NUM_STREAMS{port_open}};

  // Initializer handshake
  //
  // Every idle flag lags the engine by one cycle, and the front end's, which
  // STATUS.IDLE reads without a lag, is delayed here to match the others.
  always_ff @(posedge i_clk) begin
    if (!rst_top_n) begin
      front_idle_r  <= 1'b1;
      engine_busy_r <= 1'b0;
      engine_idle_r <= 1'b1;
    end else begin
      front_idle_r  <= front_idle;
      engine_busy_r <= (|map_busy) | table_busy;
      engine_idle_r <= (&map_idle) & table_idle & issue_idle & front_idle_r;
    end
  end

  // Clear copies
  //
  // The order table, the issue unit and every map take the initializer's
  // clear through a kept copy of their own, like the reset copies. A map
  // registers its clear once more at its port, so its copy is taken from the
  // initializer's early clear, one cycle ahead, and every unit still clears in
  // the same cycle.
  localparam int unsigned CLEAR_TABLE = 0;
  localparam int unsigned CLEAR_ISSUE = 1;
  localparam int unsigned CLEAR_MAP = 2;
  localparam int unsigned CLEAR_COPIES = CLEAR_MAP + MAX_ORDER;

  logic [CLEAR_COPIES-1:0] clear_copy;

  for (genvar c = 0; c < CLEAR_COPIES; c++) begin : g_clear_copy
    logic clear_r;

    (* keep *)
    always_ff @(posedge i_clk) begin : p_copy
      if (!rst_top_n) begin
        clear_r <= 1'b0;
      end else begin
        clear_r <= (c >= CLEAR_MAP) ? init_clear_ahead : init_clear;
      end
    end

    assign clear_copy[c] = clear_r;
  end

  assign table_clear = clear_copy[CLEAR_TABLE];
  assign issue_clear = clear_copy[CLEAR_ISSUE];

  tkv_frontend #(
      .NUM_PAGES  (NUM_PAGES),
      .MAX_ORDER  (MAX_ORDER),
      .NUM_STREAMS(NUM_STREAMS),
      .TAG_W      (TAG_W),
      .RSP_SLOTS  (RSP_SLOTS)
  ) u_frontend (
      .i_clk       (i_clk),
      .i_rst_n     (rst_front_n),
      .i_req_valid (i_req_valid),
      .o_req_ready (front_req_ready),
      .i_req_tag   (i_req_tag),
      .i_req_op    (i_req_op),
      .i_req_order (i_req_order),
      .i_req_count (i_req_count),
      .i_req_page  (i_req_page),
      .o_rsp_valid (front_rsp_valid),
      .i_rsp_ready (i_rsp_ready),
      .o_rsp_tag   (o_rsp_tag),
      .o_rsp_status(o_rsp_status),
      .o_rsp_count (o_rsp_count),
      .o_rsp_page  (o_rsp_page),
      .i_accept_en (init_done),
      .i_room      (queue_room),
      .i_stocked   (queue_stocked),
      .i_map_busy  (map_busy),
      .i_busy_soon (map_busy_soon),
      .i_table_busy(table_busy),
      .o_short     (queue_short),
      .o_op_valid  (op_valid),
      .o_op        (op_head),
      .i_op_pop    (op_pop),
      .o_op_next_valid(op_next_valid),
      .o_op_next   (op_next),
      .o_push_free (push_free),
      .o_push_op   (push_op),
      .i_alloc_fire(alloc_fire),
      .i_free_fire (free_fire),
      .i_fire_op   (fire_op),
      .i_split_rsp (split_rsp),
      .i_merge_rsp (merge_rsp),
      .o_err       (decode_err),
      .o_idle      (front_idle)
  );

  tkv_issue #(
      .NUM_PAGES(NUM_PAGES),
      .MAX_ORDER(MAX_ORDER)
  ) u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (rst_issue_n),
      .i_clear      (issue_clear),
      .i_op_valid   (op_valid),
      .i_op         (op_head),
      .o_op_pop     (op_pop),
      .i_op_next_valid(op_next_valid),
      .i_op_next    (op_next),
      .i_push_free  (push_free),
      .i_push_op    (push_op),
      .i_queue_count(queue_count),
      .i_map_busy   (map_busy),
      .i_short      (queue_short),
      .i_busy_soon  (map_busy_soon),
      .i_refill     (map_refill),
      .i_init_blk   (init_blk),
      .i_merge      (merge),
      .o_alloc_fire (alloc_fire),
      .o_free_fire  (free_fire),
      .o_fire_op    (fire_op),
      .o_fire_plan  (fire_plan),
      .o_ahead_map  (ahead_map),
      .o_ahead_table(ahead_table),
      .o_room       (queue_room),
      .o_stocked    (queue_stocked),
      .o_free_count (free_count),
      .o_idle       (issue_idle)
  );

  tkv_split_engine #(
      .NUM_PAGES(NUM_PAGES),
      .MAX_ORDER(MAX_ORDER)
  ) u_split (
      .i_clk        (i_clk),
      .i_rst_n      (rst_split_n),
      .i_fire       (alloc_fire),
      .i_op         (fire_op),
      .i_plan       (fire_plan),
      .i_queue_block(queue_block),
      .o_pop_n      (pop_n),
      .o_tail_valid (tail_valid),
      .o_tail_block (tail_block),
      .o_mark       (mark),
      .o_rsp        (split_rsp)
  );

  tkv_coalesce #(
      .NUM_PAGES(NUM_PAGES),
      .MAX_ORDER(MAX_ORDER)
  ) u_coalesce (
      .i_clk         (i_clk),
      .i_rst_n       (rst_merge_n),
      .i_fire        (free_fire),
      .i_op          (fire_op),
      .o_probe_valid (probe_valid),
      .o_probe_block (probe_block),
      .i_probe_free  (probe_free),
      .o_check       (check),
      .i_check_status(check_status),
      .o_upd         (merge_upd),
      .o_merge       (merge),
      .o_rsp         (merge_rsp),
      .o_err         (check_err)
  );

  // Free maps, with the initializer on the update port while it builds the pool
  //
  // Every map takes its reset, the clear and the initializer's block through
  // copies of its own, which the placer keeps beside the map. The reset and
  // clear copies are generated with the others above.
  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_map
    localparam int unsigned BLOCK_BITS = $clog2(NUM_PAGES) - m;

    logic                  init_valid_r;
    logic [BLOCK_BITS-1:0] init_block_r;

    (* keep *)
    always_ff @(posedge i_clk) begin : p_init
      if (!rst_top_n) begin
        init_valid_r <= 1'b0;
      end else begin
        init_valid_r <= init_blk.valid && (init_blk.order == order_t'(m));
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin : p_init_block
      init_block_r <= init_blk.block[BLOCK_BITS-1:0];
    end

    always_comb begin
      map_upd[m] = merge_upd[m];
      if (init_valid_r) begin
        map_upd[m].valid = 1'b1;
        map_upd[m].kind  = UPD_INSERT;
        map_upd[m].block = block_t'(init_block_r);
      end
    end

    tkv_free_map #(
        .NUM_PAGES(NUM_PAGES),
        .MAX_ORDER(MAX_ORDER),
        .ORDER    (m)
    ) u_map (
        .i_clk        (i_clk),
        .i_rst_n      (rst_copy[RST_MAP+m]),
        .i_clear      (clear_copy[CLEAR_MAP+m]),
        .i_ahead      (ahead_map[m]),
        .o_queue_block(queue_block[m]),
        .o_queue_count(queue_count[m]),
        .i_pop_n      (pop_n[m]),
        .i_tail_valid (tail_valid[m]),
        .i_tail_block (tail_block[m]),
        .i_probe_valid(probe_valid[m]),
        .i_probe_block(probe_block[m]),
        .o_probe_free (probe_free[m]),
        .i_upd        (map_upd[m]),
        .o_busy       (map_busy[m]),
        .o_busy_soon  (map_busy_soon[m]),
        .o_refill     (map_refill[m]),
        .o_idle       (map_idle[m])
    );
  end

  tkv_order_table #(
      .NUM_PAGES   (NUM_PAGES),
      .MAX_ORDER   (MAX_ORDER),
      .MARK_RESERVE(MARK_RESERVE)
  ) u_order_table (
      .i_clk         (i_clk),
      .i_rst_n       (rst_table_n),
      .i_clear       (table_clear),
      .i_ahead       (ahead_table),
      .i_mark        (mark),
      .i_check       (check),
      .o_check_status(check_status),
      .o_busy        (table_busy),
      .o_idle        (table_idle)
  );

  tkv_init #(
      .NUM_PAGES(NUM_PAGES),
      .MAX_ORDER(MAX_ORDER),
      .NUM_RSV  (NUM_RSV)
  ) u_init (
      .i_clk        (i_clk),
      .i_rst_n      (rst_init_n),
      .i_start      (init_start),
      .i_rsv_base   (rsv_base),
      .i_rsv_count  (rsv_count),
      .o_clear_ahead(init_clear_ahead),
      .o_clear      (init_clear),
      .i_busy       (engine_busy_r),
      .i_idle       (engine_idle_r),
      .o_blk        (init_blk),
      .o_done       (init_done)
  );

  tkv_regs #(
      .NUM_PAGES  (NUM_PAGES),
      .MAX_ORDER  (MAX_ORDER),
      .NUM_STREAMS(NUM_STREAMS),
      .RSP_SLOTS  (RSP_SLOTS),
      .NUM_RSV    (NUM_RSV),
      .RSV_BASE   (RSV_BASE),
      .RSV_COUNT  (RSV_COUNT)
  ) u_regs (
      .i_clk       (i_clk),
      .i_rst_n     (rst_regs_n),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pprot     (i_pprot),
      .o_pready    (o_pready),
      .o_prdata    (o_prdata),
      .o_pslverr   (o_pslverr),
      .o_irq       (o_irq),
      .i_free_count(free_count),
      .i_init_done (init_done),
      .i_idle      (front_idle),
      .i_decode_err(decode_err),
      .i_check_err (check_err),
      .o_rsv_base  (rsv_base),
      .o_rsv_count (rsv_count),
      .o_reinit    (init_start)
  );

  // Build parameter ranges
  if (NUM_PAGES < (1 << 12) || NUM_PAGES > (1 << TKV_PAGE_W) || (NUM_PAGES & (NUM_PAGES - 1)) != 0)
  begin : g_bad_pages
    $error("NUM_PAGES must be a power of two from 2^12 to 2^20");
  end
  if (MAX_ORDER < 4 || MAX_ORDER > TKV_ORDERS_MAX) begin : g_bad_orders
    $error("MAX_ORDER must be 4 to 10");
  end
  if (NUM_STREAMS < 1 || NUM_STREAMS > TKV_STREAMS_MAX) begin : g_bad_streams
    $error("NUM_STREAMS must be 1 to 8");
  end
  if (TAG_W < 1 || TAG_W > TKV_TAG_W_MAX) begin : g_bad_tag
    $error("TAG_W must be 1 to 16");
  end
  if (RSP_SLOTS < 1 || RSP_SLOTS > (1 << TKV_SLOT_W)) begin : g_bad_slots
    $error("RSP_SLOTS must be 1 to 8");
  end
  if (NUM_RSV < 1 || NUM_RSV > TKV_NUM_RSV_MAX) begin : g_bad_rsv
    $error("NUM_RSV must be 1 to 8");
  end

`ifndef SYNTHESIS

  // Early reads name a block of the pool and never come during a clear
  a_ahead_in_pool :
  assert property (@(posedge i_clk) disable iff (!rst_top_n)
      ahead_table.valid |-> (32'(ahead_table.page) < NUM_PAGES) &&
                            (32'(ahead_table.order) < MAX_ORDER) && !init_clear &&
                            !table_clear);

  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_ahead_check
    a_ahead_map_in_pool :
    assert property (@(posedge i_clk) disable iff (!rst_top_n)
        ahead_map[m].valid |-> (32'(ahead_map[m].page) < NUM_PAGES) &&
                               (32'(ahead_map[m].order) <= m) && !init_clear &&
                               !clear_copy[CLEAR_MAP+m]);

    // Each map registers its clear at its port, so its own copy must line up
    // with the clears of the issue unit and the order table
    a_map_clear_aligned :
    assert property (@(posedge i_clk) disable iff (!rst_top_n)
        (g_map[m].u_map.clear_r == issue_clear) && (issue_clear == table_clear));
  end

  // Port-level bookkeeping of every stream
  //
  // We keep the tags of accepted requests in acceptance order and match each
  // response taken against the oldest one, and count the slot writes of every
  // unit against the acceptances. A response that never comes trips the
  // answer limit, which is far above every latency bound and only catches a
  // lost response.
  localparam int unsigned ANSWER_LIMIT = 256;
  localparam int unsigned TRACK_W = $clog2(RSP_SLOTS + 1);
  localparam int unsigned WAIT_W = $clog2(ANSWER_LIMIT + 1);

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_check_stream
    logic [RSP_SLOTS-1:0][TAG_W-1:0] tag_track_r;
    logic [  TRACK_W-1:0]            accepted_r;
    logic [  TRACK_W-1:0]            written_r;
    logic [  TRACK_W-1:0]            holding;
    logic [   WAIT_W-1:0]            unanswered_r;
    logic                            req_accept;
    logic                            rsp_taken;
    logic [          1:0]            slot_writes;

    // The front end's own handshakes, which the port gate hides in the two
    // cycles after the first low reset edge
    assign req_accept = i_req_valid[s] && front_req_ready[s];
    assign rsp_taken = front_rsp_valid[s] && i_rsp_ready[s];
    assign holding = accepted_r - TRACK_W'(rsp_taken);
    assign slot_writes = 2'(u_frontend.g_stream[s].u_slots.i_wr[0].valid) +
        2'(u_frontend.g_stream[s].u_slots.i_wr[1].valid) +
        2'(u_frontend.g_stream[s].u_slots.i_wr[2].valid);

    always_ff @(posedge i_clk) begin
      if (!rst_top_n) begin
        accepted_r   <= '0;
        written_r    <= '0;
        unanswered_r <= '0;
      end else begin
        accepted_r <= holding + TRACK_W'(req_accept);
        written_r  <= written_r + TRACK_W'(slot_writes) - TRACK_W'(rsp_taken);
        if ((accepted_r != '0) && !front_rsp_valid[s]) begin
          unanswered_r <= (unanswered_r == WAIT_W'(ANSWER_LIMIT)) ? unanswered_r :
              unanswered_r + 1'b1;
        end else begin
          unanswered_r <= '0;
        end
      end
    end

    // Tags shift down as responses are taken
    always_ff @(posedge i_clk) begin
      if (rsp_taken) begin
        for (int e = 0; e + 1 < RSP_SLOTS; e++) begin
          tag_track_r[e] <= tag_track_r[e+1];
        end
      end
      for (int e = 0; e < RSP_SLOTS; e++) begin
        if (req_accept && (holding == TRACK_W'(e))) begin
          tag_track_r[e] <= i_req_tag[s];
        end
      end
    end

    // A known request is still valid, and a grant that is not a repeat is
    // always taken. Both rest on the valid holding until its acceptance,
    // which a stream may break while i_rst_n is low, and the front end runs
    // on for two cycles after that with its handshakes closed at the ports.
    a_known_still_valid :
    assert property (@(posedge i_clk) disable iff (!rst_top_n || !i_rst_n || !port_open)
        u_frontend.known_r[s] |-> i_req_valid[s]);

    a_grant_taken :
    assert property (@(posedge i_clk) disable iff (!rst_top_n || !i_rst_n || !port_open)
        o_req_ready[s] && !u_frontend.repeat_r |-> i_req_valid[s]);

    // A response leaves only for an accepted request, oldest first
    a_response_after_accept :
    assert property (@(posedge i_clk) disable iff (!rst_top_n)
        front_rsp_valid[s] |-> (accepted_r != '0) && (written_r != '0));

    a_response_in_order :
    assert property (@(posedge i_clk) disable iff (!rst_top_n)
        front_rsp_valid[s] |-> o_rsp_tag[s] == tag_track_r[0]);

    // Every accepted request is written exactly once into its slot
    a_written_once :
    assert property (@(posedge i_clk) disable iff (!rst_top_n)
        32'(written_r) + 32'(slot_writes) <= 32'(accepted_r) + 32'(req_accept));

    a_answered :
    assert property (@(posedge i_clk) disable iff (!rst_top_n) unanswered_r < WAIT_W'(ANSWER_LIMIT));
  end

  // Exclusive ownership of every page
  // We follow every page through the micro-ops at the map and table ports,
  // together with the order of the block that holds it. A page is free from
  // its insert to its pop or remove, live from its mark to the passed check of
  // its block, and neither in between. A free block may only land on pages
  // that are neither free nor live, unless a remove or pop of the same cycle
  // takes them out at their own order first, as in a merge or a split tail,
  // and a mark only on pages in between. A pop, remove or passed check must
  // find its block at its own order, and every block in a queue, a staging
  // register or a refill register must be free at the order of its map.
  localparam int unsigned OWN_PAGE_W = $clog2(NUM_PAGES);
  localparam int unsigned OWN_INSERTS = 2 * MAX_ORDER;

  typedef enum logic [1:0] {
    OWN_NONE = 2'd0,
    OWN_FREE = 2'd1,
    OWN_LIVE = 2'd2
  } own_e;

  own_e   own_r           [NUM_PAGES];
  order_t own_order_r     [NUM_PAGES];
  check_t own_check_r;
  logic   own_overlap_r;
  logic   own_free_live_r;
  logic   own_lost_r;

  function automatic logic [OWN_PAGE_W-1:0] own_page(block_t block, int m, int q);
    return OWN_PAGE_W'((32'(block) << m) + 32'(q));
  endfunction

  // Pop or remove of the page at the given order in this cycle
  function automatic logic own_taken_now(logic [OWN_PAGE_W-1:0] page, order_t order);
    logic taken;
    taken = 1'b0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (order_t'(m) == order) begin
        if (map_upd[m].valid && (map_upd[m].kind == UPD_REMOVE)
            && ((page >> m) == OWN_PAGE_W'(map_upd[m].block))) begin
          taken = 1'b1;
        end
        for (int i = 0; i < TKV_QUEUE_DEPTH; i++) begin
          if ((count_t'(i) < pop_n[m]) && ((page >> m) == OWN_PAGE_W'(queue_block[m][i]))) begin
            taken = 1'b1;
          end
        end
      end
    end
    return taken;
  endfunction

  function automatic logic own_apart(order_t order_a, block_t block_a, order_t order_b,
                                     block_t block_b);
    int unsigned first_a;
    int unsigned first_b;
    first_a = 32'(own_page(block_a, int'(order_a), 0));
    first_b = 32'(own_page(block_b, int'(order_b), 0));
    return (first_a + (32'd1 << order_a) <= first_b) || (first_b + (32'd1 << order_b) <= first_a);
  endfunction

  // Blocks that land in one cycle
  // The per-page update below sees only the state before the cycle, so two
  // inserts, two marks or an insert and a mark on one page in the same cycle
  // are compared here.
  logic   [OWN_INSERTS-1:0] own_ins_valid;
  order_t [OWN_INSERTS-1:0] own_ins_order;
  block_t [OWN_INSERTS-1:0] own_ins_block;
  logic                     own_land_overlap;

  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      own_ins_valid[2*m]   = map_upd[m].valid && (map_upd[m].kind == UPD_INSERT);
      own_ins_order[2*m]   = order_t'(m);
      own_ins_block[2*m]   = map_upd[m].block;
      own_ins_valid[2*m+1] = tail_valid[m];
      own_ins_order[2*m+1] = order_t'(m);
      own_ins_block[2*m+1] = tail_block[m];
    end

    own_land_overlap = 1'b0;
    for (int a = 0; a < OWN_INSERTS; a++) begin
      for (int b = a + 1; b < OWN_INSERTS; b++) begin
        if (own_ins_valid[a] && own_ins_valid[b] && !own_apart(
                own_ins_order[a], own_ins_block[a], own_ins_order[b], own_ins_block[b]
            )) begin
          own_land_overlap = 1'b1;
        end
      end
    end
    for (int i = 0; i < TKV_BATCH_MAX; i++) begin
      if (mark.valid && mark.mask[i]) begin
        for (int j = i + 1; j < TKV_BATCH_MAX; j++) begin
          if (mark.mask[j] && (OWN_PAGE_W'(mark.block[j]) == OWN_PAGE_W'(mark.block[i]))) begin
            own_land_overlap = 1'b1;
          end
        end
        for (int a = 0; a < OWN_INSERTS; a++) begin
          if (own_ins_valid[a] && !own_apart(
                  mark.order, mark.block[i], own_ins_order[a], own_ins_block[a]
              )) begin
            own_land_overlap = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    own_overlap_r   <= 1'b0;
    own_free_live_r <= 1'b0;
    own_lost_r      <= 1'b0;
    if (!rst_top_n) begin
      own_check_r.valid <= 1'b0;
    end else begin
      own_check_r <= check;
    end

    if (!rst_top_n || table_clear) begin
      for (int p = 0; p < NUM_PAGES; p++) begin
        own_r[p] <= OWN_NONE;
      end
    end else begin
      // Pops and removes
      for (int m = 0; m < MAX_ORDER; m++) begin
        if (map_upd[m].valid && (map_upd[m].kind == UPD_REMOVE)) begin
          for (int q = 0; q < (1 << m); q++) begin
            if ((own_r[own_page(map_upd[m].block, m, q)] != OWN_FREE)
                || (own_order_r[own_page(map_upd[m].block, m, q)] != order_t'(m))) begin
              own_lost_r <= 1'b1;
            end
            own_r[own_page(map_upd[m].block, m, q)] <= OWN_NONE;
          end
        end
        for (int i = 0; i < TKV_QUEUE_DEPTH; i++) begin
          if (count_t'(i) < pop_n[m]) begin
            for (int q = 0; q < (1 << m); q++) begin
              if ((own_r[own_page(queue_block[m][i], m, q)] != OWN_FREE)
                  || (own_order_r[own_page(queue_block[m][i], m, q)] != order_t'(m))) begin
                own_lost_r <= 1'b1;
              end
              own_r[own_page(queue_block[m][i], m, q)] <= OWN_NONE;
            end
          end
        end
      end

      // Passed checks
      if (own_check_r.valid && (check_status == ST_OK)) begin
        for (int q = 0; q < (1 << own_check_r.order); q++) begin
          if ((own_r[own_page(own_check_r.page, 0, q)] != OWN_LIVE)
              || (own_order_r[own_page(own_check_r.page, 0, q)] != own_check_r.order)) begin
            own_lost_r <= 1'b1;
          end
          own_r[own_page(own_check_r.page, 0, q)] <= OWN_NONE;
        end
      end

      // Inserts, split tails included
      for (int a = 0; a < OWN_INSERTS; a++) begin
        if (own_ins_valid[a]) begin
          for (int q = 0; q < (1 << own_ins_order[a]); q++) begin
            case (own_r[own_page(own_ins_block[a], int'(own_ins_order[a]), q)])
              OWN_LIVE: own_free_live_r <= 1'b1;
              OWN_FREE: begin
                if (!own_taken_now(
                        own_page(own_ins_block[a], int'(own_ins_order[a]), q),
                        own_order_r[own_page(own_ins_block[a], int'(own_ins_order[a]), q)]
                    )) begin
                  own_overlap_r <= 1'b1;
                end
              end
              default: ;
            endcase
            own_r[own_page(own_ins_block[a], int'(own_ins_order[a]), q)] <= OWN_FREE;
            own_order_r[own_page(own_ins_block[a], int'(own_ins_order[a]), q)] <= own_ins_order[a];
          end
        end
      end

      // Marks
      for (int i = 0; i < TKV_BATCH_MAX; i++) begin
        if (mark.valid && mark.mask[i]) begin
          for (int q = 0; q < (1 << mark.order); q++) begin
            if (own_r[own_page(mark.block[i], int'(mark.order), q)] != OWN_NONE) begin
              own_free_live_r <= 1'b1;
            end
            own_r[own_page(mark.block[i], int'(mark.order), q)] <= OWN_LIVE;
            own_order_r[own_page(mark.block[i], int'(mark.order), q)] <= mark.order;
          end
        end
      end
    end
  end

  // Queued and staged blocks
  // The first page of a block stands for the whole block, because the
  // checks above flag any block that lands on part of another.
  logic [MAX_ORDER-1:0] own_misplaced;

  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_own_place
    always_comb begin
      own_misplaced[m] = 1'b0;
      for (int i = 0; i < TKV_QUEUE_DEPTH; i++) begin
        if ((qcount_t'(i) < queue_count[m])
            && ((own_r[own_page(queue_block[m][i], m, 0)] != OWN_FREE)
                || (own_order_r[own_page(queue_block[m][i], m, 0)] != order_t'(m)))) begin
          own_misplaced[m] = 1'b1;
        end
      end
      if (32'(g_map[m].u_map.stage_r) != 0) begin
        for (int b = 0; b < TKV_WORD_W; b++) begin
          if (g_map[m].u_map.stage_bits_r[b]) begin
            if ((own_r[own_page(block_t'((32'(g_map[m].u_map.stage_word_r) << TKV_WORD_BITS_W)
                    | 32'(b)), m, 0)] != OWN_FREE) || (own_order_r[own_page(
                    block_t'((32'(g_map[m].u_map.stage_word_r) << TKV_WORD_BITS_W) | 32'(b)), m, 0
                )] != order_t'(m))) begin
              own_misplaced[m] = 1'b1;
            end
          end
        end
      end
    end

    a_held_blocks_free :
    assert property (@(posedge i_clk) disable iff (!rst_top_n) !own_misplaced[m])
    else $error("queued or staged block of order %0d that is not free at that order", m);
  end

  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_own_refill
    a_refill_block_free :
    assert property (@(posedge i_clk) disable iff (!rst_top_n)
        g_map[m].u_map.refill_valid_r |->
            (own_r[own_page(block_t'(g_map[m].u_map.refill_block_r), m, 0)] == OWN_FREE)
            && (own_order_r[own_page(block_t'(g_map[m].u_map.refill_block_r), m, 0)]
                == order_t'(m)))
    else $error("refill block of order %0d that is not free at that order", m);
  end

  a_free_blocks_apart :
  assert property (@(posedge i_clk) disable iff (!rst_top_n) !own_overlap_r)
  else $error("free block inserted over a free page");

  a_blocks_land_apart :
  assert property (@(posedge i_clk) disable iff (!rst_top_n) !own_land_overlap)
  else $error("two blocks inserted or marked on one page in the same cycle");

  a_free_not_live :
  assert property (@(posedge i_clk) disable iff (!rst_top_n) !own_free_live_r)
  else $error("page both free and allocated");

  a_owned_on_release :
  assert property (@(posedge i_clk) disable iff (!rst_top_n) !own_lost_r)
  else $error("pop, remove or passed check of a page not held that way at its order");
`endif

endmodule
