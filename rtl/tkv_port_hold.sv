// Port hold of the stream front end
//
// We decode every stream's payload into a register in the cycle it is
// presented, and keep the queue entries that accepted requests still claim at
// every order against the room that the issue unit reports. A stocked order,
// whose queue holds every free block, has room for anything only while no
// FREE in flight can push a block out of it. From those registers alone we
// decide which known requests must wait at the port, what the allocation that
// owns the turn waits for, and whether a lone stream may be granted on its
// fresh payload or repeated.
module tkv_port_hold
  import tkv_pkg::*;
#(
    parameter int unsigned MAX_ORDER   = 10,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Payloads of this cycle, with their decode status OK
    input logic [NUM_STREAMS-1:0]                  i_req_valid,
    input logic [NUM_STREAMS-1:0][            1:0] i_req_op,
    input logic [NUM_STREAMS-1:0][TKV_ORDER_W-1:0] i_req_order,
    input logic [NUM_STREAMS-1:0][TKV_COUNT_W-1:0] i_req_count,
    input logic [NUM_STREAMS-1:0]                  i_req_ok,
    input logic [NUM_STREAMS-1:0]                  i_known,

    // Request in acceptance and the allocation that owns the turn
    input logic [NUM_STREAMS-1:0] i_acc_select,
    input logic                   i_acc_charged,
    input logic [NUM_STREAMS-1:0] i_owner,
    input logic                   i_accept_en,

    // Engine state
    input  qcount_t [MAX_ORDER-1:0] i_room,
    input  logic    [MAX_ORDER-1:0] i_stocked,
    input  logic    [MAX_ORDER-1:0] i_map_busy,
    input  logic    [MAX_ORDER-1:0] i_busy_soon,
    input  logic                    i_table_busy,
    output logic    [MAX_ORDER-1:0] o_short,

    // Fires of the issue unit, which end the claims. Only the op, order and
    // count of the fired operation are read.
    input logic i_alloc_fire,
    input logic i_free_fire,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t  i_fire_op,
    /* verilator lint_on UNUSEDSIGNAL */

    // Registered decode and holds of every stream
    output logic [NUM_STREAMS-1:0] o_turn,
    output logic [NUM_STREAMS-1:0] o_enters,
    output logic [NUM_STREAMS-1:0] o_hold,

    // Lone grants
    output logic [NUM_STREAMS-1:0] o_fresh_ok,
    output logic                   o_repeat_ok
);

  localparam int unsigned ORDER_CODES = 1 << TKV_ORDER_W;
  localparam int unsigned PART_BITS = TKV_COUNT_W - 1;

  // Claims cover a full batch for every issue queue entry, the issue slot,
  // the fired allocation and the request in acceptance, and one entry for
  // each free in X1 to X3.
  localparam int unsigned FREE_STAGES = 3;
  localparam int unsigned ALLOC_HOLDERS = QUEUE_DEPTH + 3;
  localparam int unsigned CLAIM_W = $clog2(ALLOC_HOLDERS * TKV_BATCH_MAX + FREE_STAGES + 1);
  localparam int unsigned DIFF_W = CLAIM_W + 2;

  // Every FREE in flight: the issue queue, the slot, X1 to X3 and the one in
  // acceptance
  localparam int unsigned INSERT_HOLDERS = QUEUE_DEPTH + FREE_STAGES + 2;
  localparam int unsigned INSERT_W = $clog2(INSERT_HOLDERS + 1);
  localparam int unsigned TOP_ORDER = MAX_ORDER - 1;

  // Spare room is kept saturated at one below the negated batch limit, which
  // holds every request as surely as any lower value.
  localparam int unsigned SPARE_FLOOR = TKV_BATCH_MAX + 1;
  localparam int unsigned SPARE_W = $clog2(SPARE_FLOOR) + 1;
  localparam int unsigned LEFT_W = SPARE_W + 1;
  localparam int unsigned FIT_LEAVES = 1 << TKV_ORDER_W;
  localparam int unsigned WIDE_FIT_W = TKV_COUNT_W + PART_BITS;

  typedef logic [MAX_ORDER-1:0][TKV_COUNT_W-1:0] need_t;
  typedef logic [CLAIM_W-1:0] claim_t;
  typedef logic [INSERT_W-1:0] insert_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [SPARE_W-1:0] spare_t;
  typedef logic signed [LEFT_W-1:0] left_t;

  // Decode of one request payload
  typedef struct packed {
    need_t                claim;
    logic                 alloc;
    logic                 free;
    logic                 turn;
    logic [MAX_ORDER-1:0] touched;
    logic [MAX_ORDER-1:0] removes;
    logic [MAX_ORDER-1:0] inserts;
  } decode_t;

  // Queue entries that an allocation can take at every order. Order k+d gives
  // at most ceil(N / 2^d) blocks, and one block from k+4 on covers any batch.
  function automatic need_t need_of(logic [1:0] op, order_t order, count_t count);
    need_t  need;
    count_t blocks;
    need   = '0;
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

  // Orders where a free can remove a buddy, one entry at each order it probes
  function automatic logic [MAX_ORDER-1:0] removes_of(order_t order);
    logic [MAX_ORDER-1:0] removes;
    for (int j = 0; j < MAX_ORDER; j++) begin
      removes[j] = (order_t'(j) >= order) && (j < MAX_ORDER - 1);
    end
    return removes;
  endfunction

  function automatic need_t removes_claim(logic [MAX_ORDER-1:0] removes);
    need_t claim;
    for (int j = 0; j < MAX_ORDER; j++) begin
      claim[j] = count_t'(removes[j]);
    end
    return claim;
  endfunction

  // Orders where a free can insert its merged block
  function automatic logic [MAX_ORDER-1:0] inserts_of(order_t order);
    logic [MAX_ORDER-1:0] inserts;
    for (int j = 0; j < MAX_ORDER; j++) begin
      inserts[j] = (order_t'(j) >= order);
    end
    return inserts;
  endfunction

  function automatic decode_t decode_of(logic [1:0] op, order_t order, count_t count, logic enters);
    decode_t decode;
    decode.turn    = (op_e'(op) == OP_ALLOC) || (op_e'(op) == OP_BATCH);
    decode.alloc   = enters && decode.turn;
    decode.free    = enters && (op_e'(op) == OP_FREE);
    decode.removes = decode.free ? removes_of(order) : '0;
    for (int j = 0; j < MAX_ORDER; j++) begin
      decode.touched[j] = enters && (order_t'(j) >= order);
    end
    decode.inserts = decode.free ? decode.touched : '0;
    decode.claim   = '0;
    if (decode.alloc) begin
      decode.claim = need_of(op, order, count);
    end else if (decode.free) begin
      decode.claim = removes_claim(decode.removes);
    end
    return decode;
  endfunction

  // Smallest of the leaves, in a balanced tree
  function automatic count_t smallest(count_t [FIT_LEAVES-1:0] leaves);
    count_t [FIT_LEAVES-1:0] level;
    level = leaves;
    for (int width = FIT_LEAVES >> 1; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        level[i] = (level[2*i+1] < level[2*i]) ? level[2*i+1] : level[2*i];
      end
    end
    return level[0];
  endfunction

  // Registered decode of every stream
  decode_t [NUM_STREAMS-1:0]                 dec_r;
  decode_t [NUM_STREAMS-1:0]                 dec_nxt;

  // Claims and room
  claim_t  [  MAX_ORDER-1:0]                 claim_r;
  claim_t  [  MAX_ORDER-1:0]                 claim_nxt;
  need_t                                     acc_claim;
  need_t                                     fired_need_r;
  logic                                      fired_valid_r;
  need_t                                     free_release;
  logic    [FREE_STAGES-1:0]                 free_stage_r;
  order_t  [FREE_STAGES-1:0]                 free_order_r;
  spare_t  [  MAX_ORDER-1:0]                 spare_r;
  spare_t  [  MAX_ORDER-1:0]                 spare_nxt;
  logic    [  MAX_ORDER-1:0]                 stocked_r;
  left_t   [  MAX_ORDER-1:0]                 spare_left;
  left_t   [  MAX_ORDER-1:0]                 room_left;
  logic                                      spare_full;

  // Stocked orders
  insert_t [  MAX_ORDER-1:0]                 inserts_r;
  insert_t [  MAX_ORDER-1:0]                 inserts_nxt;
  logic    [  MAX_ORDER-1:0]                 acc_insert;
  logic    [  MAX_ORDER-1:0]                 insert_release;
  spare_t  [  MAX_ORDER-1:0]                 headroom_r;
  spare_t  [  MAX_ORDER-1:0]                 headroom_nxt;
  spare_t  [  MAX_ORDER-1:0]                 limit_r;
  spare_t  [  MAX_ORDER-1:0]                 limit_nxt;
  left_t   [  MAX_ORDER-1:0]                 limit_left;
  logic    [  MAX_ORDER-1:0]                 open;
  logic    [  MAX_ORDER-1:0]                 soon;

  // Holds and the owner's wait
  logic    [NUM_STREAMS-1:0][ MAX_ORDER-1:0] stream_short;
  logic    [NUM_STREAMS-1:0]                 stream_hold;
  logic    [NUM_STREAMS-1:0]                 owner_r;
  logic    [  MAX_ORDER-1:0]                 wait_r;
  logic    [  MAX_ORDER-1:0]                 wait_nxt;
  logic                                      wait_table_r;
  logic                                      wait_table_nxt;

  // Lone grant tables, indexed by order
  count_t  [  MAX_ORDER-1:0][FIT_LEAVES-1:0] order_fit;
  count_t  [ORDER_CODES-1:0]                 fit;
  logic    [ORDER_CODES-1:0]                 busy_from;
  logic    [ORDER_CODES-1:0]                 soon_from;
  logic    [ORDER_CODES-1:0]                 wait_from;

  // Payload decode
  //
  // The payload holds while valid is high, so a stream that was valid and not
  // accepted in the cycle before presents exactly the request in dec_r.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      dec_nxt[s] = decode_of(i_req_op[s], i_req_order[s], i_req_count[s], i_req_ok[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    dec_r <= dec_nxt;
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_turn[s]   = dec_r[s].turn;
      o_enters[s] = dec_r[s].alloc || dec_r[s].free;
    end
  end

  // Claim in acceptance
  //
  // The select is one-hot from registers. The holds count the claim even in
  // a cycle where the enable drops the ready, which keeps that input off the
  // arbiter's path and only holds a request longer.
  always_comb begin
    acc_claim  = '0;
    acc_insert = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      acc_claim |= dec_r[s].claim & {$bits(need_t) {i_acc_select[s]}};
      acc_insert |= dec_r[s].inserts & {MAX_ORDER{i_acc_select[s]}};
    end
  end

  // Room left after the request in acceptance
  //
  // A stocked order is open, with room for any request, while its queue has
  // room for a block from every FREE in flight at or below it, the one in
  // acceptance included, because then none can be pushed out. Otherwise its
  // room is the limit, which is never below the spare room.
  always_comb begin
    spare_full = 1'b1;
    for (int j = 0; j < MAX_ORDER; j++) begin
      spare_left[j] = left_t'(spare_r[j]) - left_t'({1'b0, acc_claim[j]});
      limit_left[j] = left_t'(limit_r[j]) - left_t'({1'b0, acc_claim[j]});
      room_left[j] = stocked_r[j] ? limit_left[j] : spare_left[j];
      open[j] = stocked_r[j] && ((headroom_r[j] > 0) || ((headroom_r[j] == 0) && !acc_insert[j]));
      if (!open[j] && (room_left[j] < left_t'(TKV_BATCH_MAX))) begin
        spare_full = 1'b0;
      end
    end
  end

  // Maps below the top order that may turn busy within two cycles. The top
  // order is never probed and drains one entry a cycle under merges, so its
  // flag can stay up through a run of frees that merge to the top, and every
  // allocation reaches it.
  assign soon = i_busy_soon & ~(MAX_ORDER'(1) << TOP_ORDER);

  // Claims
  //
  // An allocation's claim ends two cycles after its fire and a free's at the
  // end of its X3, in both cases the cycle after i_room first counts the take
  // or the removes, because spare_r sees i_room one cycle late.
  always_comb begin
    free_release   = '0;
    insert_release = '0;
    if (free_stage_r[FREE_STAGES-1]) begin
      free_release   = removes_claim(removes_of(free_order_r[FREE_STAGES-1]));
      insert_release = inserts_of(free_order_r[FREE_STAGES-1]);
    end
    for (int j = 0; j < MAX_ORDER; j++) begin
      diff_t spare_wide;
      claim_nxt[j] = claim_r[j] + claim_t'(count_t'(acc_claim[j] & {TKV_COUNT_W{i_acc_charged}})) -
          claim_t'(fired_need_r[j]) -
          claim_t'(free_release[j]);
      spare_wide = diff_t'({1'b0, i_room[j]}) - diff_t'({1'b0, claim_nxt[j]});
      spare_nxt[j] = (spare_wide < -diff_t'(SPARE_FLOOR)) ? -spare_t'(SPARE_FLOOR) :
          spare_t'(spare_wide);
    end
  end

  // Stocked-order limit
  //
  // After the first push out of a full queue it holds 16 blocks, and every
  // later loss is a pop or a buddy remove that holds a claim, except the
  // pushing FREE's own claim, which it cannot use where it inserts. So the
  // queue keeps 17 less the claims, and 16 less at the top order, where
  // FREEs claim nothing. Both the limit and the headroom count a FREE through
  // its X3, so they still count it in the cycle after, before i_room and the
  // stocked flag show what its X3 did.
  always_comb begin
    for (int j = 0; j < MAX_ORDER; j++) begin
      diff_t limit_wide;
      inserts_nxt[j] = inserts_r[j] + insert_t'(acc_insert[j] && i_acc_charged) -
          insert_t'(insert_release[j]);
      headroom_nxt[j] = spare_t'(TKV_QUEUE_DEPTH) - spare_t'({1'b0, i_room[j]}) -
          spare_t'({1'b0, inserts_r[j]}) - spare_t'(acc_insert[j] && i_acc_charged);
      limit_wide = diff_t'(TKV_QUEUE_DEPTH + ((j < int'(TOP_ORDER)) ? 1 : 0)) -
          diff_t'({1'b0, claim_nxt[j]}) - diff_t'(free_release[j]);
      limit_nxt[j] = (limit_wide < -diff_t'(SPARE_FLOOR)) ? -spare_t'(SPARE_FLOOR) :
          spare_t'(limit_wide);
    end
  end

  // Holds of the known requests
  //
  // An allocation is short at an order that is not open and has no room for
  // its need after the claims ahead of it. It also waits while a map it
  // touches is busy or about to be, because the frees queued behind it would
  // wait in the issue slot with it. A free is held while the turn owner waits
  // at an order where it could remove a buddy, and while the owner waits for
  // the order table, because every free's check reads the table early and
  // frees in every cycle would starve the mark drain.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int j = 0; j < MAX_ORDER; j++) begin
        stream_short[s][j] = dec_r[s].alloc && (dec_r[s].claim[j] != '0) && !open[j] &&
            (room_left[j] < left_t'({1'b0, dec_r[s].claim[j]}));
      end
      stream_hold[s] = ((i_map_busy & dec_r[s].touched) != '0) ||
          (dec_r[s].alloc && (i_table_busy || ((soon & dec_r[s].touched) != '0))) ||
          (stream_short[s] != '0) || ((dec_r[s].removes & wait_r) != '0) ||
          (dec_r[s].free && wait_table_r);
    end
  end

  assign o_hold = stream_hold;

  // What the owner waits for
  //
  // The orders collect for as long as the same request owns the turn. A new
  // owner starts from its own wait, and the bits fall a cycle after it leaves.
  // The bits are frozen while acceptance is stopped. The rebuild keeps every
  // map busy and would add orders that the owner never waited for, and
  // clearing them would let an order of the owner's wait come back.
  always_comb begin
    logic keep;
    o_short        = '0;
    wait_nxt       = '0;
    wait_table_nxt = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (i_owner[s]) begin
        o_short |= stream_short[s];
        wait_nxt |= stream_short[s] | (i_map_busy & dec_r[s].touched);
        if (dec_r[s].alloc) begin
          wait_nxt |= soon & dec_r[s].touched;
        end
        wait_table_nxt |= dec_r[s].alloc && i_table_busy;
      end
    end
    keep = (i_owner != '0) && (i_owner == owner_r);
    if (keep) begin
      wait_nxt       = wait_nxt | wait_r;
      wait_table_nxt = wait_table_nxt || wait_table_r;
    end
    if (!i_accept_en) begin
      wait_nxt       = wait_r;
      wait_table_nxt = wait_table_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r       <= '0;
      fired_need_r  <= '0;
      fired_valid_r <= 1'b0;
      free_stage_r  <= '0;
      spare_r       <= '0;
      stocked_r     <= '0;
      inserts_r     <= '0;
      headroom_r    <= '1;
      limit_r       <= '0;
      owner_r       <= '0;
      wait_r        <= '0;
      wait_table_r  <= 1'b0;
    end else begin
      claim_r       <= claim_nxt;
      fired_need_r  <= i_alloc_fire ? need_of(i_fire_op.op, i_fire_op.order, i_fire_op.count) : '0;
      fired_valid_r <= i_alloc_fire;
      free_stage_r  <= {free_stage_r[FREE_STAGES-2:0], i_free_fire};
      spare_r       <= spare_nxt;
      stocked_r     <= i_stocked;
      inserts_r     <= inserts_nxt;
      headroom_r    <= headroom_nxt;
      limit_r       <= limit_nxt;
      owner_r       <= i_owner;
      wait_r        <= wait_nxt;
      wait_table_r  <= wait_table_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    free_order_r <= {free_order_r[FREE_STAGES-2:0], i_fire_op.order};
  end

  // Lone grant tables
  //
  // fit[k] is the largest batch at order k whose need fits the room left at
  // every order from k up, saturated at 16, from registers only. Order k+d
  // fits up to its room times 2^d blocks, and the smallest of those is taken
  // in a balanced tree rather than a chain through the orders.
  always_comb begin
    for (int j = 0; j < MAX_ORDER; j++) begin
      for (int d = 0; d < FIT_LEAVES; d++) begin
        logic [WIDE_FIT_W-1:0] scaled;
        scaled = WIDE_FIT_W'(room_left[j][PART_BITS-1:0]) << ((d < int'(PART_BITS)) ? d : PART_BITS);
        if (open[j] || (room_left[j] >= left_t'(TKV_BATCH_MAX))) begin
          order_fit[j][d] = count_t'(TKV_BATCH_MAX);
        end else if (room_left[j] <= 0) begin
          order_fit[j][d] = '0;
        end else if (scaled >= WIDE_FIT_W'(TKV_BATCH_MAX)) begin
          order_fit[j][d] = count_t'(TKV_BATCH_MAX);
        end else begin
          order_fit[j][d] = count_t'(scaled);
        end
      end
    end

    for (int k = 0; k < int'(ORDER_CODES); k++) begin
      count_t [FIT_LEAVES-1:0] leaves;
      busy_from[k] = 1'b0;
      soon_from[k] = 1'b0;
      wait_from[k] = 1'b0;
      for (int d = 0; d < FIT_LEAVES; d++) begin
        leaves[d] = count_t'(TKV_BATCH_MAX);
        if (k + d < MAX_ORDER) begin
          leaves[d]    = order_fit[k+d][d];
          busy_from[k] = busy_from[k] || i_map_busy[k+d];
          soon_from[k] = soon_from[k] || soon[k+d];
          if (k + d < MAX_ORDER - 1) begin
            wait_from[k] = wait_from[k] || wait_r[k+d];
          end
        end
      end
      fit[k] = smallest(leaves);
    end
  end

  // Lone grants
  //
  // A fresh payload sees only the op decode, the order select and a 5-bit
  // compare. A repeat is allowed while the unknown next request could take
  // at most 16 entries at every order and nothing is busy or about to be.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      order_t order;
      order = i_req_order[s];
      unique case (op_e'(i_req_op[s]))
        OP_ALLOC:
        o_fresh_ok[s] = (fit[order] != '0) && !busy_from[order] && !soon_from[order] &&
            !i_table_busy;
        OP_BATCH:
        o_fresh_ok[s] = (i_req_count[s] <= fit[order]) && !busy_from[order] &&
            !soon_from[order] && !i_table_busy;
        OP_FREE: o_fresh_ok[s] = !busy_from[order] && !wait_from[order] && !wait_table_r;
        default: o_fresh_ok[s] = 1'b1;
      endcase
    end
  end

  assign o_repeat_ok = spare_full && (i_map_busy == '0) && (soon == '0) && !i_table_busy;

`ifndef SYNTHESIS
  a_claim_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_acc_select));

  a_owner_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_owner));

  // A known request that is still valid is the one decoded. A stream may
  // drop its valid while the reset input of the top is low, and the front
  // end runs on for two cycles after that, so the checks that the valid is
  // still there sit at the ports in tkv_top.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_check_stream
    a_known_decode :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_known[s] && i_req_valid[s] |-> (dec_r[s] == decode_of(
        i_req_op[s], i_req_order[s], i_req_count[s], i_req_ok[s]
    )));
  end

  // Claims and insert counts never wrap
  for (genvar j = 0; j < MAX_ORDER; j++) begin : g_check_claims
    a_claim_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     32'(claim_r[j]) + 32'(acc_claim[j]) >=
                     32'(fired_need_r[j]) + 32'(free_release[j]));

    a_insert_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     32'(inserts_r[j]) + 32'(acc_insert[j]) >= 32'(insert_release[j]));

    a_insert_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(inserts_r[j]) <= INSERT_HOLDERS);

    // A FREE claims an entry at every order below the top where it can
    // insert, so an insert count never exceeds the claims there
    if (j < TOP_ORDER) begin : g_below_top
      a_inserts_claimed :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       32'(inserts_r[j]) <= 32'(claim_r[j]));
    end
  end
`endif

endmodule
