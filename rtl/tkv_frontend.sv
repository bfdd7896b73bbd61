// Stream front end
//
// The grant of a cycle reads only the registered holds of tkv_port_hold and
// the slot counts, so no path runs from a request valid through the claim
// arithmetic into the arbiter. A stream alone at the port is granted on a
// short decode of its fresh payload instead, or keeps its ready for one more
// request when any request could go ahead. At acceptance we take a slot in the
// stream's response ring, and either push the operation into the issue queue
// or answer a decode error on the spot.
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

    // Engine state for the port hold
    input  qcount_t [MAX_ORDER-1:0] i_room,
    input  logic    [MAX_ORDER-1:0] i_stocked,
    input  logic    [MAX_ORDER-1:0] i_map_busy,
    input  logic    [MAX_ORDER-1:0] i_busy_soon,
    input  logic                    i_table_busy,
    output logic    [MAX_ORDER-1:0] o_short,

    // Issue queue head
    output logic o_op_valid,
    output op_t  o_op,
    input  logic i_op_pop,
    output logic o_op_next_valid,
    output op_t  o_op_next,

    // Request pushed into the issue queue in this cycle, when it is a FREE
    output logic o_push_free,
    output op_t  o_push_op,

    // Fires of the issue unit, which end the claims
    input logic i_alloc_fire,
    input logic i_free_fire,
    input op_t  i_fire_op,

    // Slot writes from the engines
    input rsp_wr_t i_split_rsp,
    input rsp_wr_t i_merge_rsp,

    output err_rec_t o_err,
    output logic     o_idle
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned POOL_LOG2 = $clog2(NUM_PAGES);

  // Slot writers of every stream
  localparam int unsigned WR_DECODE = 0;
  localparam int unsigned WR_SPLIT = 1;
  localparam int unsigned WR_MERGE = 2;
  localparam int unsigned WRITERS = 3;

  localparam int unsigned OUT_W = $clog2(RSP_SLOTS + 1);

  typedef logic [OUT_W-1:0] out_t;

  // Decode errors, first match wins
  function automatic status_e status_of(logic [1:0] op, order_t order, count_t count,
                                        req_page_t page);
    req_page_t align_mask;
    for (int b = 0; b < TKV_REQ_PAGE_W; b++) begin
      align_mask[b] = (b < int'(order));
    end
    if ((op_e'(op) == OP_RSVD) || (order >= order_t'(MAX_ORDER)) ||
        ((op_e'(op) == OP_BATCH) && ((count == '0) || (count > count_t'(TKV_BATCH_MAX))))) begin
      return ST_BAD_REQUEST;
    end
    if ((op_e'(op) == OP_FREE) && (page[TKV_REQ_PAGE_W-1:POOL_LOG2] != '0)) begin
      return ST_BAD_RANGE;
    end
    if ((op_e'(op) == OP_FREE) && ((page & align_mask) != '0)) begin
      return ST_MISALIGNED;
    end
    return ST_OK;
  endfunction

  // First request at or above the priority mask, else the first of all
  function automatic logic [NUM_STREAMS-1:0] first_from(logic [NUM_STREAMS-1:0] request,
                                                        logic [NUM_STREAMS-1:0] above);
    logic [NUM_STREAMS-1:0] upper;
    logic [NUM_STREAMS-1:0] first_upper;
    logic [NUM_STREAMS-1:0] first_any;
    logic                   upper_seen;
    logic                   any_seen;
    upper      = request & above;
    upper_seen = 1'b0;
    any_seen   = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      first_upper[s] = upper[s] && !upper_seen;
      first_any[s]   = request[s] && !any_seen;
      upper_seen     = upper_seen || upper[s];
      any_seen       = any_seen || request[s];
    end
    return (upper != '0) ? first_upper : first_any;
  endfunction

  // Streams above the one granted, the priority after a grant
  function automatic logic [NUM_STREAMS-1:0] above_of(logic [NUM_STREAMS-1:0] grant);
    logic [NUM_STREAMS-1:0] above;
    logic                   seen;
    seen = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      above[s] = seen;
      seen     = seen || grant[s];
    end
    return above;
  endfunction

  // Grant and acceptance
  logic      [  NUM_STREAMS-1:0]              known_r;
  logic      [  NUM_STREAMS-1:0]              live;
  logic      [  NUM_STREAMS-1:0]              ready_r;
  logic      [  NUM_STREAMS-1:0]              ready_nxt;
  logic                                       repeat_r;
  logic      [  NUM_STREAMS-1:0]              repeat_taken_r;
  logic      [  NUM_STREAMS-1:0]              accept;
  logic                                       accept_any;
  logic      [  NUM_STREAMS-1:0]              acc_select;
  logic                                       acc_charged;
  logic      [  NUM_STREAMS-1:0]              eligible;
  logic      [  NUM_STREAMS-1:0]              arb_grant;
  logic      [  NUM_STREAMS-1:0]              fresh_grant;
  logic      [  NUM_STREAMS-1:0]              repeat_grant;
  logic      [  NUM_STREAMS-1:0]              alone;
  logic                                       queue_room;
  logic                                       grant_open;

  // Port hold
  logic      [  NUM_STREAMS-1:0]              req_ok;
  logic      [  NUM_STREAMS-1:0]              known_turn;
  logic      [  NUM_STREAMS-1:0]              known_enters;
  logic      [  NUM_STREAMS-1:0]              stream_hold;
  logic      [  NUM_STREAMS-1:0]              fresh_ok;
  logic                                       repeat_ok;

  // Turns
  logic      [  NUM_STREAMS-1:0]              turn_ok;
  logic      [  NUM_STREAMS-1:0]              owner;
  logic      [  NUM_STREAMS-1:0]              turn_above_r;
  logic      [  NUM_STREAMS-1:0]              turn_above_nxt;
  logic      [  NUM_STREAMS-1:0]              turn_before_r;
  logic                                       grant_dropped;
  logic                                       grant_takes_turn;
  logic      [  NUM_STREAMS-1:0]              stalled_r;
  logic      [  NUM_STREAMS-1:0]              fresh_turn;

  // Response slots
  out_t      [  NUM_STREAMS-1:0]              outstanding_r;
  logic      [  NUM_STREAMS-1:0]              slot_free;
  logic      [  NUM_STREAMS-1:0]              slot_spare;
  logic      [  NUM_STREAMS-1:0]              ring_free;
  logic      [  NUM_STREAMS-1:0]              release_rsp;

  // Accepted request
  stream_t                                    acc_stream;
  logic      [        TAG_W-1:0]              acc_tag;
  logic      [              1:0]              acc_op_code;
  op_e                                        acc_op;
  order_t                                     acc_order;
  count_t                                     acc_count;
  req_page_t                                  acc_page;
  slot_t                                      acc_slot;
  slot_t     [  NUM_STREAMS-1:0]              alloc_slot;
  status_e                                    decode_status;
  logic                                       decode_fail;
  op_t                                        push_op;
  logic                                       push;

  // Issue queue
  logic                                       queue_full;
  logic                                       queue_empty;
  logic                                       queue_empty_nxt;
  logic      [QUEUE_COUNT_W-1:0]              queue_count;

  // Slots
  rsp_wr_t   [  NUM_STREAMS-1:0][WRITERS-1:0] slot_wr;
  logic      [  NUM_STREAMS-1:0]              slot_pending;
  status_e   [  NUM_STREAMS-1:0]              rsp_status;

  err_rec_t                                   err_r;
  err_rec_t                                   err_nxt;
  logic                                       idle_r;

  // Acceptance
  //
  // A request granted by the arbiter or on its own fresh payload is accepted
  // in the next cycle, so the ready selects its claim without the valid. The
  // claim of a repeat is known one cycle after its acceptance.
  assign accept = i_req_valid & o_req_ready;
  assign accept_any = |accept;
  assign acc_select = (ready_r & {NUM_STREAMS{!repeat_r}}) | repeat_taken_r;
  assign acc_charged = i_accept_en || (repeat_taken_r != '0);
  assign live = known_r & ~ready_r;

  // Port hold
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      req_ok[s] = (status_of(i_req_op[s], i_req_order[s], i_req_count[s], i_req_page[s]) == ST_OK);
    end
  end

  tkv_port_hold #(
      .MAX_ORDER  (MAX_ORDER),
      .NUM_STREAMS(NUM_STREAMS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_hold (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_req_valid),
      .i_req_op     (i_req_op),
      .i_req_order  (i_req_order),
      .i_req_count  (i_req_count),
      .i_req_ok     (req_ok),
      .i_known      (known_r),
      .i_acc_select (acc_select),
      .i_acc_charged(acc_charged),
      .i_owner      (owner),
      .i_accept_en  (i_accept_en),
      .i_room       (i_room),
      .i_stocked    (i_stocked),
      .i_map_busy   (i_map_busy),
      .i_busy_soon  (i_busy_soon),
      .i_table_busy (i_table_busy),
      .o_short      (o_short),
      .i_alloc_fire (i_alloc_fire),
      .i_free_fire  (i_free_fire),
      .i_fire_op    (i_fire_op),
      .o_turn       (known_turn),
      .o_enters     (known_enters),
      .o_hold       (stream_hold),
      .o_fresh_ok   (fresh_ok),
      .o_repeat_ok  (repeat_ok)
  );

  // Response slots, without the release of this cycle
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      release_rsp[s] = o_rsp_valid[s] && i_rsp_ready[s];
      slot_free[s]   = outstanding_r[s] < out_t'(RSP_SLOTS);
      slot_spare[s]  = (32'(outstanding_r[s]) + 32'd1) < RSP_SLOTS;
    end
  end

  // Fair acceptance
  //
  // Allocations take turns in round-robin order of their own. Only the first
  // known allocation from the turn pointer can be granted, so a held owner
  // holds every allocation behind it. A stream whose oldest response was left
  // waiting in the previous cycle loses its turn, so its own backpressure
  // never stalls another. An ALLOC or BATCH with a decode error takes its
  // turn like any other.
  always_comb begin
    logic [NUM_STREAMS-1:0] contender;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      contender[s] = live[s] && known_turn[s] && (slot_free[s] || !stalled_r[s]);
    end
    owner = first_from(contender, turn_above_r);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      turn_ok[s] = !known_turn[s] || owner[s];
    end
  end

  // Grants from the registers
  //
  // Nothing is granted in the cycle that accepts a repeat, because its claim
  // is not known before the next cycle. A fresh grant needs every other
  // valid low, so it is safe in a repeat cycle whose stream presents nothing.
  // The pop is left out of the queue count and the request in acceptance is
  // counted as taken.
  assign queue_room = (QUEUE_COUNT_W + 1)'(queue_count) + (QUEUE_COUNT_W + 1)'(ready_r != '0) <
      (QUEUE_COUNT_W + 1)'(QUEUE_DEPTH);
  assign grant_open = queue_room && i_accept_en && !repeat_r;
  assign eligible = live & ~stream_hold & slot_free & turn_ok & {NUM_STREAMS{grant_open}};

  tkv_rr_arb #(
      .N(NUM_STREAMS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (eligible),
      .i_advance(1'b1),
      .i_restore(grant_dropped),
      .o_grant  (arb_grant)
  );

  // Lone grants
  //
  // Both need every other valid low, so no waiting stream is passed. A repeat
  // keeps the ready of a stream accepted on any other grant while the unknown
  // next request could go ahead.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic [NUM_STREAMS-1:0] others;
      logic                   fresh;
      others = i_req_valid;
      others[s] = 1'b0;
      alone[s] = (others == '0);
      fresh_turn[s] = (op_e'(i_req_op[s]) == OP_ALLOC) || (op_e'(i_req_op[s]) == OP_BATCH);

      fresh = i_req_valid[s] && !known_r[s] && !ready_r[s];
      fresh_grant[s] = fresh && alone[s] && fresh_ok[s] && slot_free[s] && queue_room &&
          i_accept_en;

      // The valid term changes nothing while streams keep the handshake. It
      // stops a repeat for a stream that dropped its valid in reset, while
      // this unit still runs, from raising a second ready.
      repeat_grant[s] = ready_r[s] && i_req_valid[s] && i_accept_en && !repeat_r && alone[s] &&
          repeat_ok && slot_spare[s] && queue_room;
    end
  end

  assign ready_nxt = arb_grant | fresh_grant | repeat_grant;

  // The turn moves past every stream granted an allocation, and past a
  // repeat, whose request is not known yet. A grant whose ready is dropped by
  // i_accept_en was never taken, so the turn and the arbiter's own pointer go
  // back to where they stood before that grant. Otherwise the stream would
  // lose its place across a REINIT.
  assign grant_takes_turn = ((arb_grant & known_turn) != '0) ||
      ((fresh_grant & fresh_turn) != '0) || (repeat_grant != '0);
  assign grant_dropped = (ready_r != '0) && !i_accept_en;

  always_comb begin
    if (grant_dropped) begin
      turn_above_nxt = turn_before_r;
    end else if (grant_takes_turn) begin
      turn_above_nxt = above_of(ready_nxt);
    end else begin
      turn_above_nxt = turn_above_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r        <= '0;
      ready_r        <= '0;
      repeat_r       <= 1'b0;
      repeat_taken_r <= '0;
      turn_above_r   <= '1;
      turn_before_r  <= '1;
      stalled_r      <= '0;
      outstanding_r  <= '0;
    end else begin
      known_r        <= i_req_valid & ~accept;
      ready_r        <= ready_nxt;
      repeat_r       <= (repeat_grant != '0);
      repeat_taken_r <= accept & {NUM_STREAMS{repeat_r}};
      turn_above_r   <= turn_above_nxt;
      turn_before_r  <= turn_above_r;
      stalled_r      <= o_rsp_valid & ~i_rsp_ready;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        outstanding_r[s] <= outstanding_r[s] + out_t'(accept[s]) - out_t'(release_rsp[s]);
      end
    end
  end

  // Ready falls with i_accept_en in the same cycle, so a re-run of the
  // initializer never sees a request granted just before it started.
  assign o_req_ready = ready_r & {NUM_STREAMS{i_accept_en}};

  // Accepted request
  //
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
      acc_stream |= stream_t'(s) & {TKV_STREAM_W{o_req_ready[s]}};
      acc_tag |= i_req_tag[s] & {TAG_W{o_req_ready[s]}};
      acc_op_code |= i_req_op[s] & {2{o_req_ready[s]}};
      acc_order |= i_req_order[s] & {TKV_ORDER_W{o_req_ready[s]}};
      acc_count |= i_req_count[s] & {TKV_COUNT_W{o_req_ready[s]}};
      acc_page |= i_req_page[s] & {TKV_REQ_PAGE_W{o_req_ready[s]}};
      acc_slot |= alloc_slot[s] & {TKV_SLOT_W{o_req_ready[s]}};
    end
  end

  assign acc_op = op_e'(acc_op_code);
  assign decode_status = status_of(acc_op_code, acc_order, acc_count, acc_page);
  assign decode_fail = (decode_status != ST_OK);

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
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (push),
      .i_data      (push_op),
      .o_full      (queue_full),
      .i_pop       (i_op_pop),
      .o_data      (o_op),
      .o_next_valid(o_op_next_valid),
      .o_next_data (o_op_next),
      .o_empty     (queue_empty),
      .o_empty_nxt (queue_empty_nxt),
      .o_count     (queue_count)
  );

  assign o_op_valid  = !queue_empty;
  assign o_push_free = push && (push_op.op == OP_FREE);
  assign o_push_op   = push_op;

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
        .TAG_W       (TAG_W),
        .RSP_SLOTS   (RSP_SLOTS),
        .WRITERS     (WRITERS),
        .PAGE_WRITER (WR_SPLIT),
        .ALLOC_WRITER(WR_DECODE)
    ) u_slots (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_alloc     (accept[s]),
        .i_alloc_tag (i_req_tag[s]),
        .o_alloc_slot(alloc_slot[s]),
        .o_slot_free (ring_free[s]),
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

  // Idle flag
  //
  // A request accepted in this cycle either enters the issue queue, which is
  // then not empty in the next cycle, or is answered at acceptance, so its
  // slot is not pending. idle_r therefore looks only at the slots taken
  // before, and the queue's empty flag is added in the next cycle. That keeps
  // the decode of the accepted payload out of the register, and o_idle still
  // equals the empty queue and no pending slot in every cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b1;
    end else begin
      idle_r <= !(|slot_pending);
    end
  end

  assign o_err  = err_r;
  assign o_idle = idle_r && queue_empty;

`ifndef SYNTHESIS
  a_one_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(accept));

  a_ready_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_ready));

  a_ready_needs_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_accept_en |-> o_req_ready == '0);

  // The arbiter's restore wins over its advance, so a grant made in a restore
  // cycle would leave no trace in its priority. No grant of any kind and no
  // acceptance may fall in such a cycle or in any cycle with acceptance stopped.
  a_stopped_grants_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_accept_en || grant_dropped |-> (ready_nxt == '0) && (accept == '0));

  // Repeats
  a_repeat_grants_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   repeat_r && (accept != '0) |-> ready_nxt == '0);

  a_repeat_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   repeat_r && (o_req_ready != '0) |->
                   ((ring_free & o_req_ready) != '0) && !queue_full);

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_check_stream
    // The claim charged at acceptance belongs to a request that is pushed
    a_claim_matches_push :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     accept[s] && !repeat_r |-> known_enters[s] == push);

    // The slot count agrees with the slot ring
    a_slot_count_agrees :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_free[s] == ring_free[s]);

    if ((1 << OUT_W) - 1 > RSP_SLOTS) begin : g_range
      a_slot_never_over :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       outstanding_r[s] <= out_t'(RSP_SLOTS));
    end
  end

  // Operations between the issue queue and their fire, counted by pops and
  // fires. A fire straight from the queue head is a pop as well.
  logic [1:0] issue_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_slot_r <= '0;
    end else begin
      issue_slot_r <= issue_slot_r + 2'(i_op_pop) - 2'(i_alloc_fire || i_free_fire);
    end
  end

  a_issue_slot_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_slot_r <= 2'd1);

  a_fire_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc_fire && i_free_fire));

  // No claim and no insert count is left once nothing holds one
  for (genvar j = 0; j < MAX_ORDER; j++) begin : g_check_claims
    a_claim_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     queue_empty && (issue_slot_r == '0) && !u_hold.fired_valid_r &&
                     (u_hold.free_stage_r == '0) |-> u_hold.claim_r[j] == '0);

    a_inserts_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     queue_empty && (issue_slot_r == '0) && (u_hold.free_stage_r == '0) |->
                     u_hold.inserts_r[j] == '0);
  end

  // Fair acceptance: from the cycle after a stream first presents an
  // allocation, while it takes its responses, at most NUM_STREAMS-1
  // allocations of other streams are accepted. The count carries on across a
  // re-run of the initializer.
  localparam int unsigned PASS_W = $clog2(NUM_STREAMS + 1);

  logic [NUM_STREAMS-1:0][PASS_W-1:0] passed_r;
  logic [NUM_STREAMS-1:0][PASS_W-1:0] passed_since_stall_r;
  logic [NUM_STREAMS-1:0]             slot_starved_r;
  logic                               alloc_accepted;

  assign alloc_accepted = accept_any && ((acc_op == OP_ALLOC) || (acc_op == OP_BATCH));

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!i_rst_n || !i_req_valid[s] || accept[s] || !fresh_turn[s]) begin
        passed_r[s]             <= '0;
        passed_since_stall_r[s] <= '0;
        slot_starved_r[s]       <= 1'b0;
      end else begin
        if (known_r[s] && alloc_accepted && (passed_r[s] != '1)) begin
          passed_r[s] <= passed_r[s] + 1'b1;
        end
        if ((o_rsp_valid[s] && !i_rsp_ready[s]) || stalled_r[s]) begin
          passed_since_stall_r[s] <= '0;
        end else if (known_r[s] && alloc_accepted && (passed_since_stall_r[s] != '1)) begin
          passed_since_stall_r[s] <= passed_since_stall_r[s] + 1'b1;
        end
        if (!slot_free[s] && stalled_r[s]) begin
          slot_starved_r[s] <= 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_check_fair
    a_fair_acceptance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !slot_starved_r[s] |-> passed_r[s] <= PASS_W'(NUM_STREAMS - 1));

    // The same bound as the interface states it, with the count started
    // again after the cycle that takes a response left waiting. Like the
    // first cycle of a request, that cycle accepts a grant made while the
    // response still waited, so its acceptance is not counted.
    a_fair_since_stall :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     passed_since_stall_r[s] <= PASS_W'(NUM_STREAMS - 1));
  end

  // Idle register against the queue and the slot rings
  logic [NUM_STREAMS-1:0] check_pending;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_check_pending
    assign check_pending[s] = |(g_stream[s].u_slots.used_r & ~g_stream[s].u_slots.filled_r);
  end

  a_idle_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_idle == (queue_empty && (check_pending == '0)));

  a_idle_follows_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !queue_empty_nxt |=> !o_idle);

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !queue_full);

  a_engine_writes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_split_rsp.valid && i_merge_rsp.valid |->
                   (i_split_rsp.stream != i_merge_rsp.stream) ||
                   (i_split_rsp.slot != i_merge_rsp.slot));

  if (NUM_STREAMS < (1 << TKV_STREAM_W)) begin : g_check_stream_range
    a_split_stream_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_split_rsp.valid |-> i_split_rsp.stream < stream_t'(NUM_STREAMS));

    a_merge_stream_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_merge_rsp.valid |-> i_merge_rsp.stream < stream_t'(NUM_STREAMS));
  end
`endif

endmodule
