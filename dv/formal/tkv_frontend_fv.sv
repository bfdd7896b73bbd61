// Front end against a record of every accepted request, with the harness in
// place of the issue slot and the engines
module tkv_frontend_fv
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 4096,
    parameter int unsigned MAX_ORDER = 4,
    parameter int unsigned NUM_STREAMS = 2,
    parameter int unsigned TAG_W = 2,
    parameter int unsigned RSP_SLOTS = 2
) (
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input logic    [NUM_STREAMS-1:0]                     i_req_valid,
    input logic    [NUM_STREAMS-1:0][         TAG_W-1:0] i_req_tag,
    input logic    [NUM_STREAMS-1:0][               1:0] i_req_op,
    input logic    [NUM_STREAMS-1:0][   TKV_ORDER_W-1:0] i_req_order,
    input logic    [NUM_STREAMS-1:0][   TKV_COUNT_W-1:0] i_req_count,
    input logic    [NUM_STREAMS-1:0][TKV_REQ_PAGE_W-1:0] i_req_page,
    input logic    [NUM_STREAMS-1:0]                     i_rsp_ready,
    input logic                                          i_accept_en,
    input qcount_t [  MAX_ORDER-1:0]                     i_room,
    input logic    [  MAX_ORDER-1:0]                     i_stocked,
    input logic    [  MAX_ORDER-1:0]                     i_map_busy,
    input logic    [  MAX_ORDER-1:0]                     i_busy_soon,
    input logic                                          i_table_busy,

    // Engine choices: pop, fire, and which fired request each engine answers
    input logic    i_pop,
    input logic    i_fire,
    input logic    i_split_write,
    input stream_t i_split_stream,
    input logic    i_split_index,
    input status_e i_split_status,
    input count_t  i_split_count,
    input logic    i_merge_write,
    input stream_t i_merge_stream,
    input logic    i_merge_index,
    input status_e i_merge_status
);

  localparam int unsigned POOL_LOG2 = $clog2(NUM_PAGES);
  localparam int unsigned QUEUE_DEPTH = NUM_STREAMS * RSP_SLOTS;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned FREE_STAGES = 3;
  localparam int unsigned CLAIM_LIMIT = 7 * TKV_BATCH_MAX + FREE_STAGES;
  localparam int unsigned PASS_W = $clog2(NUM_STREAMS + 1);

  typedef logic [$clog2(RSP_SLOTS)-1:0] index_t;
  typedef logic [$clog2(RSP_SLOTS+1)-1:0] out_t;

  logic     [NUM_STREAMS-1:0]                                    req_ready;
  logic     [NUM_STREAMS-1:0]                                    rsp_valid;
  logic     [NUM_STREAMS-1:0][        TAG_W-1:0]                 rsp_tag;
  logic     [NUM_STREAMS-1:0][              2:0]                 rsp_status;
  logic     [NUM_STREAMS-1:0][  TKV_COUNT_W-1:0]                 rsp_count;
  logic     [NUM_STREAMS-1:0][TKV_BATCH_MAX-1:0][TKV_PAGE_W-1:0] rsp_page;
  logic     [  MAX_ORDER-1:0]                                    short;
  logic                                                          op_valid;
  op_t                                                           op_head;
  logic                                                          op_pop;
  logic                                                          alloc_fire;
  logic                                                          free_fire;
  op_t                                                           fire_op;
  rsp_wr_t                                                       split_rsp;
  rsp_wr_t                                                       merge_rsp;
  err_rec_t                                                      err;
  logic                                                          idle;

  // Issue queue outputs for the early read, unused here
  logic                                                          op_next_valid;
  op_t                                                           op_next;
  logic                                                          push_free;
  op_t                                                           push_op;

  tkv_frontend #(
      .NUM_PAGES  (NUM_PAGES),
      .MAX_ORDER  (MAX_ORDER),
      .NUM_STREAMS(NUM_STREAMS),
      .TAG_W      (TAG_W),
      .RSP_SLOTS  (RSP_SLOTS)
  ) u_frontend (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req_valid    (i_req_valid),
      .o_req_ready    (req_ready),
      .i_req_tag      (i_req_tag),
      .i_req_op       (i_req_op),
      .i_req_order    (i_req_order),
      .i_req_count    (i_req_count),
      .i_req_page     (i_req_page),
      .o_rsp_valid    (rsp_valid),
      .i_rsp_ready    (i_rsp_ready),
      .o_rsp_tag      (rsp_tag),
      .o_rsp_status   (rsp_status),
      .o_rsp_count    (rsp_count),
      .o_rsp_page     (rsp_page),
      .i_accept_en    (i_accept_en),
      .i_room         (i_room),
      .i_stocked      (i_stocked),
      .i_map_busy     (i_map_busy),
      .i_busy_soon    (i_busy_soon),
      .i_table_busy   (i_table_busy),
      .o_short        (short),
      .o_op_valid     (op_valid),
      .o_op           (op_head),
      .i_op_pop       (op_pop),
      .o_op_next_valid(op_next_valid),
      .o_op_next      (op_next),
      .o_push_free    (push_free),
      .o_push_op      (push_op),
      .i_alloc_fire   (alloc_fire),
      .i_free_fire    (free_fire),
      .i_fire_op      (fire_op),
      .i_split_rsp    (split_rsp),
      .i_merge_rsp    (merge_rsp),
      .o_err          (err),
      .o_idle         (idle)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Decode status, first matching row of the status table
  function automatic status_e expect_status(logic [1:0] op, order_t order, count_t count,
                                            req_page_t page);
    if ((op == 2'd3) || (32'(order) >= MAX_ORDER)) return ST_BAD_REQUEST;
    if ((op_e'(op) == OP_BATCH) && ((count == '0) || (32'(count) > TKV_BATCH_MAX))) begin
      return ST_BAD_REQUEST;
    end
    if ((op_e'(op) == OP_FREE) && ((page >> POOL_LOG2) != '0)) return ST_BAD_RANGE;
    if ((op_e'(op) == OP_FREE) && ((page & ((req_page_t'(1) << order) - 1'b1)) != '0)) begin
      return ST_MISALIGNED;
    end
    return ST_OK;
  endfunction

  // Request channels hold their payload until accepted
  logic [NUM_STREAMS-1:0] accept;
  logic [NUM_STREAMS-1:0] held_r;
  logic [NUM_STREAMS-1:0][TAG_W-1:0] held_tag_r;
  logic [NUM_STREAMS-1:0][1:0] held_op_r;
  logic [NUM_STREAMS-1:0][TKV_ORDER_W-1:0] held_order_r;
  logic [NUM_STREAMS-1:0][TKV_COUNT_W-1:0] held_count_r;
  logic [NUM_STREAMS-1:0][TKV_REQ_PAGE_W-1:0] held_page_r;

  assign accept = i_req_valid & req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= i_req_valid & ~accept;
    end
    held_tag_r   <= i_req_tag;
    held_op_r    <= i_req_op;
    held_order_r <= i_req_order;
    held_count_r <= i_req_count;
    held_page_r  <= i_req_page;
  end

  // Pages keep the alignment bits of every order and one bit past the pool,
  // because every other bit only travels with the request
  localparam int unsigned PAGE_LOW_W = TKV_ORDER_W;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      assume ((i_req_page[s] & ~((req_page_t'(1) << POOL_LOG2) | ((req_page_t'(1) << PAGE_LOW_W) - 1'b1))) == '0);
      if (i_rst_n && held_r[s]) begin
        assume (i_req_valid[s]);
        assume (i_req_tag[s] == held_tag_r[s]);
        assume (i_req_op[s] == held_op_r[s]);
        assume (i_req_order[s] == held_order_r[s]);
        assume (i_req_count[s] == held_count_r[s]);
        assume (i_req_page[s] == held_page_r[s]);
      end
    end
  end

  // Record of every accepted request, in acceptance order per stream
  logic    [NUM_STREAMS-1:0][RSP_SLOTS-1:0]            busy_r;
  logic    [NUM_STREAMS-1:0][RSP_SLOTS-1:0]            pushed_r;
  logic    [NUM_STREAMS-1:0][RSP_SLOTS-1:0]            fired_r;
  logic    [NUM_STREAMS-1:0][RSP_SLOTS-1:0]            written_r;
  logic    [NUM_STREAMS-1:0][RSP_SLOTS-1:0][TAG_W-1:0] tag_r;
  logic    [NUM_STREAMS-1:0][RSP_SLOTS-1:0][      1:0] op_r;
  order_t  [NUM_STREAMS-1:0][RSP_SLOTS-1:0]            order_r;
  count_t  [NUM_STREAMS-1:0][RSP_SLOTS-1:0]            count_r;
  page_t   [NUM_STREAMS-1:0][RSP_SLOTS-1:0]            page_r;
  status_e [NUM_STREAMS-1:0][RSP_SLOTS-1:0]            status_r;
  count_t  [NUM_STREAMS-1:0][RSP_SLOTS-1:0]            rsp_count_r;
  slot_t   [NUM_STREAMS-1:0][RSP_SLOTS-1:0]            slot_r;
  index_t  [NUM_STREAMS-1:0]                           in_r;
  index_t  [NUM_STREAMS-1:0]                           out_r;
  out_t    [NUM_STREAMS-1:0]                           outstanding_r;

  // Pushed requests in issue order, and the one in the issue slot
  stream_t [QUEUE_DEPTH-1:0]                           queue_stream_r;
  index_t  [QUEUE_DEPTH-1:0]                           queue_index_r;
  logic    [    QUEUE_W-1:0]                           queue_count_r;
  logic                                                slot_valid_r;
  stream_t                                             slot_stream_r;
  index_t                                              slot_index_r;
  op_t                                                 slot_op_r;

  logic    [NUM_STREAMS-1:0]                           release_rsp;
  logic    [NUM_STREAMS-1:0]                           decode_ok;
  status_e [NUM_STREAMS-1:0]                           decode_status;
  logic                                                fire;
  logic                                                push;
  stream_t                                             push_stream;
  index_t                                              push_index;

  always_comb begin
    push        = 1'b0;
    push_stream = '0;
    push_index  = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      release_rsp[s]   = rsp_valid[s] && i_rsp_ready[s];
      decode_status[s] = expect_status(i_req_op[s], i_req_order[s], i_req_count[s], i_req_page[s]);
      decode_ok[s]     = (decode_status[s] == ST_OK);
      if (accept[s] && decode_ok[s]) begin
        push        = 1'b1;
        push_stream = stream_t'(s);
        push_index  = in_r[s];
      end
    end
  end

  // The issue slot loads from the queue head when empty or firing, and fires
  // in any later cycle
  assign fire       = slot_valid_r && i_fire;
  assign op_pop     = i_pop && op_valid && (!slot_valid_r || fire);
  assign alloc_fire = fire && (slot_op_r.op != OP_FREE);
  assign free_fire  = fire && (slot_op_r.op == OP_FREE);
  assign fire_op    = slot_op_r;

  // Each fired request is answered once, allocations by the split engine and
  // frees by the coalescing engine, with no pages
  logic split_ok;
  logic merge_ok;

  always_comb begin
    split_ok = fired_r[i_split_stream][i_split_index] && !written_r[i_split_stream][i_split_index]
        && (op_e'(op_r[i_split_stream][i_split_index]) != OP_FREE);
    merge_ok = fired_r[i_merge_stream][i_merge_index] && !written_r[i_merge_stream][i_merge_index]
        && (op_e'(op_r[i_merge_stream][i_merge_index]) == OP_FREE);

    split_rsp = '0;
    split_rsp.valid = i_split_write;
    split_rsp.stream = i_split_stream;
    split_rsp.slot = slot_r[i_split_stream][i_split_index];
    split_rsp.status = i_split_status;
    split_rsp.count = i_split_count;

    merge_rsp = '0;
    merge_rsp.valid = i_merge_write;
    merge_rsp.stream = i_merge_stream;
    merge_rsp.slot = slot_r[i_merge_stream][i_merge_index];
    merge_rsp.status = i_merge_status;
  end

  always_comb begin
    if (i_rst_n) begin
      if (i_split_write) assume (split_ok && (32'(i_split_stream) < NUM_STREAMS));
      if (i_merge_write) assume (merge_ok && (32'(i_merge_stream) < NUM_STREAMS));
      if (i_split_write) assume (32'(i_split_count) <= TKV_BATCH_MAX);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= '0;
      fired_r       <= '0;
      written_r     <= '0;
      in_r          <= '0;
      out_r         <= '0;
      outstanding_r <= '0;
      queue_count_r <= '0;
      slot_valid_r  <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (release_rsp[s]) begin
          busy_r[s][out_r[s]]    <= 1'b0;
          fired_r[s][out_r[s]]   <= 1'b0;
          written_r[s][out_r[s]] <= 1'b0;
          out_r[s]               <= out_r[s] + 1'b1;
        end
        if (accept[s]) begin
          busy_r[s][in_r[s]] <= 1'b1;
          pushed_r[s][in_r[s]] <= decode_ok[s];
          tag_r[s][in_r[s]] <= i_req_tag[s];
          op_r[s][in_r[s]] <= i_req_op[s];
          order_r[s][in_r[s]] <= i_req_order[s];
          count_r[s][in_r[s]]  <= (op_e'(i_req_op[s]) == OP_BATCH) ? i_req_count[s] :
              (op_e'(i_req_op[s]) == OP_ALLOC) ? count_t'(1) : count_t'(0);
          page_r[s][in_r[s]] <= (op_e'(i_req_op[s]) == OP_FREE) ? page_t'(i_req_page[s]) : '0;
          status_r[s][in_r[s]] <= decode_status[s];
          in_r[s] <= in_r[s] + 1'b1;
        end
        outstanding_r[s] <= outstanding_r[s] + out_t'(accept[s]) - out_t'(release_rsp[s]);
      end

      // Issue queue, slot and fires
      if (op_pop) begin
        for (int e = 0; e + 1 < QUEUE_DEPTH; e++) begin
          queue_stream_r[e] <= queue_stream_r[e+1];
          queue_index_r[e]  <= queue_index_r[e+1];
        end
      end
      if (push) begin
        queue_stream_r[queue_count_r-QUEUE_W'(op_pop)] <= push_stream;
        queue_index_r[queue_count_r-QUEUE_W'(op_pop)]  <= push_index;
      end
      queue_count_r <= queue_count_r + QUEUE_W'(push) - QUEUE_W'(op_pop);
      if (fire) fired_r[slot_stream_r][slot_index_r] <= 1'b1;
      if (op_pop) begin
        slot_valid_r                                <= 1'b1;
        slot_stream_r                               <= queue_stream_r[0];
        slot_index_r                                <= queue_index_r[0];
        slot_op_r                                   <= op_head;
        slot_r[queue_stream_r[0]][queue_index_r[0]] <= op_head.slot;
      end else if (fire) begin
        slot_valid_r <= 1'b0;
      end

      if (i_split_write) begin
        written_r[i_split_stream][i_split_index]   <= 1'b1;
        status_r[i_split_stream][i_split_index]    <= i_split_status;
        rsp_count_r[i_split_stream][i_split_index] <= i_split_count;
      end
      if (i_merge_write) begin
        written_r[i_merge_stream][i_merge_index]   <= 1'b1;
        status_r[i_merge_stream][i_merge_index]    <= i_merge_status;
        rsp_count_r[i_merge_stream][i_merge_index] <= '0;
      end
    end
  end

  // The queue head is the oldest pushed request, carried unchanged
  logic    head_matches;
  stream_t head_stream;
  index_t  head_index;

  always_comb begin
    head_stream = queue_stream_r[0];
    head_index = queue_index_r[0];
    head_matches = (op_head.stream == head_stream) && (op_head.op == op_e'(op_r[head_stream][head_index]))
        && (op_head.order == order_r[head_stream][head_index])
        && (op_head.count == count_r[head_stream][head_index])
        && (op_head.page == page_r[head_stream][head_index])
        && (op_head.tag == tag_t'(tag_r[head_stream][head_index]));
  end

  // Every response is the oldest accepted request of its stream, offered as
  // soon as it is answered, with exactly its answer
  logic [NUM_STREAMS-1:0] oldest_answered;
  logic [NUM_STREAMS-1:0] rsp_matches;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      index_t o;
      o = out_r[s];
      oldest_answered[s] = busy_r[s][o] && (written_r[s][o] || !pushed_r[s][o]);
      rsp_matches[s] = (rsp_tag[s] == tag_r[s][o]) && (status_e'(rsp_status[s]) == status_r[s][o])
          && (rsp_count[s] == (pushed_r[s][o] ? rsp_count_r[s][o] : count_t'(0)))
          && (rsp_page[s] == '0);
    end
  end

  // Slot writes of the decode writer and in all, against the acceptances
  logic [NUM_STREAMS-1:0] decode_write;
  out_t [NUM_STREAMS-1:0] writes;
  out_t [NUM_STREAMS-1:0] writes_r;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_writes
    assign decode_write[s] = u_frontend.g_stream[s].u_slots.i_wr[0].valid;
    assign writes[s] = out_t'(u_frontend.g_stream[s].u_slots.i_wr[0].valid)
        + out_t'(u_frontend.g_stream[s].u_slots.i_wr[1].valid)
        + out_t'(u_frontend.g_stream[s].u_slots.i_wr[2].valid);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_r <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        writes_r[s] <= writes_r[s] + writes[s] - out_t'(release_rsp[s]);
      end
    end
  end

  // Claims of every request, counted from the queue entries that it can
  // take at every order. An allocation of N blocks at order k can take
  // ceil(N / 2^(j-k)) blocks at order j, and a free can remove one buddy at
  // each order from k to MAX_ORDER-2. A claim counts from the cycle after its
  // acceptance, or two cycles after it for a repeat, whose request is decoded
  // late, and ends two cycles after an allocation fires and four after a
  // free fires.
  typedef logic [MAX_ORDER-1:0][TKV_COUNT_W-1:0] need_t;
  typedef logic [MAX_ORDER-1:0][7:0] claims_t;

  function automatic need_t need_of(logic [1:0] op, order_t order, count_t count);
    need_t                 need;
    logic  [TKV_COUNT_W:0] blocks;
    need   = '0;
    blocks = (op_e'(op) == OP_ALLOC) ? (TKV_COUNT_W + 1)'(1) : (TKV_COUNT_W + 1)'(count);
    for (int j = 0; j < MAX_ORDER; j++) begin
      for (int d = 0; d <= j; d++) begin
        if (order == order_t'(j - d)) begin
          if (op_e'(op) == OP_FREE) begin
            need[j] = count_t'(j < MAX_ORDER - 1);
          end else begin
            need[j] = count_t'((blocks + (TKV_COUNT_W + 1)'((1 << d) - 1)) >> d);
          end
        end
      end
    end
    return need;
  endfunction

  logic    [FREE_STAGES-1:0] free_stage_r;
  order_t  [FREE_STAGES-1:0] free_stage_order_r;
  logic                      alloc_fired_r;
  need_t                     alloc_need_r;
  logic    [NUM_STREAMS-1:0] late_r;
  index_t  [NUM_STREAMS-1:0] late_index_r;
  claims_t                   expect_claim;
  claims_t                   expect_inserts;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_stage_r  <= '0;
      alloc_fired_r <= 1'b0;
      late_r        <= '0;
    end else begin
      free_stage_r  <= {free_stage_r[FREE_STAGES-2:0], free_fire};
      alloc_fired_r <= alloc_fire;
      late_r        <= accept & {NUM_STREAMS{u_frontend.repeat_r}};
    end
    free_stage_order_r <= {free_stage_order_r[FREE_STAGES-2:0], slot_op_r.order};
    alloc_need_r       <= need_of(slot_op_r.op, slot_op_r.order, slot_op_r.count);
    late_index_r       <= in_r;
  end

  // A FREE can insert its merged block at every order from its own up, and
  // the insert counts follow the same charge and release as its claims
  always_comb begin
    expect_inserts = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int r = 0; r < RSP_SLOTS; r++) begin
        if (busy_r[s][r] && pushed_r[s][r] && !fired_r[s][r] && (op_e'(op_r[s][r]) == OP_FREE)
            && !(late_r[s] && (late_index_r[s] == index_t'(r)))) begin
          for (int j = 0; j < MAX_ORDER; j++) begin
            if (order_r[s][r] <= order_t'(j)) expect_inserts[j] = expect_inserts[j] + 8'd1;
          end
        end
      end
    end
    for (int j = 0; j < MAX_ORDER; j++) begin
      for (int i = 0; i < FREE_STAGES; i++) begin
        if (free_stage_r[i] && (free_stage_order_r[i] <= order_t'(j))) begin
          expect_inserts[j] = expect_inserts[j] + 8'd1;
        end
      end
    end
  end

  always_comb begin
    expect_claim = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int r = 0; r < RSP_SLOTS; r++) begin
        if (busy_r[s][r] && pushed_r[s][r] && !fired_r[s][r]
            && !(late_r[s] && (late_index_r[s] == index_t'(r)))) begin
          for (int j = 0; j < MAX_ORDER; j++) begin
            expect_claim[j] = expect_claim[j] +
                8'(need_of(op_r[s][r], order_r[s][r], count_r[s][r]) [j]);
          end
        end
      end
    end
    for (int j = 0; j < MAX_ORDER; j++) begin
      if (alloc_fired_r) expect_claim[j] = expect_claim[j] + 8'(alloc_need_r[j]);
      for (int i = 0; i < FREE_STAGES; i++) begin
        if (free_stage_r[i]) begin
          expect_claim[j] = expect_claim[j] + 8'(need_of(OP_FREE, free_stage_order_r[i], '0) [j]);
        end
      end
    end
  end

  // Fair acceptance, from the ports: from the cycle after a stream first
  // presents an allocation, at most NUM_STREAMS-1 allocations of other
  // streams are accepted. One count exempts a stream whose oldest response
  // waited while it had no free slot, and the other starts again after the
  // cycle that takes a response left waiting. Both carry on across a re-run
  // of the initializer.
  logic [NUM_STREAMS-1:0][PASS_W-1:0] passed_r;
  logic [NUM_STREAMS-1:0][PASS_W-1:0] passed_since_stall_r;
  logic [NUM_STREAMS-1:0]             starved_r;
  logic [NUM_STREAMS-1:0]             stalled_r;
  logic [NUM_STREAMS-1:0]             turn_op;
  logic                               alloc_accepted;

  always_comb begin
    alloc_accepted = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      turn_op[s] = (op_e'(i_req_op[s]) == OP_ALLOC) || (op_e'(i_req_op[s]) == OP_BATCH);
      alloc_accepted = alloc_accepted || (accept[s] && turn_op[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r <= '0;
    end else begin
      stalled_r <= rsp_valid & ~i_rsp_ready;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!i_rst_n || !i_req_valid[s] || accept[s] || !turn_op[s]) begin
        passed_r[s]             <= '0;
        passed_since_stall_r[s] <= '0;
        starved_r[s]            <= 1'b0;
      end else begin
        if (held_r[s] && alloc_accepted && (passed_r[s] != '1)) passed_r[s] <= passed_r[s] + 1'b1;
        if ((rsp_valid[s] && !i_rsp_ready[s]) || stalled_r[s]) begin
          passed_since_stall_r[s] <= '0;
        end else if (held_r[s] && alloc_accepted && (passed_since_stall_r[s] != '1)) begin
          passed_since_stall_r[s] <= passed_since_stall_r[s] + 1'b1;
        end
        if ((32'(outstanding_r[s]) == RSP_SLOTS) && stalled_r[s]) starved_r[s] <= 1'b1;
      end
    end
  end

  // Links between the record and the RTL state, which let induction close.
  // Slots are taken in ring order from slot 0, so a request's slot is its
  // record index.
  typedef logic [$bits(op_t)-1:0] op_bits_t;

  function automatic op_t expect_op(stream_t stream, index_t index);
    op_t op;
    op.op     = op_e'(op_r[stream][index]);
    op.order  = order_r[stream][index];
    op.count  = count_r[stream][index];
    op.page   = page_r[stream][index];
    op.tag    = tag_t'(tag_r[stream][index]);
    op.stream = stream;
    op.slot   = slot_t'(index);
    return op;
  endfunction

  logic links_hold;
  logic [2:0] waiting;
  out_t [NUM_STREAMS-1:0] filled;

  always_comb begin
    links_hold = ((u_frontend.ready_r & (u_frontend.ready_r - 1'b1)) == '0) && (u_frontend.known_r == held_r);
    waiting = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      filled[s] = '0;
      if (u_frontend.ready_r[s] && !u_frontend.repeat_r && !held_r[s]) links_hold = 1'b0;
      if (u_frontend.ready_r[s] && (32'(outstanding_r[s]) >= RSP_SLOTS)) links_hold = 1'b0;
      if (u_frontend.outstanding_r[s] != outstanding_r[s]) links_hold = 1'b0;
      if (32'(outstanding_r[s]) > RSP_SLOTS) links_hold = 1'b0;
      if (in_r[s] != out_r[s] + index_t'(outstanding_r[s])) links_hold = 1'b0;
      for (int j = 0; j < RSP_SLOTS; j++) begin
        logic fill;
        fill = busy_r[s][j] && (written_r[s][j] || !pushed_r[s][j]);
        if (busy_r[s][j] != (32'(index_t'(index_t'(j) - out_r[s])) < 32'(outstanding_r[s])))
          links_hold = 1'b0;
        if (fired_r[s][j] && !(busy_r[s][j] && pushed_r[s][j])) links_hold = 1'b0;
        if (written_r[s][j] && !fired_r[s][j]) links_hold = 1'b0;
        if (fired_r[s][j] && (slot_r[s][j] != slot_t'(j))) links_hold = 1'b0;
        if (busy_r[s][j] && pushed_r[s][j] && !fired_r[s][j]) waiting = waiting + 1'b1;
        if (fill) filled[s] = filled[s] + 1'b1;
      end
      if (writes_r[s] != filled[s]) links_hold = 1'b0;
    end
    if (slot_valid_r) begin
      if (32'(slot_stream_r) >= NUM_STREAMS) links_hold = 1'b0;
      if (!(busy_r[slot_stream_r][slot_index_r] && pushed_r[slot_stream_r][slot_index_r]
          && !fired_r[slot_stream_r][slot_index_r]))
        links_hold = 1'b0;
      if (slot_op_r != expect_op(slot_stream_r, slot_index_r)) links_hold = 1'b0;
      if (slot_r[slot_stream_r][slot_index_r] != slot_t'(slot_index_r)) links_hold = 1'b0;
    end
    if (32'(waiting) != 32'(queue_count_r) + 32'(slot_valid_r)) links_hold = 1'b0;
    if (u_frontend.u_issue_queue.count_r != queue_count_r) links_hold = 1'b0;
    if (u_frontend.u_issue_queue.wr_ptr_r != 2'(u_frontend.u_issue_queue.rd_ptr_r + 2'(queue_count_r)))
      links_hold = 1'b0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (e < int'(queue_count_r)) begin
        stream_t qs;
        index_t  qi;
        qs = queue_stream_r[e];
        qi = queue_index_r[e];
        if (!(busy_r[qs][qi] && pushed_r[qs][qi] && !fired_r[qs][qi])) links_hold = 1'b0;
        if (32'(qs) >= NUM_STREAMS) links_hold = 1'b0;
        if (slot_valid_r && (qs == slot_stream_r) && (qi == slot_index_r)) links_hold = 1'b0;
        if (u_frontend.u_issue_queue.mem_r[2'(u_frontend.u_issue_queue.rd_ptr_r + 2'(e))]
            != op_bits_t'(expect_op(
                qs, qi
            )))
          links_hold = 1'b0;
        for (int f = 0; f < e; f++) begin
          if ((queue_stream_r[f] == qs) && (queue_index_r[f] == qi)) links_hold = 1'b0;
        end
      end
    end
  end

  logic [NUM_STREAMS-1:0] ring_holds;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_links
    logic holds;

    assign ring_holds[s] = holds;

    always_comb begin
      holds = (u_frontend.g_stream[s].u_slots.head_r == out_r[s])
          && (u_frontend.g_stream[s].u_slots.tail_r == in_r[s])
          && (u_frontend.g_stream[s].u_slots.used_r == busy_r[s]);
      for (int j = 0; j < RSP_SLOTS; j++) begin
        logic fill;
        fill = busy_r[s][j] && (written_r[s][j] || !pushed_r[s][j]);
        if (u_frontend.g_stream[s].u_slots.filled_r[j] != fill) holds = 1'b0;
        if (busy_r[s][j] && (u_frontend.g_stream[s].u_slots.tag_r[j] != tag_r[s][j])) holds = 1'b0;
        if (fill && (u_frontend.g_stream[s].u_slots.status_r[j] != status_r[s][j])) holds = 1'b0;
        if (fill && (u_frontend.g_stream[s].u_slots.count_r[j] !=
                     (pushed_r[s][j] ? rsp_count_r[s][j] : count_t'(0))))
          holds = 1'b0;
        if (u_frontend.g_stream[s].u_slots.pages_r[j] && (u_frontend.g_stream[s].u_slots.page_r[j] != '0))
          holds = 1'b0;
      end
    end
  end

  // Idle in this cycle by the record: an empty issue queue and no slot taken
  // by a pushed request that is not written yet
  logic idle_expect;

  always_comb begin
    idle_expect = (queue_count_r == '0);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int j = 0; j < RSP_SLOTS; j++) begin
        if (busy_r[s][j] && pushed_r[s][j] && !written_r[s][j]) idle_expect = 1'b0;
      end
    end
  end

  // Properties, one group a proof
  always_comb begin
    if (started_r && i_rst_n) begin
`ifdef CHECK_ORDER
      assert (links_hold);
      assert (ring_holds == '1);
      assert ((op_valid == (queue_count_r != '0)));
      assert (idle == idle_expect);
      if (op_valid) assert (head_matches);
      if (!i_accept_en || u_frontend.grant_dropped) begin
        assert ((u_frontend.ready_nxt == '0) && (accept == '0));
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (rsp_valid[s] == oldest_answered[s]);
        if (rsp_valid[s]) assert (rsp_matches[s]);
        assert (decode_write[s] == (accept[s] && !decode_ok[s]));
        assert (32'(writes_r[s]) + 32'(writes[s]) <= 32'(outstanding_r[s]) + 32'(accept[s]));
        if (accept[s]) assert (32'(outstanding_r[s]) < RSP_SLOTS);
      end
`endif
`ifdef CHECK_FAIR
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!starved_r[s]) assert (32'(passed_r[s]) <= NUM_STREAMS - 1);
        assert (32'(passed_since_stall_r[s]) <= NUM_STREAMS - 1);
      end
`endif
`ifdef CHECK_CLAIM
      assert (u_frontend.u_hold.fired_valid_r == alloc_fired_r);
      assert (u_frontend.u_hold.fired_need_r == (alloc_fired_r ? alloc_need_r : '0));
      assert (u_frontend.u_hold.free_stage_r == free_stage_r);
      assert (u_frontend.repeat_taken_r == late_r);
      for (int i = 0; i < FREE_STAGES; i++) begin
        if (free_stage_r[i]) assert (u_frontend.u_hold.free_order_r[i] == free_stage_order_r[i]);
      end
      for (int j = 0; j < MAX_ORDER; j++) begin
        assert (32'(u_frontend.u_hold.claim_r[j]) == 32'(expect_claim[j]));
        assert (32'(u_frontend.u_hold.inserts_r[j]) == 32'(expect_inserts[j]));
        assert (32'(u_frontend.u_hold.claim_r[j]) + 32'(u_frontend.u_hold.acc_claim[j]) >=
            32'(u_frontend.u_hold.fired_need_r[j]) + 32'(u_frontend.u_hold.free_release[j]));
        assert (32'(u_frontend.u_hold.claim_r[j]) <= CLAIM_LIMIT);
        if (!op_valid && !slot_valid_r && !alloc_fired_r && (free_stage_r == '0)) begin
          assert (u_frontend.u_hold.claim_r[j] == '0);
          assert (u_frontend.u_hold.inserts_r[j] == '0);
        end
      end
`endif
    end
  end

endmodule
