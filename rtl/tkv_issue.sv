// Issue and hazard unit
//
// We keep the exact free count of every order and its capacity in order-m
// blocks saturated at 16, plan the operation at the head of the issue queue
// from them and fire at most one operation per cycle, in queue order. The
// planner reads a small registered copy of the counts, corrected in front of
// it by the allocation in X1 and the merge in X3, so an allocation waits for
// an older free only while that free's merge depth is unknown. Nothing that
// the plan of this cycle computes feeds a count register.
module tkv_issue
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 20,
    parameter int unsigned MAX_ORDER = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Head of the issue queue
    input  logic i_op_valid,
    input  op_t  i_op,
    output logic o_op_pop,

    // Engine state
    input qcount_t   [MAX_ORDER-1:0] i_queue_count,
    input logic      [MAX_ORDER-1:0] i_map_busy,
    input logic      [MAX_ORDER-1:0] i_short,
    input init_blk_t                 i_init_blk,
    input merge_t                    i_merge,

    // Fired operation
    output logic  o_alloc_fire,
    output logic  o_free_fire,
    output op_t   o_fire_op,
    output plan_t o_fire_plan,

    // Early read of the free that fires in the next cycle
    output ahead_t o_ahead,

    // Queue entries that younger allocations can count on, for the port hold
    output qcount_t [MAX_ORDER-1:0] o_room,
    output logic    [MAX_ORDER-1:0] o_stocked,

    output free_count_t [MAX_ORDER-1:0] o_free_count,
    output logic                        o_idle
);

  localparam int unsigned TOP_ORDER = MAX_ORDER - 1;
  localparam int unsigned FREE_STAGES = 2;
  localparam int unsigned IDLE_CYCLES = 4;

  // A walker takes a leaf word only in a cycle with no probe of its map in it
  // or two cycles before. After STARVE_FIRES frees that probe a map whose
  // refill a held allocation waits for, frees that probe it stay back for
  // BUBBLE_CYCLES, so the map sees one such cycle in every eight.
  localparam int unsigned STARVE_FIRES = 5;
  localparam int unsigned BUBBLE_CYCLES = 3;
  localparam int unsigned STARVE_W = $clog2(STARVE_FIRES + 1);
  localparam int unsigned BUBBLE_W = $clog2(BUBBLE_CYCLES + 1);

  // Capacity saturates at the batch limit. A second copy saturated at twice
  // the limit tells whether one allocation can pull the first copy below it.
  localparam int unsigned CAP_LIMIT = TKV_BATCH_MAX;
  localparam int unsigned WIDE_LIMIT = 2 * TKV_BATCH_MAX;
  localparam int unsigned WIDE_TERMS = $clog2(WIDE_LIMIT);
  localparam int unsigned WIDE_CAP_W = $clog2(WIDE_LIMIT + 1);
  localparam int unsigned WIDE_SUM_W = $clog2(WIDE_TERMS * WIDE_LIMIT + 1);

  // The planner tells counts apart up to one more than a batch, and the wide
  // capacity up to one more than twice that. The registered copy keeps 16
  // more, so it stays exact below the wide limit after an allocation's takes.
  localparam int unsigned PLAN_LIMIT = TKV_BATCH_MAX + 1;
  localparam int unsigned NEAR_LIMIT = WIDE_LIMIT + 1;
  localparam int unsigned SMALL_LIMIT = NEAR_LIMIT + TKV_BATCH_MAX;
  localparam int unsigned SMALL_W = $clog2(SMALL_LIMIT + 1);

  localparam int unsigned DELTA_W = TKV_COUNT_W + 2;
  localparam int unsigned AVAIL_W = TKV_QCOUNT_W + 1;
  localparam int unsigned SHIFTED_W = TKV_PARTS_W + TKV_ORDERS_MAX;

  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [AVAIL_W-1:0] avail_t;
  typedef logic [WIDE_CAP_W-1:0] wide_cap_t;
  typedef logic [WIDE_SUM_W-1:0] wide_sum_t;
  typedef logic [SMALL_W-1:0] small_t;
  typedef logic signed [SMALL_W+1:0] small_sum_t;

  // Contribution of one order to a wider order's saturated capacity
  function automatic wide_cap_t capacity_term(small_t count, int unsigned shift);
    small_t limit;
    limit = small_t'(WIDE_LIMIT >> shift);
    if (count >= limit) begin
      return wide_cap_t'(WIDE_LIMIT);
    end
    return wide_cap_t'(count << shift);
  endfunction

  // Counts and capacities
  free_count_t [  MAX_ORDER-1:0] count_r;
  free_count_t [  MAX_ORDER-1:0] count_keep;
  small_t      [  MAX_ORDER-1:0] small_r;
  small_t      [  MAX_ORDER-1:0] small_nxt;
  small_t      [  MAX_ORDER-1:0] near;
  count_t      [  MAX_ORDER-1:0] level_down_r;
  count_t      [  MAX_ORDER-1:0] level_keep_r;
  count_t      [  MAX_ORDER-1:0] level_up_r;
  count_t      [  MAX_ORDER-1:0] level_down_nxt;
  count_t      [  MAX_ORDER-1:0] level_keep_nxt;
  count_t      [  MAX_ORDER-1:0] level_up_nxt;
  count_t      [  MAX_ORDER-1:0] cap_r;
  count_t      [  MAX_ORDER-1:0] cap_nxt;
  logic        [  MAX_ORDER-1:0] big_r;
  logic        [  MAX_ORDER-1:0] big_nxt;
  delta_t      [  MAX_ORDER-1:0] delta;

  // Merge of the free in X3
  logic        [  MAX_ORDER-1:0] merge_minus;
  logic        [  MAX_ORDER-1:0] merge_plus;
  count_t      [  MAX_ORDER-1:0] merge_cap;

  // Plan of the head operation
  free_count_t [  MAX_ORDER-1:0] plan_counts;
  count_t      [  MAX_ORDER-1:0] plan_cap;
  plan_t                         plan;
  parts_t                        tail_parts;
  logic        [  SHIFTED_W-1:0] tail_shifted;
  logic        [  MAX_ORDER-1:0] tail_mask;
  logic        [  MAX_ORDER-1:0] read_mask;
  logic        [  MAX_ORDER-1:0] free_mask;

  // Frees in X1 and X2, index 0 is X1
  logic        [FREE_STAGES-1:0] free_valid_r;
  order_t      [FREE_STAGES-1:0] free_order_r;

  // Allocation in X1
  logic                          alloc_valid_r;
  order_t                        alloc_order_r;
  order_t                        alloc_source_r;
  count_t      [  MAX_ORDER-1:0] alloc_take_r;
  logic        [  MAX_ORDER-1:0] alloc_tail_r;
  logic        [  MAX_ORDER-1:0] alloc_mask_r;
  delta_t      [  MAX_ORDER-1:0] alloc_delta_r;
  avail_t      [  MAX_ORDER-1:0] queue_avail;

  logic                          init_seen_r;
  logic        [  MAX_ORDER-1:0] cap_stale;
  logic                          alloc_base_big;

  logic        [IDLE_CYCLES-1:0] fire_history_r;

  // Walker bubbles
  logic        [  MAX_ORDER-1:0] hungry_r;
  logic        [  MAX_ORDER-1:0] probe_mask;
  logic        [   STARVE_W-1:0] starve_r;
  logic        [   BUBBLE_W-1:0] bubble_r;
  logic                          starves;
  logic                          bubble_hold;
  logic        [   BUBBLE_W-1:0] bubble_nxt;
  logic                          ahead_valid;
  logic                          ahead_r;

  // Wait decisions
  logic                          is_free;
  logic                          engine_open;
  logic                          older_free_hit;
  logic                          queue_short;
  logic                          cap_wait;
  logic                          alloc_busy;
  logic                          free_busy;
  logic                          alloc_go;
  logic                          free_go;
  logic                          fire;

  // Count changes of this cycle
  //
  // A fired plan changes the counts one cycle later, from its X1 registers,
  // so the counts never wait for the planner. The allocation in X1 and the
  // merge in X3 never share an order, and the initializer runs alone.
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      merge_minus[m] = i_merge.removed[m];
      merge_plus[m]  = i_merge.inserted[m] || (i_init_blk.valid && (i_init_blk.order == order_t'(m)));

      delta[m] = delta_t'({1'b0, merge_plus[m]}) - delta_t'({1'b0, merge_minus[m]});
      if (alloc_valid_r) begin
        delta[m] = delta[m] + alloc_delta_r[m];
      end
      count_keep[m] = count_r[m] + free_count_t'(delta[m]);
    end
  end

  // Counts as the planner must see them
  //
  // small_r is exact below SMALL_LIMIT and saturated there, so after a change
  // of at least -16 it is still exact below NEAR_LIMIT. On the planner's path
  // an order that the allocation in X1 leaves alone takes one of three levels
  // registered for a change of -1, 0 and +1, which keeps the adder off it.
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      small_sum_t sum;
      count_t     level_alloc;
      sum = small_sum_t'({1'b0, small_r[m]}) + small_sum_t'(delta[m]);
      near[m] = (sum >= small_sum_t'(NEAR_LIMIT)) ? small_t'(NEAR_LIMIT) : small_t'(sum);

      level_alloc = (sum >= small_sum_t'(PLAN_LIMIT)) ? count_t'(PLAN_LIMIT) : count_t'(sum);
      if (alloc_valid_r && alloc_mask_r[m]) begin
        plan_counts[m] = free_count_t'(level_alloc);
      end else if (merge_plus[m]) begin
        plan_counts[m] = free_count_t'(level_up_r[m]);
      end else if (merge_minus[m]) begin
        plan_counts[m] = free_count_t'(level_down_r[m]);
      end else begin
        plan_counts[m] = free_count_t'(level_keep_r[m]);
      end

      small_nxt[m] = (count_keep[m] >= free_count_t'(SMALL_LIMIT)) ? small_t'(SMALL_LIMIT) :
          small_t'(count_keep[m]);
      level_keep_nxt[m] = (count_keep[m] >= free_count_t'(PLAN_LIMIT)) ? count_t'(PLAN_LIMIT) :
          count_t'(count_keep[m]);
      level_up_nxt[m] = (count_keep[m] >= free_count_t'(PLAN_LIMIT - 1)) ? count_t'(PLAN_LIMIT) :
          count_t'(count_keep[m]) + count_t'(1);
      level_down_nxt[m] = (count_keep[m] >= free_count_t'(PLAN_LIMIT + 1)) ? count_t'(PLAN_LIMIT) :
          count_t'(count_keep[m]) - count_t'(1);
    end
  end

  // Capacities
  //
  // cap_r holds the capacity after every change up to the cycle before. The
  // planner adds the merge of this cycle, which raises the capacity of every
  // order up to the freed one by 2^(order-m) and of the orders above it, up
  // to the depth, by one.
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      wide_sum_t sum;
      logic      above;
      sum   = '0;
      above = 1'b0;
      for (int j = m; j < MAX_ORDER; j++) begin
        if (j - m < int'(WIDE_TERMS)) begin
          sum = sum + wide_sum_t'(capacity_term(near[j], j - m));
        end else begin
          above = above | (near[j] != '0);
        end
      end
      big_nxt[m] = above || (sum >= wide_sum_t'(WIDE_LIMIT));
      if (big_nxt[m] || (sum >= wide_sum_t'(CAP_LIMIT))) begin
        cap_nxt[m] = count_t'(CAP_LIMIT);
      end else begin
        cap_nxt[m] = count_t'(sum);
      end
    end
  end

  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      logic [TKV_COUNT_W:0] raised;
      merge_cap[m] = '0;
      if (i_merge.valid && (order_t'(m) <= i_merge.order)) begin
        merge_cap[m] = count_t'(CAP_LIMIT);
        for (int d = 0; d < TKV_COUNT_W - 1; d++) begin
          if (i_merge.order - order_t'(m) == order_t'(d)) begin
            merge_cap[m] = count_t'(1 << d);
          end
        end
      end else if (i_merge.valid && (order_t'(m) <= i_merge.depth)) begin
        merge_cap[m] = count_t'(1);
      end
      raised = {1'b0, cap_r[m]} + {1'b0, merge_cap[m]};
      plan_cap[m] = (raised >= (TKV_COUNT_W + 1)'(CAP_LIMIT)) ? count_t'(CAP_LIMIT) :
          count_t'(raised);
    end
  end

  tkv_split_plan #(
      .MAX_ORDER(MAX_ORDER)
  ) u_plan (
      .i_order     (i_op.order),
      .i_count     (i_op.count),
      .i_free_count(plan_counts),
      .i_cap       (plan_cap),
      .o_plan      (plan)
  );

  // Split tails of the plan
  always_comb begin
    tail_parts   = ~plan.src_used + parts_t'(1);
    tail_shifted = SHIFTED_W'(tail_parts) << plan.order;
    for (int m = 0; m < MAX_ORDER; m++) begin
      tail_mask[m] = plan.fits && (order_t'(m) < plan.src_order) && tail_shifted[m];
    end
  end

  // Stale capacity orders
  //
  // cap_r misses the allocation in X1. It lowers the capacity of an order m
  // at or above its own order k by at most 16, and below k by a multiple of
  // the capacity at k, so big_r says the old value still holds.
  always_comb begin
    alloc_base_big = 1'b0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (alloc_order_r == order_t'(m)) begin
        alloc_base_big = big_r[m];
      end
    end
    for (int m = 0; m < MAX_ORDER; m++) begin
      logic still_big;
      still_big = (order_t'(m) < alloc_order_r) ? alloc_base_big : big_r[m];
      cap_stale[m] = alloc_valid_r && (order_t'(m) <= alloc_source_r) && !still_big;
    end
  end

  // Queue entries left to the head after the allocation in X1
  //
  // A buddy removed in X3 may sit in the queue, so it counts as gone. An
  // insert in X3 is not counted, because it may land in the bitmap.
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      queue_avail[m] = avail_t'(i_queue_count[m]) + avail_t'(alloc_tail_r[m]);
      if (alloc_valid_r) begin
        queue_avail[m] = queue_avail[m] - avail_t'(alloc_take_r[m]);
      end
      if (merge_minus[m] && (queue_avail[m] != '0)) begin
        queue_avail[m] = queue_avail[m] - avail_t'(1);
      end
      o_room[m]    = qcount_t'(queue_avail[m]);
      o_stocked[m] = (small_t'(queue_avail[m]) >= near[m]);
    end
  end

  // Wait rules
  //
  // Frees fire back to back, because the coalescing engine patches a probe
  // with the updates of the free ahead of it. An allocation waits for a free
  // in X1 or X2 at or below the top order its plan reads, whose depth is not
  // known yet. A busy map holds only the operations that touch it, and a plan
  // that does not fit touches none. The order table never holds an operation
  // here, because the front end holds allocations while it is busy.
  always_comb begin
    is_free     = (i_op.op == OP_FREE);
    engine_open = i_op_valid && !i_init_blk.valid && !init_seen_r;

    for (int m = 0; m < MAX_ORDER; m++) begin
      read_mask[m]  = plan.fits && (order_t'(m) >= i_op.order) && (order_t'(m) <= plan.src_order);
      free_mask[m]  = (order_t'(m) >= i_op.order);
      probe_mask[m] = (order_t'(m) >= i_op.order) && (m < int'(TOP_ORDER));
    end
    starves = (hungry_r & probe_mask) != '0;
    bubble_hold = (bubble_r != '0) && starves;
    alloc_busy = plan.fits && ((i_map_busy & read_mask) != '0);
    free_busy = (i_map_busy & free_mask) != '0;

    older_free_hit = 1'b0;
    for (int s = 0; s < int'(FREE_STAGES); s++) begin
      if (free_valid_r[s] && (free_order_r[s] <= plan.read_top)) begin
        older_free_hit = 1'b1;
      end
    end

    queue_short = 1'b0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (plan.fits && (avail_t'(plan.take[m]) > queue_avail[m])) begin
        queue_short = 1'b1;
      end
    end

    cap_wait = 1'b0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (cap_stale[m] && (order_t'(m) >= i_op.order)) begin
        cap_wait = 1'b1;
      end
    end

    // The free's fire is kept apart from the planner's path
    alloc_go = engine_open && !is_free && !older_free_hit && !queue_short && !cap_wait &&
        !alloc_busy;
    free_go = engine_open && is_free && ahead_r && !free_busy && !bubble_hold;
    fire = alloc_go || free_go;

    // A head free that stays is read early only when nothing holds its fire
    // in the next cycle, so a waiting free never takes the leaf port.
    if (bubble_r != '0) begin
      bubble_nxt = bubble_r - 1'b1;
    end else if (free_go && starves && (starve_r == STARVE_W'(STARVE_FIRES - 1))) begin
      bubble_nxt = BUBBLE_W'(BUBBLE_CYCLES);
    end else begin
      bubble_nxt = '0;
    end
    ahead_valid = engine_open && is_free && !free_go && !free_busy && !i_clear &&
        !((bubble_nxt != '0) && starves);
  end

  assign o_ahead.valid = ahead_valid;
  assign o_ahead.order = i_op.order;
  assign o_ahead.page  = i_op.page;

  assign o_op_pop     = fire;
  assign o_alloc_fire = alloc_go;
  assign o_free_fire  = free_go;
  assign o_fire_op    = i_op;
  assign o_fire_plan  = plan;
  assign o_free_count = count_r;
  assign o_idle       = (fire_history_r == '0);

  // Control state
  //
  // A clear comes from the initializer once the engine has drained, and the
  // blocks of the new pool follow it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r        <= '0;
      small_r        <= '0;
      level_down_r   <= '0;
      level_keep_r   <= '0;
      level_up_r     <= '0;
      cap_r          <= '0;
      big_r          <= '0;
      free_valid_r   <= '0;
      alloc_valid_r  <= 1'b0;
      init_seen_r    <= 1'b0;
      fire_history_r <= '0;
      hungry_r       <= '0;
      starve_r       <= '0;
      bubble_r       <= '0;
      ahead_r        <= 1'b0;
    end else begin
      count_r        <= count_keep;
      small_r        <= small_nxt;
      level_down_r   <= level_down_nxt;
      level_keep_r   <= level_keep_nxt;
      level_up_r     <= level_up_nxt;
      cap_r          <= cap_nxt;
      big_r          <= big_nxt;
      free_valid_r   <= {free_valid_r[FREE_STAGES-2:0], o_free_fire};
      alloc_valid_r  <= o_alloc_fire && plan.fits;
      init_seen_r    <= i_init_blk.valid;
      fire_history_r <= {fire_history_r[IDLE_CYCLES-2:0], fire};
      hungry_r       <= i_short;
      bubble_r       <= bubble_nxt;
      ahead_r        <= ahead_valid;

      if (hungry_r == '0 || bubble_r != '0) begin
        starve_r <= '0;
      end else if (free_go && starves) begin
        starve_r <= (starve_r == STARVE_W'(STARVE_FIRES - 1)) ? '0 : starve_r + 1'b1;
      end
    end
  end

  // Stage payloads, qualified by the valid bits above
  always_ff @(posedge i_clk) begin
    free_order_r   <= {free_order_r[FREE_STAGES-2:0], i_op.order};
    alloc_order_r  <= plan.order;
    alloc_source_r <= plan.src_order;
    alloc_tail_r   <= tail_mask;
    alloc_mask_r   <= read_mask;
    for (int m = 0; m < MAX_ORDER; m++) begin
      alloc_take_r[m]  <= plan.take[m];
      alloc_delta_r[m] <= delta_t'({1'b0, tail_mask[m]}) - delta_t'({1'b0, plan.take[m]});
    end
  end

`ifndef SYNTHESIS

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

  count_t [MAX_ORDER-1:0] cap_exact;
  logic   [MAX_ORDER-1:0] count_wraps;
  logic   [MAX_ORDER-1:0] take_over;
  logic   [MAX_ORDER-1:0] queue_wraps;
  logic   [MAX_ORDER-1:0] count_over;
  logic                   cap_matches;
  logic                   counts_match;
  logic                   head_legal;

  // The planner must see exactly the counts left by every older operation
  always_comb begin
    cap_matches  = 1'b1;
    counts_match = 1'b1;
    for (int m = 0; m < MAX_ORDER; m++) begin
      cap_exact[m] = exact_capacity(count_keep, m);
      if ((order_t'(m) >= i_op.order) && (plan_cap[m] != cap_exact[m])) begin
        cap_matches = 1'b0;
      end
      if (plan_counts[m] != ((count_keep[m] >= free_count_t'(PLAN_LIMIT)) ?
                             free_count_t'(PLAN_LIMIT) : count_keep[m])) begin
        counts_match = 1'b0;
      end
      count_wraps[m] = (longint'(count_r[m]) + longint'(delta[m]) < 0);
      take_over[m] = plan.fits && (free_count_t'(plan.take[m]) > count_keep[m]);
      queue_wraps[m] = alloc_valid_r && (avail_t'(alloc_take_r[m]) >
                                         avail_t'(i_queue_count[m]) + avail_t'(alloc_tail_r[m]));
      count_over[m] = (count_r[m] > free_count_t'(NUM_PAGES >> m));
    end
    head_legal = (i_op.op != OP_RSVD) && (i_op.order <= order_t'(TOP_ORDER));
    if (i_op.op == OP_ALLOC) begin
      head_legal = head_legal && (i_op.count == count_t'(1));
    end else if (i_op.op == OP_BATCH) begin
      head_legal = head_legal && (i_op.count != '0) && (i_op.count <= count_t'(TKV_BATCH_MAX));
    end
  end

  count_never_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) count_wraps == '0);

  count_within_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_over == '0);

  one_fire_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_alloc_fire && o_free_fire));

  fire_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_pop |-> i_op_valid);

  pop_is_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_pop == (o_alloc_fire || o_free_fire));

  take_within_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_fire |-> take_over == '0);

  fired_cap_is_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_fire |-> cap_matches);

  fired_counts_are_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_fire |-> counts_match);

  fits_matches_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_fire |-> plan.fits == (exact_capacity(
      count_keep, int'(i_op.order)
  ) >= i_op.count));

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

  merge_depth_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_merge.valid |-> (i_merge.order <= i_merge.depth) &&
                        (i_merge.depth <= order_t'(TOP_ORDER)));

  merge_apart_from_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_merge.valid && alloc_valid_r |-> (i_merge.order > alloc_source_r));

  free_after_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_fire |-> $past(o_ahead.valid) && ($past(o_ahead.page) == o_fire_op.page) &&
                      ($past(o_ahead.order) == o_fire_op.order));

  no_fire_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !o_op_pop);

`endif

endmodule
