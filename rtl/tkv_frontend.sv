// Stream front end
//
// One stream per cycle is granted round-robin and accepted in the next cycle
// through a registered ready. A request that would have to wait inside for
// queue entries, a busy unit or a response slot is held at the port instead,
// and once round-robin reaches a held allocation no other stream's allocation
// is granted until it is taken. At acceptance we decode the request, take a
// slot in the stream's response ring, and either push the operation into the
// issue queue or answer a decode error on the spot.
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
    input  logic                    i_table_busy,
    output logic    [MAX_ORDER-1:0] o_short,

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

  // Queue entries claimed by accepted requests, at most a full batch for
  // every issue queue entry and one entry for each free in X1 and X2
  localparam int unsigned FREE_STAGES = 2;
  localparam int unsigned CLAIM_W = $clog2(QUEUE_DEPTH * TKV_BATCH_MAX + FREE_STAGES + 1);
  localparam int unsigned LEFT_W = CLAIM_W + 2;
  localparam int unsigned OUT_W = $clog2(RSP_SLOTS + 1);
  localparam int unsigned PART_BITS = TKV_COUNT_W - 1;

  typedef logic [MAX_ORDER-1:0][TKV_COUNT_W-1:0] need_t;
  typedef logic [CLAIM_W-1:0] claim_t;
  typedef logic signed [LEFT_W-1:0] left_t;
  typedef logic [OUT_W-1:0] out_t;

  // Request fields that enter the engine, decode errors aside from free pages
  function automatic logic enters_engine(logic [1:0] op, order_t order, count_t count);
    if ((op_e'(op) == OP_RSVD) || (order >= order_t'(MAX_ORDER))) begin
      return 1'b0;
    end
    return (op_e'(op) != OP_BATCH) || ((count != '0) && (count <= count_t'(TKV_BATCH_MAX)));
  endfunction

  // Queue entries that an allocation can take at every order. Order k+d gives
  // at most ceil(N / 2^d) blocks, and one block from k+4 on covers any batch.
  function automatic need_t need_of(logic [1:0] op, order_t order, count_t count);
    need_t  need;
    count_t blocks;
    need = '0;
    if (!enters_engine(op, order, count) || (op_e'(op) == OP_FREE)) begin
      return need;
    end
    blocks = (op_e'(op) == OP_ALLOC) ? count_t'(1) : count;
    for (int j = 0; j < MAX_ORDER; j++) begin
      if (order_t'(j) >= order) begin
        need[j] = count_t'(1);
        for (int d = 0; d < PART_BITS; d++) begin
          if (order_t'(j) - order == order_t'(d)) begin
            need[j] = count_t'(({1'b0, blocks} + (TKV_COUNT_W + 1)'((1 << d) - 1)) >> d);
          end
        end
      end
    end
    return need;
  endfunction

  // Queue entries that a free can remove as buddies, one at every order it
  // probes
  function automatic need_t removes_of(order_t order);
    need_t removes;
    for (int j = 0; j < MAX_ORDER; j++) begin
      removes[j] = count_t'((order_t'(j) >= order) && (j < MAX_ORDER - 1));
    end
    return removes;
  endfunction

  // Entries claimed by a request in the issue queue
  function automatic need_t claim_of(op_e op, order_t order, count_t count);
    if (op == OP_FREE) begin
      return removes_of(order);
    end
    return need_of(op, order, count);
  endfunction

  // Stream order starting at the round-robin priority
  function automatic logic [NUM_STREAMS-1:0] first_from(logic [NUM_STREAMS-1:0] request,
                                                        logic [STREAM_IDX_W-1:0] start);
    logic [NUM_STREAMS-1:0] first;
    logic                   found;
    first = '0;
    found = 1'b0;
    for (int i = 0; i < NUM_STREAMS; i++) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!found && request[s] && (s == int'(start) + i || s == int'(start) + i - NUM_STREAMS))
        begin
          first[s] = 1'b1;
          found    = 1'b1;
        end
      end
    end
    return first;
  endfunction

  // Grant and acceptance
  logic      [   NUM_STREAMS-1:0]                ready_r;
  logic      [   NUM_STREAMS-1:0]                ready_nxt;
  logic      [   NUM_STREAMS-1:0]                accept;
  logic                                          accept_any;
  logic      [   NUM_STREAMS-1:0]                eligible;
  logic      [   NUM_STREAMS-1:0]                grant;
  logic      [  STREAM_IDX_W-1:0]                grant_index;
  logic                                          queue_room;
  logic      [   NUM_STREAMS-1:0]                slot_free_next;

  // Port hold
  claim_t    [     MAX_ORDER-1:0]                claim_r;
  claim_t    [     MAX_ORDER-1:0]                claim_nxt;
  need_t                                         push_need;
  need_t                                         pop_need;
  need_t                                         free_release;
  logic      [   FREE_STAGES-1:0]                free_stage_r;
  order_t    [   FREE_STAGES-1:0]                free_order_r;
  left_t     [     MAX_ORDER-1:0]                room_left;
  logic                                          spare_room;
  logic      [   NUM_STREAMS-1:0]                stream_turn;
  logic      [   NUM_STREAMS-1:0]                stream_hold;
  logic      [   NUM_STREAMS-1:0]                free_starves;
  logic      [   NUM_STREAMS-1:0][MAX_ORDER-1:0] stream_short;
  logic      [   NUM_STREAMS-1:0]                slot_ok;
  logic      [   NUM_STREAMS-1:0]                others_valid;
  logic      [   NUM_STREAMS-1:0]                repeat_grant;
  logic      [   NUM_STREAMS-1:0]                turn_ok;
  logic      [   NUM_STREAMS-1:0]                first_alloc;
  logic      [   NUM_STREAMS-1:0]                rsp_stalled;
  logic      [  STREAM_IDX_W-1:0]                alloc_turn_r;
  logic      [  STREAM_IDX_W-1:0]                alloc_turn_nxt;
  out_t      [   NUM_STREAMS-1:0]                outstanding_r;
  logic      [   NUM_STREAMS-1:0]                release_rsp;

  // Accepted request
  stream_t                                       acc_stream;
  logic      [         TAG_W-1:0]                acc_tag;
  logic      [               1:0]                acc_op_code;
  op_e                                           acc_op;
  order_t                                        acc_order;
  count_t                                        acc_count;
  req_page_t                                     acc_page;
  slot_t                                         acc_slot;
  slot_t     [   NUM_STREAMS-1:0]                alloc_slot;

  // Decode
  logic      [TKV_REQ_PAGE_W-1:0]                align_mask;
  logic                                          bad_request;
  logic                                          bad_range;
  logic                                          misaligned;
  logic                                          decode_fail;
  status_e                                       decode_status;
  op_t                                           push_op;
  logic                                          push;

  // Issue queue
  logic                                          queue_full;
  logic                                          queue_empty;
  logic      [ QUEUE_COUNT_W-1:0]                queue_count;

  // Slots
  rsp_wr_t   [   NUM_STREAMS-1:0][  WRITERS-1:0] slot_wr;
  logic      [   NUM_STREAMS-1:0]                slot_pending;
  status_e   [   NUM_STREAMS-1:0]                rsp_status;

  err_rec_t                                      err_r;
  err_rec_t                                      err_nxt;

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

  // Queue claims of accepted requests
  //
  // An allocation gives its claim back when it fires. A free keeps its claim
  // until its buddies are removed in X3, where the issue unit's room counts
  // them, so the claim is dropped at the end of X2.
  assign push_need = push ? claim_of(push_op.op, push_op.order, push_op.count) : '0;
  assign pop_need = i_op_pop ? need_of(o_op.op, o_op.order, o_op.count) : '0;
  assign free_release = free_stage_r[FREE_STAGES-1] ? removes_of(free_order_r[FREE_STAGES-1]) : '0;

  always_comb begin
    for (int j = 0; j < MAX_ORDER; j++) begin
      claim_nxt[j] = claim_r[j] + claim_t'(push_need[j]) - claim_t'(pop_need[j]) -
          claim_t'(free_release[j]);
      room_left[j] = left_t'({1'b0, i_room[j]}) - left_t'({1'b0, claim_r[j]}) -
          left_t'({1'b0, push_need[j]});
    end
  end

  assign others_valid = i_req_valid & ~accept;

  // Holds of the request each stream presents
  //
  // An allocation goes ahead at an order when the queue holds every free
  // block there or enough entries for it after the claims in front of it.
  // A free waits while the allocation holding the turn is short at an order
  // where the free could remove a buddy, because its claim and its probes
  // would keep that allocation from ever finding its entries.
  // Every request waits while a map it touches is busy, and an allocation
  // also while the order table is. The table's o_busy is taken here in the
  // cycle it is seen, because the mark buffer's reserve counts on it. A free
  // adds no mark, so it never waits for the table.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      need_t need;
      need = need_of(i_req_op[s], i_req_order[s], i_req_count[s]);
      stream_turn[s] = (op_e'(i_req_op[s]) == OP_ALLOC) || (op_e'(i_req_op[s]) == OP_BATCH);
      for (int j = 0; j < MAX_ORDER; j++) begin
        stream_short[s][j] = (need[j] != '0) && !i_stocked[j] &&
            (room_left[j] < left_t'({1'b0, need[j]}));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic                 enters;
      logic [MAX_ORDER-1:0] touched;
      enters = enters_engine(i_req_op[s], i_req_order[s], i_req_count[s]);
      for (int j = 0; j < MAX_ORDER; j++) begin
        touched[j] = (order_t'(j) >= i_req_order[s]);
      end
      stream_hold[s] = enters && ((stream_turn[s] && i_table_busy) ||
                                  ((i_map_busy & touched) != '0) || (stream_short[s] != '0) ||
                                  free_starves[s]);
    end
  end

  // A request whose payload is not known yet is granted only when nothing is
  // busy and every order has a full batch of entries to spare, which is the
  // most that any next request can take there.
  always_comb begin
    spare_room = !i_table_busy && (i_map_busy == '0);
    for (int j = 0; j < MAX_ORDER; j++) begin
      if (!i_stocked[j] && (room_left[j] < left_t'(TKV_BATCH_MAX))) begin
        spare_room = 1'b0;
      end
    end
  end

  // Response slots, counted here with this cycle's acceptance and release
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      release_rsp[s] = o_rsp_valid[s] && i_rsp_ready[s];
      slot_ok[s] = (out_t'(outstanding_r[s] + out_t'(accept[s])) - out_t'(release_rsp[s])) <
          out_t'(RSP_SLOTS);
    end
  end

  // Fair acceptance
  //
  // Allocations take turns in round-robin order of their own. Only the first
  // stream with an allocation from that turn pointer can be granted one, so a
  // held allocation holds every younger one behind it. A stream whose oldest
  // response is waiting to be taken loses its turn, so its own backpressure
  // never stalls another. One that only waits for a response in flight keeps
  // it. An ALLOC or BATCH with a decode error takes its turn like any other.
  assign rsp_stalled = o_rsp_valid & ~i_rsp_ready;
  assign first_alloc = first_from(
      others_valid & stream_turn & (slot_ok | ~rsp_stalled), alloc_turn_r
  );

  // Maps that the allocation holding the turn waits for, and the frees that
  // could remove a buddy there
  always_comb begin
    o_short = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (first_alloc[s]) begin
        o_short |= stream_short[s];
      end
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic [MAX_ORDER-1:0] removes;
      for (int j = 0; j < MAX_ORDER; j++) begin
        removes[j] = (order_t'(j) >= i_req_order[s]) && (j < MAX_ORDER - 1);
      end
      free_starves[s] = (op_e'(i_req_op[s]) == OP_FREE) && ((removes & o_short) != '0);
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      turn_ok[s] = !stream_turn[s] || first_alloc[s];
    end
    alloc_turn_nxt = alloc_turn_r;
    if ((grant & others_valid & stream_turn) != '0) begin
      alloc_turn_nxt = (grant_index == STREAM_IDX_W'(NUM_STREAMS - 1)) ? '0 : grant_index + 1'b1;
    end
  end

  // Next grant
  //
  // The issue queue's pop is left out of the room count. It comes late from
  // the issue unit's wait logic, and ignoring it costs at most one cycle of
  // acceptance when the queue is nearly full. A stream accepted in this cycle
  // keeps its ready when no other stream is requesting, so a lone stream is
  // accepted back to back.
  assign queue_room = accept_any ? (queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH - 1)) :
                                   (queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH));

  assign repeat_grant = accept & slot_ok & {NUM_STREAMS{(others_valid == '0) && spare_room}};

  assign eligible = ((others_valid & slot_ok & ~stream_hold & turn_ok) | repeat_grant) &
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
      ready_r       <= '0;
      claim_r       <= '0;
      alloc_turn_r  <= '0;
      outstanding_r <= '0;
      free_stage_r  <= '0;
    end else begin
      ready_r      <= ready_nxt;
      claim_r      <= claim_nxt;
      free_stage_r <= {free_stage_r[FREE_STAGES-2:0], i_op_pop && (o_op.op == OP_FREE)};
      alloc_turn_r <= alloc_turn_nxt;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        outstanding_r[s] <= outstanding_r[s] + out_t'(accept[s]) - out_t'(release_rsp[s]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    free_order_r <= {free_order_r[FREE_STAGES-2:0], o_op.order};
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

  // Occupancy counted here agrees with the slot ring of every stream
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_check_slots
    a_slot_count_agrees :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !accept[s] |-> slot_ok[s] == slot_free_next[s]);

    if ((1 << OUT_W) - 1 > RSP_SLOTS) begin : g_range
      a_slot_never_over :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       outstanding_r[s] <= out_t'(RSP_SLOTS));
    end
  end

  // Claims never wrap, and none is left once the issue queue and the free
  // stages are empty
  for (genvar j = 0; j < MAX_ORDER; j++) begin : g_check_claims
    a_claim_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     32'(claim_r[j]) + 32'(push_need[j]) >=
                     32'(pop_need[j]) + 32'(free_release[j]));

    a_claim_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     queue_empty && (free_stage_r == '0) |-> claim_r[j] == '0);
  end

  // Fair acceptance: while a stream presents an allocation and takes its
  // responses, at most NUM_STREAMS-1 allocations of other streams are accepted.
  localparam int unsigned PASS_W = $clog2(NUM_STREAMS + 1);

  logic [NUM_STREAMS-1:0][PASS_W-1:0] passed_r;
  logic [NUM_STREAMS-1:0]             slot_starved_r;
  logic                               alloc_accepted;

  assign alloc_accepted = accept_any && ((accept & stream_turn) != '0);

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!i_rst_n || !i_req_valid[s] || accept[s] || !stream_turn[s]) begin
        passed_r[s]       <= '0;
        slot_starved_r[s] <= 1'b0;
      end else begin
        if (alloc_accepted && (passed_r[s] != '1)) begin
          passed_r[s] <= passed_r[s] + 1'b1;
        end
        if (!slot_ok[s] && rsp_stalled[s]) begin
          slot_starved_r[s] <= 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_check_fair
    a_fair_acceptance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !slot_starved_r[s] |-> passed_r[s] <= PASS_W'(NUM_STREAMS - 1));
  end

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
