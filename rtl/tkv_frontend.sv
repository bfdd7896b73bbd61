// Stream front end
//
// One stream per cycle is granted round-robin and accepted in the next cycle
// through a registered ready. At acceptance we decode the request, take a slot
// in the stream's response ring, and either push the operation into the issue
// queue or answer a decode error on the spot. The engines later fill the
// slots, and each ring returns its responses in acceptance order.
module tkv_frontend
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 20,
    parameter int unsigned MAX_ORDER = 10,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned TAG_W = 8,
    parameter int unsigned RSP_SLOTS = 2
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

    input logic i_accept_en,

    // Issue queue head
    output logic o_op_valid,
    output op_t  o_op,
    input  logic i_op_pop,

    // Slot writes from the engines
    input rsp_wr_t i_split_rsp,
    input rsp_wr_t i_merge_rsp,

    output err_rec_t o_err,
    output logic     o_idle
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned POOL_LOG2 = $clog2(NUM_PAGES);
  localparam int unsigned STREAM_IDX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  // Slot writers of every stream
  localparam int unsigned WR_DECODE = 0;
  localparam int unsigned WR_SPLIT = 1;
  localparam int unsigned WR_MERGE = 2;
  localparam int unsigned WRITERS = 3;

  // Grant and acceptance
  logic      [   NUM_STREAMS-1:0]              ready_r;
  logic      [   NUM_STREAMS-1:0]              ready_nxt;
  logic      [   NUM_STREAMS-1:0]              accept;
  logic                                        accept_any;
  logic      [   NUM_STREAMS-1:0]              eligible;
  logic      [   NUM_STREAMS-1:0]              grant;
  // The grant vector is registered as the ready, so its index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [  STREAM_IDX_W-1:0]              grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        queue_room;
  logic      [   NUM_STREAMS-1:0]              slot_free_next;

  // Accepted request
  stream_t                                     acc_stream;
  logic      [         TAG_W-1:0]              acc_tag;
  logic      [               1:0]              acc_op_code;
  op_e                                         acc_op;
  order_t                                      acc_order;
  count_t                                      acc_count;
  req_page_t                                   acc_page;
  slot_t                                       acc_slot;
  slot_t     [   NUM_STREAMS-1:0]              alloc_slot;

  // Decode
  logic      [TKV_REQ_PAGE_W-1:0]              align_mask;
  logic                                        bad_request;
  logic                                        bad_range;
  logic                                        misaligned;
  logic                                        decode_fail;
  status_e                                     decode_status;
  op_t                                         push_op;
  logic                                        push;

  // Issue queue
  logic                                        queue_full;
  logic                                        queue_empty;
  logic      [ QUEUE_COUNT_W-1:0]              queue_count;

  // Slots
  rsp_wr_t   [   NUM_STREAMS-1:0][WRITERS-1:0] slot_wr;
  logic      [   NUM_STREAMS-1:0]              slot_pending;
  status_e   [   NUM_STREAMS-1:0]              rsp_status;

  err_rec_t                                    err_r;
  err_rec_t                                    err_nxt;

  // Accepted request
  assign accept     = i_req_valid & o_req_ready;
  assign accept_any = |accept;

  // The ready is one-hot, so the select is a flat AND-OR rather than a
  // priority chain.
  always_comb begin
    acc_stream  = '0;
    acc_tag     = '0;
    acc_op_code = '0;
    acc_order   = '0;
    acc_count   = '0;
    acc_page    = '0;
    acc_slot    = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      acc_stream |= stream_t'(s) & {TKV_STREAM_W{accept[s]}};
      acc_tag |= i_req_tag[s] & {TAG_W{accept[s]}};
      acc_op_code |= i_req_op[s] & {2{accept[s]}};
      acc_order |= i_req_order[s] & {TKV_ORDER_W{accept[s]}};
      acc_count |= i_req_count[s] & {TKV_COUNT_W{accept[s]}};
      acc_page |= i_req_page[s] & {TKV_REQ_PAGE_W{accept[s]}};
      acc_slot |= alloc_slot[s] & {TKV_SLOT_W{accept[s]}};
    end
  end

  assign acc_op = op_e'(acc_op_code);

  // Decode, first match wins
  always_comb begin
    for (int b = 0; b < TKV_REQ_PAGE_W; b++) begin
      align_mask[b] = (b < int'(acc_order));
    end

    bad_request = (acc_op == OP_RSVD) || (acc_order >= order_t'(MAX_ORDER)) ||
                  ((acc_op == OP_BATCH) &&
                   ((acc_count == '0) || (acc_count > count_t'(TKV_BATCH_MAX))));
    bad_range = (acc_op == OP_FREE) && (acc_page[TKV_REQ_PAGE_W-1:POOL_LOG2] != '0);
    misaligned = (acc_op == OP_FREE) && ((acc_page & align_mask) != '0);
    decode_fail = bad_request || bad_range || misaligned;

    if (bad_request) begin
      decode_status = ST_BAD_REQUEST;
    end else if (bad_range) begin
      decode_status = ST_BAD_RANGE;
    end else begin
      decode_status = ST_MISALIGNED;
    end
  end

  // Issue queue entry
  always_comb begin
    push_op        = '0;
    push_op.op     = acc_op;
    push_op.order  = acc_order;
    push_op.tag    = tag_t'(acc_tag);
    push_op.stream = acc_stream;
    push_op.slot   = acc_slot;
    unique case (acc_op)
      OP_ALLOC: push_op.count = count_t'(1);
      OP_BATCH: push_op.count = acc_count;
      default:  push_op.count = '0;
    endcase
    if (acc_op == OP_FREE) push_op.page = page_t'(acc_page);
  end

  assign push = accept_any && !decode_fail;

  tkv_fifo #(
      .WIDTH($bits(op_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_issue_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (push_op),
      .o_full (queue_full),
      .i_pop  (i_op_pop),
      .o_data (o_op),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign o_op_valid = !queue_empty;

  // Next grant
  //
  // The issue queue's pop is left out of the room count. It comes late from
  // the issue unit's wait logic, and ignoring it costs at most one cycle of
  // acceptance when the queue is nearly full.
  assign queue_room = accept_any ? (queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH - 1)) :
                                   (queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH));

  assign eligible = i_req_valid & ~accept & slot_free_next &
                    {NUM_STREAMS{queue_room && i_accept_en}};

  tkv_rr_arb #(
      .N(NUM_STREAMS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (eligible),
      .i_advance  (|eligible),
      .o_grant    (grant),
      .o_grant_idx(grant_index)
  );

  assign ready_nxt = grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      ready_r <= ready_nxt;
    end
  end

  // Ready falls with i_accept_en in the same cycle, so a re-run of the
  // initializer never sees a request granted just before it started.
  assign o_req_ready = ready_r & {NUM_STREAMS{i_accept_en}};

  // Response slots
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    always_comb begin
      slot_wr[s][WR_DECODE]        = '0;
      slot_wr[s][WR_DECODE].valid  = accept[s] && decode_fail;
      slot_wr[s][WR_DECODE].stream = stream_t'(s);
      slot_wr[s][WR_DECODE].slot   = alloc_slot[s];
      slot_wr[s][WR_DECODE].status = decode_status;

      slot_wr[s][WR_SPLIT]         = i_split_rsp;
      slot_wr[s][WR_SPLIT].valid   = i_split_rsp.valid && (i_split_rsp.stream == stream_t'(s));

      slot_wr[s][WR_MERGE]         = i_merge_rsp;
      slot_wr[s][WR_MERGE].valid   = i_merge_rsp.valid && (i_merge_rsp.stream == stream_t'(s));
    end

    tkv_rsp_slots #(
        .TAG_W    (TAG_W),
        .RSP_SLOTS(RSP_SLOTS),
        .WRITERS  (WRITERS)
    ) u_slots (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_alloc     (accept[s]),
        .i_alloc_tag (i_req_tag[s]),
        .o_alloc_slot(alloc_slot[s]),
        .o_free_next (slot_free_next[s]),
        .i_wr        (slot_wr[s]),
        .o_rsp_valid (o_rsp_valid[s]),
        .i_rsp_ready (i_rsp_ready[s]),
        .o_rsp_tag   (o_rsp_tag[s]),
        .o_rsp_status(rsp_status[s]),
        .o_rsp_count (o_rsp_count[s]),
        .o_rsp_page  (o_rsp_page[s]),
        .o_pending   (slot_pending[s])
    );

    assign o_rsp_status[s] = rsp_status[s];
  end

  // Decode error record
  always_comb begin
    err_nxt        = '0;
    err_nxt.valid  = accept_any && decode_fail;
    err_nxt.status = decode_status;
    err_nxt.stream = acc_stream;
    err_nxt.tag    = tag_t'(acc_tag);
    err_nxt.order  = acc_order;
    err_nxt.page   = acc_page;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= err_nxt;
    end
  end

  assign o_err  = err_r;
  assign o_idle = queue_empty && !(|slot_pending);

`ifndef SYNTHESIS
  a_one_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(accept));

  a_ready_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_ready));

  a_ready_needs_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_accept_en |-> o_req_ready == '0);

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !queue_full);

  a_engine_writes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_split_rsp.valid && i_merge_rsp.valid |->
                   (i_split_rsp.stream != i_merge_rsp.stream) ||
                   (i_split_rsp.slot != i_merge_rsp.slot));

  if (NUM_STREAMS < (1 << TKV_STREAM_W)) begin : g_check_stream
    a_split_stream_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_split_rsp.valid |-> i_split_rsp.stream < stream_t'(NUM_STREAMS));

    a_merge_stream_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_merge_rsp.valid |-> i_merge_rsp.stream < stream_t'(NUM_STREAMS));
  end
`endif

endmodule
