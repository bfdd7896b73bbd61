// Issue and hazard unit
//
// We move the head of the issue queue into a one-entry slot, from which
// every operation fires in queue order, and keep the free counts and
// capacities of every order in a unit of their own beside it. An
// allocation is planned while it is the head and again every cycle it waits
// in the slot, so the fire decision reads only registers. A free fires one
// cycle after its early read reaches the maps, and we pick that read one
// cycle earlier still, from a guess of the slot's next fire.
module tkv_issue
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 20,
    parameter int unsigned MAX_ORDER = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Head of the issue queue, the entry behind it and the FREE pushed now
    input  logic i_op_valid,
    input  op_t  i_op,
    output logic o_op_pop,
    input  logic i_op_next_valid,
    input  op_t  i_op_next,
    input  logic i_push_free,
    input  op_t  i_push_op,

    // Engine state
    input qcount_t   [MAX_ORDER-1:0] i_queue_count,
    input logic      [MAX_ORDER-1:0] i_map_busy,
    input logic      [MAX_ORDER-1:0] i_short,
    input logic      [MAX_ORDER-1:0] i_busy_soon,
    input logic      [MAX_ORDER-1:0] i_refill,
    input init_blk_t                 i_init_blk,
    input merge_t                    i_merge,

    // Fired operation
    output logic  o_alloc_fire,
    output logic  o_free_fire,
    output op_t   o_fire_op,
    output plan_t o_fire_plan,

    // Early read of the free that fires in the next cycle, one copy per map
    // and one for the order table
    output ahead_t [MAX_ORDER-1:0] o_ahead_map,
    output ahead_t                 o_ahead_table,

    // Queue entries that younger allocations can count on, for the port hold
    output qcount_t [MAX_ORDER-1:0] o_room,
    output logic    [MAX_ORDER-1:0] o_stocked,

    output free_count_t [MAX_ORDER-1:0] o_free_count,
    output logic                        o_idle
);

  localparam int unsigned TOP_ORDER = MAX_ORDER - 1;
  localparam int unsigned PAGE_BITS = $clog2(NUM_PAGES);
  localparam int unsigned FREE_STAGES = 3;
  localparam int unsigned IDLE_CYCLES = 4;

  // A walker takes a leaf word only in a cycle with no early read and no
  // probe of its map. After STARVE_READS early reads of frees that probe a
  // map whose refill a held allocation waits for, the next BUBBLE_CYCLES
  // decisions read no such free, so the map sees one such cycle in every
  // eight.
  localparam int unsigned STARVE_READS = 5;
  localparam int unsigned BUBBLE_CYCLES = 3;
  localparam int unsigned STARVE_W = $clog2(STARVE_READS + 1);
  localparam int unsigned BUBBLE_W = $clog2(BUBBLE_CYCLES + 1);

  localparam int unsigned AVAIL_W = TKV_QCOUNT_W + 1;

  typedef logic signed [AVAIL_W+1:0] need_t;

  // Orders from a free's order up
  function automatic logic [MAX_ORDER-1:0] above_of(order_t order);
    logic [MAX_ORDER-1:0] mask;
    for (int m = 0; m < MAX_ORDER; m++) begin
      mask[m] = (order_t'(m) >= order);
    end
    return mask;
  endfunction

  // Orders that a free probes, below the top order
  function automatic logic [MAX_ORDER-1:0] probes_of(order_t order);
    logic [MAX_ORDER-1:0] mask;
    for (int m = 0; m < MAX_ORDER; m++) begin
      mask[m] = (order_t'(m) >= order) && (m < int'(TOP_ORDER));
    end
    return mask;
  endfunction

  // A plan whose own order holds more blocks than it needs takes them all
  // there, and stays the same after any merge, because a merge moves that
  // count by one at most.
  function automatic logic proof_of(order_t order, count_t count,
                                    free_count_t [MAX_ORDER-1:0] counts);
    logic proof;
    proof = 1'b0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (order == order_t'(m)) begin
        proof = (counts[m] > free_count_t'(count));
      end
    end
    return proof;
  endfunction

  // Counts of every order
  free_count_t  [  MAX_ORDER-1:0] count_keep;
  free_count_t  [  MAX_ORDER-1:0] refresh_counts;
  free_count_t  [  MAX_ORDER-1:0] look_counts;
  count_t       [  MAX_ORDER-1:0] plan_cap;
  logic         [  MAX_ORDER-1:0] big;
  logic         [  MAX_ORDER-1:0] merge_minus;
  logic                           init_valid_r;
  order_t                         init_order_r;

  // Refresh plan of the slot's allocation
  plan_t                          refresh_plan;
  logic         [  MAX_ORDER-1:0] refresh_tail;
  logic         [  MAX_ORDER-1:0] refresh_mask;

  // Lookahead plan of the head
  plan_t                          look_plan;
  logic         [  MAX_ORDER-1:0] look_tail;
  logic         [  MAX_ORDER-1:0] look_mask;
  logic                           look_stale;

  // Issue slot
  logic                           slot_valid_r;
  logic                           slot_free_r;
  op_t                            slot_op_r;
  plan_t                          plan_r;
  logic         [  MAX_ORDER-1:0] slot_tail_r;
  count_delta_t [  MAX_ORDER-1:0] slot_delta;
  logic         [  MAX_ORDER-1:0] slot_mask_r;
  logic                           slot_stale_r;
  logic                           slot_proof_r;
  logic                           slot_ahead_r;
  logic                           slot_alloc;
  logic                           look_proof;

  // Frees in X1 to X3, index 0 is X1
  logic         [FREE_STAGES-1:0] free_valid_r;
  order_t       [FREE_STAGES-1:0] free_order_r;

  // Allocation in X1, with one valid per order that it can change
  logic         [  MAX_ORDER-1:0] alloc_hit_r;
  order_t                         alloc_source_r;
  count_t       [  MAX_ORDER-1:0] alloc_take_r;
  logic         [  MAX_ORDER-1:0] alloc_tail_r;
  count_delta_t [  MAX_ORDER-1:0] alloc_delta_r;
  count_delta_t [  MAX_ORDER-1:0] alloc_pops_r;

  logic                           init_seen_r;
  logic         [IDLE_CYCLES-1:0] fire_history_r;
  logic                           idle_r;

  // Walker bubbles
  logic         [  MAX_ORDER-1:0] hungry_r;
  logic         [   STARVE_W-1:0] starve_r;
  logic         [   BUBBLE_W-1:0] bubble_r;
  logic         [   BUBBLE_W-1:0] bubble_nxt;
  logic                           pick_starves;

  // Wait decisions
  logic                           head_free;
  logic                           engine_open;
  logic                           plan_held;
  logic                           queue_short;
  logic                           alloc_busy;
  logic                           slot_busy;
  logic                           alloc_go;
  logic                           free_go;
  logic                           fire;
  logic                           load;

  // Early read, decided two cycles before the fire
  logic         [  MAX_ORDER-1:0] calm;
  logic                           next_valid;
  logic                           next_free;
  order_t                         next_order;
  page_t                          next_page;
  logic                           next_read;
  logic                           next_fires;
  logic                           move_held;
  logic                           stay_held;
  logic                           stay_short;
  logic                           front_free;
  order_t                         front_order;
  page_t                          front_page;
  logic                           pick_valid;
  logic                           pick_slot;
  order_t                         pick_order;
  page_t                          pick_page;
  ahead_t                         ahead_nxt;
  ahead_t                         ahead_r;
  logic                           ahead_slot_r;
  ahead_t                         ahead_table_r;

  assign slot_alloc  = slot_valid_r && !slot_free_r;
  assign merge_minus = i_merge.removed[MAX_ORDER-1:0];

  // Count change of the slot's allocation
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      slot_delta[m] = count_delta_t'({1'b0, slot_tail_r[m]}) -
          count_delta_t'({1'b0, plan_r.take[m]});
    end
  end

  tkv_issue_count #(
      .NUM_PAGES(NUM_PAGES),
      .MAX_ORDER(MAX_ORDER)
  ) u_count (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_init_valid   (init_valid_r),
      .i_init_order   (init_order_r),
      .i_merge        (i_merge),
      .i_fired_hit    (alloc_hit_r),
      .i_fired_delta  (alloc_delta_r),
      .i_fired_take   (alloc_take_r),
      .i_fired_tail   (alloc_tail_r),
      .i_slot_alloc   (slot_alloc),
      .i_slot_fire    (alloc_go),
      .i_slot_mask    (slot_mask_r),
      .i_slot_delta   (slot_delta),
      .i_queue_count  (i_queue_count),
      .o_count        (o_free_count),
      .o_count_next   (count_keep),
      .o_refresh_count(refresh_counts),
      .o_look_count   (look_counts),
      .o_plan_cap     (plan_cap),
      .o_big          (big),
      .o_room         (o_room),
      .o_stocked      (o_stocked)
  );

  tkv_split_plan #(
      .MAX_ORDER(MAX_ORDER)
  ) u_refresh (
      .i_order     (slot_op_r.order),
      .i_count     (slot_op_r.count),
      .i_free_count(refresh_counts),
      .i_cap       (plan_cap),
      .o_plan      (refresh_plan),
      .o_tail      (refresh_tail),
      .o_reads     (refresh_mask)
  );

  tkv_split_plan #(
      .MAX_ORDER(MAX_ORDER)
  ) u_lookahead (
      .i_order     (i_op.order),
      .i_count     (i_op.count),
      .i_free_count(look_counts),
      .i_cap       (plan_cap),
      .o_plan      (look_plan),
      .o_tail      (look_tail),
      .o_reads     (look_mask)
  );

  // Stale capacity of the lookahead plan
  //
  // plan_cap misses only the allocation in the slot, which fires when the
  // head moves in. It lowers the capacity of an order m at or below its
  // source by at most 16 blocks of order max(m, k), k being its own order,
  // so a wide copy there that reads the wide limit says that the saturated
  // capacity still holds. Only a plan that fits can be wrong, because the
  // missed change only lowers capacities.
  always_comb begin
    logic   slot_touches;
    order_t look_top;
    slot_touches = slot_alloc && plan_r.fits && (i_op.order <= plan_r.src_order);
    look_top = (plan_r.order > i_op.order) ? plan_r.order : i_op.order;
    look_stale = 1'b0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (look_top == order_t'(m)) begin
        look_stale = look_plan.fits && slot_touches && !big[m];
      end
    end
  end

  // Fire from the slot
  //
  // An allocation waits for a free in X1 or X2 at or below the top order its
  // plan reads, whose depth is not known yet, and for one in X3, whose merge
  // the plan missed, unless the plan is proof against it. Frees fire back to
  // back, because the coalescing engine patches a probe with the updates of
  // the free ahead of it. A busy map holds only the operations that touch it.
  // The order table never holds an operation here, because the front end
  // holds allocations while it is busy.
  always_comb begin
    engine_open = !init_valid_r && !init_seen_r && !i_clear;

    plan_held   = 1'b0;
    for (int s = 0; s < int'(FREE_STAGES); s++) begin
      if (free_valid_r[s] && (free_order_r[s] <= plan_r.read_top) &&
          !((s == int'(FREE_STAGES) - 1) && slot_proof_r)) begin
        plan_held = 1'b1;
      end
    end

    // Rule 3 compares the queue count with a need taken from registers only,
    // so the count's arrival meets a single compare. need is the take plus
    // the net pops of the allocation in X1, and a buddy removed in X3 needs
    // one more.
    queue_short = 1'b0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      need_t need;
      need = need_t'(plan_r.take[m]) + need_t'(alloc_pops_r[m]);
      if ((plan_r.take[m] != '0) &&
          (merge_minus[m] ? (need_t'(i_queue_count[m]) <= need) :
                            (need_t'(i_queue_count[m]) < need))) begin
        queue_short = 1'b1;
      end
    end

    alloc_busy = (i_map_busy & slot_mask_r) != '0;
    slot_busy = (i_map_busy & above_of(slot_op_r.order)) != '0;

    alloc_go = slot_alloc && engine_open && !plan_held && !slot_stale_r && !queue_short &&
        !alloc_busy;
    free_go = slot_valid_r && slot_free_r && slot_ahead_r && engine_open && !slot_busy;
    fire = alloc_go || free_go;
  end

  // Move the head into the slot
  assign head_free = (i_op.op == OP_FREE);
  assign load = i_op_valid && engine_open && (!slot_valid_r || fire);

  // Early read
  //
  // A read decided in t reaches the maps in t+1 and its free fires in t+2,
  // so we decide on the slot of t+1. A free there that is not expected to
  // fire in t+1 is read for the slot. If the slot will be empty or its
  // operation is expected to fire, the head of t+1 is read. A free behind an
  // allocation that is expected to wait is not read, so the walker and the
  // pending buffer that the allocation waits for keep the leaf port. A wrong
  // guess only moves a read, because the fire checks its own registers.
  always_comb begin
    logic                 own_calm;
    logic [MAX_ORDER-1:0] probed;

    for (int m = 0; m < MAX_ORDER; m++) begin
      calm[m] = !i_map_busy[m] || !i_busy_soon[m];
    end

    // Slot of the next cycle
    next_valid = load || (slot_valid_r && !fire);
    next_free  = load ? head_free : slot_free_r;
    next_order = load ? i_op.order : slot_op_r.order;
    next_page  = load ? i_op.page : slot_op_r.page;
    next_read  = ahead_r.valid && (ahead_slot_r ? (slot_valid_r && !fire) : load);

    // Head of the next cycle
    if (load && i_op_next_valid) begin
      front_free  = (i_op_next.op == OP_FREE);
      front_order = i_op_next.order;
      front_page  = i_op_next.page;
    end else if (!load && i_op_valid) begin
      front_free  = head_free;
      front_order = i_op.order;
      front_page  = i_op.page;
    end else begin
      front_free  = i_push_free;
      front_order = i_push_op.order;
      front_page  = i_push_op.page;
    end

    // An allocation moving in has no plan yet, so only its order and the
    // frees ahead of it count
    own_calm = 1'b0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (i_op.order == order_t'(m)) begin
        own_calm = calm[m];
      end
    end
    move_held = (free_go && (slot_op_r.order <= i_op.order)) ||
        (free_valid_r[0] && (free_order_r[0] <= i_op.order)) ||
        (free_valid_r[1] && (free_order_r[1] <= i_op.order) && !look_proof);

    // An allocation that stays is guessed from its registered plan. The
    // queue count of the next cycle is at least the count less the pops in
    // X1 and the buddy removed in X3, plus the refill appended now.
    stay_held = (free_valid_r[0] && (free_order_r[0] <= plan_r.read_top)) ||
        (free_valid_r[1] && (free_order_r[1] <= plan_r.read_top) && !slot_proof_r);
    probed = free_valid_r[1] ? probes_of(free_order_r[1]) : '0;
    stay_short = 1'b0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      need_t need;
      need_t have;
      need = need_t'(plan_r.take[m]) + need_t'(alloc_pops_r[m]) + need_t'({1'b0, merge_minus[m]});
      if (probed[m]) begin
        need = need + need_t'(1);
      end
      have = need_t'(i_queue_count[m]) + need_t'({1'b0, i_refill[m]});
      if ((plan_r.take[m] != '0) && (have < need)) begin
        stay_short = 1'b1;
      end
    end

    if (!next_valid) begin
      next_fires = 1'b1;
    end else if (next_free) begin
      next_fires = next_read && ((~calm & above_of(next_order)) == '0);
    end else if (load) begin
      next_fires = !move_held && own_calm;
    end else begin
      next_fires = !stay_held && !stay_short && ((~calm & slot_mask_r) == '0);
    end

    // Target
    pick_slot = next_valid && next_free && !next_fires;
    if (pick_slot) begin
      pick_valid = 1'b1;
      pick_order = next_order;
      pick_page  = next_page;
    end else begin
      pick_valid = next_fires && front_free;
      pick_order = front_order;
      pick_page  = front_page;
    end

    pick_starves = (hungry_r & probes_of(pick_order)) != '0;

    ahead_nxt.valid = engine_open && pick_valid && ((~calm & above_of(pick_order)) == '0) &&
        !((bubble_r != '0) && pick_starves);
    ahead_nxt.order = pick_order;
    ahead_nxt.page = pick_page;

    // Walker bubble
    if (bubble_r != '0) begin
      bubble_nxt = bubble_r - 1'b1;
    end else if (ahead_nxt.valid && pick_starves && (starve_r == STARVE_W'(STARVE_READS - 1))) begin
      bubble_nxt = BUBBLE_W'(BUBBLE_CYCLES);
    end else begin
      bubble_nxt = '0;
    end
  end

  // Copies of the early read
  //
  // Each copy sits beside its map or the order table and loads the same
  // decision, so each is its own process kept from merging. Map m reads the
  // order-m block that holds the page, so its copy keeps only those bits.
  (* keep *)
  always_ff @(posedge i_clk) begin : p_ahead
    if (!i_rst_n || i_clear) begin
      ahead_r.valid <= 1'b0;
      ahead_slot_r  <= 1'b0;
    end else begin
      ahead_r.valid <= ahead_nxt.valid;
      ahead_slot_r  <= pick_slot;
    end
    ahead_r.order <= ahead_nxt.order;
    ahead_r.page  <= ahead_nxt.page;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin : p_ahead_table
    if (!i_rst_n || i_clear) begin
      ahead_table_r.valid <= 1'b0;
    end else begin
      ahead_table_r.valid <= ahead_nxt.valid;
    end
    ahead_table_r.order <= ahead_nxt.order;
    ahead_table_r.page  <= ahead_nxt.page;
  end

  assign o_ahead_table = ahead_table_r;

  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_ahead
    if (m < TOP_ORDER) begin : g_copy
      logic                 valid_r;
      logic [PAGE_BITS-1:m] block_r;

      (* keep *)
      always_ff @(posedge i_clk) begin : p_ahead_map
        if (!i_rst_n || i_clear) begin
          valid_r <= 1'b0;
        end else begin
          valid_r <= ahead_nxt.valid && (ahead_nxt.order <= order_t'(m));
        end
        block_r <= ahead_nxt.page[PAGE_BITS-1:m];
      end

      always_comb begin
        o_ahead_map[m] = '0;
        o_ahead_map[m].valid = valid_r;
        o_ahead_map[m].order = order_t'(m);
        o_ahead_map[m].page[PAGE_BITS-1:m] = block_r;
      end
    end else begin : g_top
      // The top order is never probed
      assign o_ahead_map[m] = '0;
    end
  end

  assign o_op_pop = load;
  assign o_alloc_fire = alloc_go;
  assign o_free_fire = free_go;
  assign o_fire_op = slot_op_r;
  assign o_fire_plan = plan_r;
  assign o_idle = idle_r;

  // Control state
  //
  // A clear comes from the initializer once the engine has drained, and the
  // blocks of the new pool follow it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      init_valid_r   <= 1'b0;
      free_valid_r   <= '0;
      alloc_hit_r    <= '0;
      alloc_pops_r   <= '0;
      slot_valid_r   <= 1'b0;
      slot_ahead_r   <= 1'b0;
      init_seen_r    <= 1'b0;
      fire_history_r <= '0;
      hungry_r       <= '0;
      starve_r       <= '0;
      bubble_r       <= '0;
    end else begin
      init_valid_r <= i_init_blk.valid;
      free_valid_r <= {free_valid_r[FREE_STAGES-2:0], free_go};
      alloc_hit_r  <= (alloc_go && plan_r.fits) ? slot_mask_r : '0;
      for (int m = 0; m < MAX_ORDER; m++) begin
        alloc_pops_r[m] <= (alloc_go && plan_r.fits) ? -slot_delta[m] : '0;
      end
      init_seen_r    <= init_valid_r;
      fire_history_r <= {fire_history_r[IDLE_CYCLES-2:0], fire};
      hungry_r       <= i_short;
      bubble_r       <= bubble_nxt;
      slot_ahead_r   <= next_read;

      if (load) begin
        slot_valid_r <= 1'b1;
      end else if (fire) begin
        slot_valid_r <= 1'b0;
      end

      if (hungry_r == '0 || bubble_r != '0) begin
        starve_r <= '0;
      end else if (ahead_nxt.valid && pick_starves) begin
        starve_r <= (starve_r == STARVE_W'(STARVE_READS - 1)) ? '0 : starve_r + 1'b1;
      end
    end
  end

  // Idle of the cycle before, as every unit reports it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b1;
    end else begin
      idle_r <= (fire_history_r == '0) && !slot_valid_r;
    end
  end

  // Slot payload, qualified by slot_valid_r. A waiting allocation takes the
  // refresh plan of every cycle.
  assign look_proof = proof_of(i_op.order, i_op.count, look_counts);

  always_ff @(posedge i_clk) begin
    if (load) begin
      slot_free_r  <= head_free;
      slot_op_r    <= i_op;
      plan_r       <= look_plan;
      slot_tail_r  <= look_tail;
      slot_mask_r  <= look_mask;
      slot_stale_r <= look_stale;
      slot_proof_r <= look_proof;
    end else begin
      plan_r       <= refresh_plan;
      slot_tail_r  <= refresh_tail;
      slot_mask_r  <= refresh_mask;
      slot_stale_r <= 1'b0;
      slot_proof_r <= proof_of(slot_op_r.order, slot_op_r.count, refresh_counts);
    end
  end

  // Stage payloads, qualified by the valid bits above
  always_ff @(posedge i_clk) begin
    free_order_r   <= {free_order_r[FREE_STAGES-2:0], slot_op_r.order};
    alloc_source_r <= plan_r.src_order;
    alloc_tail_r   <= slot_tail_r;
    alloc_delta_r  <= slot_delta;
    init_order_r   <= i_init_blk.order;
    for (int m = 0; m < MAX_ORDER; m++) begin
      alloc_take_r[m] <= plan_r.take[m];
    end
  end

`ifndef SYNTHESIS

  localparam int unsigned CAP_LIMIT = TKV_BATCH_MAX;
  localparam int unsigned PLAN_LIMIT = TKV_BATCH_MAX + 1;

  typedef logic [AVAIL_W-1:0] avail_t;

  // Allocation in X1, for the checks only
  logic alloc_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      alloc_valid_r <= 1'b0;
    end else begin
      alloc_valid_r <= alloc_go && plan_r.fits;
    end
  end

  // Exact saturated capacity, written out independently of the staged copy
  function automatic count_t exact_capacity(free_count_t [MAX_ORDER-1:0] counts,
                                            int unsigned order);
    longint unsigned total;
    total = 0;
    for (int unsigned j = order; j < MAX_ORDER; j++) begin
      total = total + (longint'(counts[j]) << (j - order));
    end
    return (total >= longint'(CAP_LIMIT)) ? count_t'(CAP_LIMIT) : count_t'(total);
  endfunction

  function automatic free_count_t seen(longint count);
    return (count >= longint'(PLAN_LIMIT)) ? free_count_t'(PLAN_LIMIT) : free_count_t'(count);
  endfunction

  free_count_t [MAX_ORDER-1:0] after_slot;
  free_count_t [MAX_ORDER-1:0] exact_counts;
  count_t      [MAX_ORDER-1:0] exact_cap;
  plan_t                       exact_plan;
  logic        [MAX_ORDER-1:0] exact_tail;
  logic        [MAX_ORDER-1:0] exact_reads;
  logic        [MAX_ORDER-1:0] take_over;
  logic        [MAX_ORDER-1:0] queue_wraps;
  logic                        refresh_counts_match;
  logic                        look_counts_match;
  logic                        head_legal;

  // Counts left by every older operation, and by the slot's allocation when
  // it fires in this cycle
  always_comb begin
    refresh_counts_match = 1'b1;
    look_counts_match    = 1'b1;
    for (int m = 0; m < MAX_ORDER; m++) begin
      after_slot[m] = count_keep[m];
      if (alloc_go) begin
        after_slot[m] = count_keep[m] + free_count_t'(slot_delta[m]);
      end
      exact_counts[m] = seen(longint'(count_keep[m]));
      exact_cap[m] = exact_capacity(count_keep, m);
      if (refresh_counts[m] != exact_counts[m]) begin
        refresh_counts_match = 1'b0;
      end
      if (look_counts[m] != seen(longint'(after_slot[m]))) begin
        look_counts_match = 1'b0;
      end
      take_over[m] = plan_r.fits && (free_count_t'(plan_r.take[m]) > count_keep[m]);
      queue_wraps[m] = alloc_valid_r && (avail_t'(alloc_take_r[m]) >
                                         avail_t'(i_queue_count[m]) + avail_t'(alloc_tail_r[m]));
    end
    head_legal = (i_op.op != OP_RSVD) && (i_op.order <= order_t'(TOP_ORDER));
    if (i_op.op == OP_ALLOC) begin
      head_legal = head_legal && (i_op.count == count_t'(1));
    end else if (i_op.op == OP_BATCH) begin
      head_legal = head_legal && (i_op.count != '0) && (i_op.count <= count_t'(TKV_BATCH_MAX));
    end
  end

  // The plan that the slot's allocation must fire with, from the exact
  // counts and capacities of this cycle
  tkv_split_plan #(
      .MAX_ORDER(MAX_ORDER)
  ) u_exact (
      .i_order     (slot_op_r.order),
      .i_count     (slot_op_r.count),
      .i_free_count(exact_counts),
      .i_cap       (exact_cap),
      .o_plan      (exact_plan),
      .o_tail      (exact_tail),
      .o_reads     (exact_reads)
  );

  one_fire_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_alloc_fire && o_free_fire));

  pop_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_pop |-> i_op_valid);

  pop_into_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_pop |-> !slot_valid_r || o_alloc_fire || o_free_fire);

  fire_from_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_alloc_fire || o_free_fire) |-> slot_valid_r &&
      (o_free_fire == (slot_op_r.op == OP_FREE)));

  fired_plan_is_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_fire |-> (plan_r == exact_plan) && (slot_tail_r == exact_tail) &&
                       (slot_mask_r == exact_reads));

  fits_matches_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_fire |-> plan_r.fits == (exact_capacity(
      count_keep, int'(slot_op_r.order)
  ) >= slot_op_r.count));

  take_within_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_fire |-> take_over == '0);

  refresh_counts_are_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_alloc |-> refresh_counts_match);

  lookahead_counts_are_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_pop && (i_op.op != OP_FREE) |-> look_counts_match);

  fresh_cap_is_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_alloc |->
      plan_cap[slot_op_r.order] == exact_capacity(
      count_keep, int'(slot_op_r.order)
  ));

  lookahead_cap_is_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_pop && (i_op.op != OP_FREE) && look_plan.fits && !look_stale |->
      plan_cap[i_op.order] == exact_capacity(
      after_slot, int'(i_op.order)
  ));

  // Early read
  free_after_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_fire |-> $past(
      ahead_r.valid
  ) && ($past(
      ahead_r.page
  ) == o_fire_op.page) && ($past(
      ahead_r.order
  ) == o_fire_op.order));

  a_head_read_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_r.valid && !ahead_slot_r |-> i_op_valid && (i_op.op == OP_FREE) &&
                                         (i_op.page == ahead_r.page) &&
                                         (i_op.order == ahead_r.order));

  a_slot_read_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_r.valid && ahead_slot_r |-> slot_valid_r && slot_free_r && !o_free_fire &&
                                        (slot_op_r.page == ahead_r.page) &&
                                        (slot_op_r.order == ahead_r.order));

  // The head of the next cycle comes from the entry behind the head or from
  // the request pushed now
  a_next_becomes_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_pop && i_op_next_valid |=> i_op_valid && (i_op == $past(
      i_op_next
  )));

  a_push_becomes_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_free && (o_op_pop ? !i_op_next_valid : !i_op_valid) |=> i_op_valid && (i_op == $past(
      i_push_op
  )));

  a_push_is_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_free |-> (i_push_op.op == OP_FREE));

  logic [MAX_ORDER-1:0] map_copy_ok;

  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      logic want;
      want = ahead_r.valid && (ahead_r.order <= order_t'(m)) && (m < int'(TOP_ORDER));
      map_copy_ok[m] = (o_ahead_map[m].valid == want) &&
          (!want || ((o_ahead_map[m].page >> m) == (ahead_r.page >> m)));
    end
  end

  a_ahead_copies_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ahead_table == ahead_r) && (map_copy_ok == '1));

  // A read behind an allocation that stays in the slot was decided on its
  // registered plan and a lower bound of its queues. Only a merge in the
  // cycle of the decision can change that plan, so without one the
  // allocation is not short when the read arrives.
  a_no_read_while_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $past(
      slot_alloc && !o_alloc_fire && !i_merge.valid
  ) && slot_alloc && queue_short |-> !ahead_r.valid);

  // Reads that nobody follows
  //
  // A read decided behind an allocation in the slot goes to waste when that
  // allocation does not fire in the cycle of the read. The guess is exact
  // once the frees older than the allocation have left X3, so every such
  // read falls within four cycles of the allocation moving in.
  localparam int unsigned WASTE_BOUND = 7;
  localparam int unsigned WASTE_AGE = 4;

  logic       behind_alloc_r;
  logic       wasted_read;
  logic [3:0] wasted_r;
  logic [3:0] alloc_age_r;

  assign wasted_read = ahead_r.valid && behind_alloc_r && !o_alloc_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      behind_alloc_r <= 1'b0;
      wasted_r       <= '0;
      alloc_age_r    <= '0;
    end else begin
      behind_alloc_r <= next_valid && !next_free;
      if (o_op_pop && !head_free) begin
        wasted_r    <= '0;
        alloc_age_r <= 4'd1;
      end else begin
        if (wasted_read && (wasted_r != '1)) begin
          wasted_r <= wasted_r + 1'b1;
        end
        if (alloc_age_r != '1) begin
          alloc_age_r <= alloc_age_r + 1'b1;
        end
      end
    end
  end

  a_wasted_reads_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) wasted_r <= 4'(WASTE_BOUND));

  a_wasted_reads_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      wasted_read |-> slot_alloc && (alloc_age_r <= 4'(WASTE_AGE)));

  queue_never_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_wraps == '0);

  head_is_filtered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> head_legal);

  free_head_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_op_valid && i_op.op == OP_FREE) |-> (32'(i_op.page) < NUM_PAGES));

  init_block_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_blk.valid |-> (32'(i_init_blk.block) < (NUM_PAGES >> i_init_blk.order)));

  init_runs_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_blk.valid |-> !i_op_valid && !slot_valid_r);

  merge_depth_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_merge.valid |-> (i_merge.order <= i_merge.depth) &&
                        (i_merge.depth <= order_t'(TOP_ORDER)));

  merge_apart_from_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_merge.valid && alloc_valid_r |-> (i_merge.order > alloc_source_r));

  no_fire_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !o_op_pop && !ahead_r.valid);

  // Progress of the slot
  // Once the initializer, the maps and the queues let the slot go, only
  // frees ahead of an allocation hold it, until they leave X3, and only a
  // walker bubble holds a free, until its early read. The bounds count the
  // cycles that the slot waits while clear. A free whose own read started
  // the bubble and was lost to a busy flag waits one cycle more.
  localparam int unsigned ALLOC_BOUND = FREE_STAGES;
  localparam int unsigned FREE_BOUND = BUBBLE_CYCLES + 1;
  localparam int unsigned WAIT_W = $clog2(FREE_STAGES + BUBBLE_CYCLES + 2);

  logic [WAIT_W-1:0] alloc_wait_r;
  logic [WAIT_W-1:0] free_wait_r;
  logic              alloc_clear_to_go;
  logic              free_clear_to_go;

  assign alloc_clear_to_go = slot_alloc && engine_open && !queue_short && !alloc_busy;
  assign free_clear_to_go  = slot_valid_r && slot_free_r && engine_open && !slot_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !alloc_clear_to_go || o_alloc_fire) begin
      alloc_wait_r <= '0;
    end else if (alloc_wait_r != '1) begin
      alloc_wait_r <= alloc_wait_r + 1'b1;
    end
    if (!i_rst_n || !free_clear_to_go || o_free_fire) begin
      free_wait_r <= '0;
    end else if (free_wait_r != '1) begin
      free_wait_r <= free_wait_r + 1'b1;
    end
  end

  a_alloc_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_clear_to_go && (alloc_wait_r == WAIT_W'(ALLOC_BOUND)) |-> o_alloc_fire);

  a_alloc_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_wait_r <= WAIT_W'(ALLOC_BOUND));

  a_free_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_clear_to_go && (free_wait_r == WAIT_W'(FREE_BOUND)) |-> o_free_fire);

  a_free_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_wait_r <= WAIT_W'(FREE_BOUND));
`endif

endmodule
