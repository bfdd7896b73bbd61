// Free counts of the issue unit
//
// We keep the exact free count of every order and, beside it, the count and
// capacity levels that the two planners of the issue unit read. Each level is
// loaded a cycle early with and without the change of the allocation in the
// issue slot, so the slot's fire and the merge of this cycle only select. The
// room and stocked flags of the port hold come from the same counts.
module tkv_issue_count
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 20,
    parameter int unsigned MAX_ORDER = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Initializer block of the cycle before and merge of the free in X3
    input logic   i_init_valid,
    input order_t i_init_order,
    input merge_t i_merge,

    // Allocation in X1, with one valid per order that it can change
    input logic         [MAX_ORDER-1:0] i_fired_hit,
    input count_delta_t [MAX_ORDER-1:0] i_fired_delta,
    input count_t       [MAX_ORDER-1:0] i_fired_take,
    input logic         [MAX_ORDER-1:0] i_fired_tail,

    // Allocation in the issue slot
    input logic                         i_slot_alloc,
    input logic                         i_slot_fire,
    input logic         [MAX_ORDER-1:0] i_slot_mask,
    input count_delta_t [MAX_ORDER-1:0] i_slot_delta,

    input qcount_t [MAX_ORDER-1:0] i_queue_count,

    // Exact counts, now and after this cycle's changes
    output free_count_t [MAX_ORDER-1:0] o_count,
    output free_count_t [MAX_ORDER-1:0] o_count_next,

    // Planner inputs
    output free_count_t [MAX_ORDER-1:0] o_refresh_count,
    output free_count_t [MAX_ORDER-1:0] o_look_count,
    output count_t      [MAX_ORDER-1:0] o_plan_cap,
    output logic        [MAX_ORDER-1:0] o_big,

    // Queue entries that younger allocations can count on
    output qcount_t [MAX_ORDER-1:0] o_room,
    output logic    [MAX_ORDER-1:0] o_stocked
);

  // Capacity saturates at the batch limit. A second copy saturated at twice
  // the limit tells whether one allocation can pull the first copy below it.
  localparam int unsigned CAP_LIMIT = TKV_BATCH_MAX;
  localparam int unsigned WIDE_LIMIT = 2 * TKV_BATCH_MAX;
  localparam int unsigned WIDE_TERMS = $clog2(WIDE_LIMIT);
  localparam int unsigned WIDE_CAP_W = $clog2(WIDE_LIMIT + 1);
  localparam int unsigned WIDE_SUM_W = $clog2(WIDE_TERMS * WIDE_LIMIT + 1);

  // The planners tell counts apart up to one more than a batch, and the wide
  // capacity up to one more than its limit. The registered copy keeps two
  // batches more, so it stays exact below the wide limit after the takes of
  // the allocations in X1 and in the slot.
  localparam int unsigned PLAN_LIMIT = TKV_BATCH_MAX + 1;
  localparam int unsigned NEAR_LIMIT = WIDE_LIMIT + 1;
  localparam int unsigned SMALL_LIMIT = NEAR_LIMIT + 2 * TKV_BATCH_MAX;
  localparam int unsigned SMALL_W = $clog2(SMALL_LIMIT + 1);

  localparam int unsigned AVAIL_W = TKV_QCOUNT_W + 1;

  typedef logic [AVAIL_W-1:0] avail_t;
  typedef logic [WIDE_CAP_W-1:0] wide_cap_t;
  typedef logic [WIDE_SUM_W-1:0] wide_sum_t;
  typedef logic [SMALL_W-1:0] small_t;
  typedef logic signed [SMALL_W+2:0] small_sum_t;

  // Contribution of one order to a wider order's saturated capacity
  function automatic wide_cap_t capacity_term(small_t count, int unsigned shift);
    small_t limit;
    limit = small_t'(WIDE_LIMIT >> shift);
    if (count >= limit) begin
      return wide_cap_t'(WIDE_LIMIT);
    end
    return wide_cap_t'(count << shift);
  endfunction

  // A count as the planners see it, saturated one above a batch
  function automatic count_t seen_level(small_sum_t sum);
    return (sum >= small_sum_t'(PLAN_LIMIT)) ? count_t'(PLAN_LIMIT) : count_t'(sum);
  endfunction

  // Counts and capacities
  free_count_t  [MAX_ORDER-1:0] count_r;
  free_count_t  [MAX_ORDER-1:0] count_keep;
  small_t       [MAX_ORDER-1:0] small_r;
  small_t       [MAX_ORDER-1:0] small_nxt;
  small_t       [MAX_ORDER-1:0] near;
  small_t       [MAX_ORDER-1:0] near_fire;
  count_t       [MAX_ORDER-1:0] level_down_r;
  count_t       [MAX_ORDER-1:0] level_keep_r;
  count_t       [MAX_ORDER-1:0] level_up_r;
  count_t       [MAX_ORDER-1:0] level_down_nxt;
  count_t       [MAX_ORDER-1:0] level_keep_nxt;
  count_t       [MAX_ORDER-1:0] level_up_nxt;
  small_t       [MAX_ORDER-1:0] fire_small_r;
  small_t       [MAX_ORDER-1:0] fire_small_nxt;
  count_t       [MAX_ORDER-1:0] fire_down_r;
  count_t       [MAX_ORDER-1:0] fire_keep_r;
  count_t       [MAX_ORDER-1:0] fire_up_r;
  count_t       [MAX_ORDER-1:0] fire_down_nxt;
  count_t       [MAX_ORDER-1:0] fire_keep_nxt;
  count_t       [MAX_ORDER-1:0] fire_up_nxt;
  count_t       [MAX_ORDER-1:0] cap_r;
  count_t       [MAX_ORDER-1:0] cap_keep;
  count_t       [MAX_ORDER-1:0] cap_fire;
  logic         [MAX_ORDER-1:0] big_r;
  logic         [MAX_ORDER-1:0] big_keep;
  logic         [MAX_ORDER-1:0] big_fire;
  count_delta_t [MAX_ORDER-1:0] delta;

  // Merge of the free in X3
  logic         [MAX_ORDER-1:0] merge_minus;
  logic         [MAX_ORDER-1:0] merge_plus;
  logic         [MAX_ORDER-1:0] init_plus;
  count_t       [MAX_ORDER-1:0] merge_cap_r;
  count_t       [MAX_ORDER-1:0] merge_cap;

  // Planner inputs
  free_count_t  [MAX_ORDER-1:0] refresh_counts;
  free_count_t  [MAX_ORDER-1:0] look_counts;
  count_t       [MAX_ORDER-1:0] plan_cap;

  avail_t       [MAX_ORDER-1:0] queue_avail;

  // Count changes of this cycle
  //
  // A fired plan changes the counts one cycle later, from its X1 registers,
  // so the counts never wait for the planners. The allocation in X1 and the
  // merge in X3 never share an order, and the initializer runs alone. Its
  // block is counted one cycle late, from a register.
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      merge_minus[m] = i_merge.removed[m];
      init_plus[m] = i_init_valid && (i_init_order == order_t'(m));
      merge_plus[m] = i_merge.inserted[m] || init_plus[m];

      delta[m] = count_delta_t'({1'b0, merge_plus[m]}) - count_delta_t'({1'b0, merge_minus[m]});
      if (i_fired_hit[m]) begin
        delta[m] = delta[m] + i_fired_delta[m];
      end
      count_keep[m] = count_r[m] + free_count_t'(delta[m]);
    end
  end

  // Counts as the planners must see them
  //
  // small_r is exact below SMALL_LIMIT and saturated there. The planners see
  // an order at one of three levels, for a merge change of -1, 0 and +1, so
  // the merge only selects in front of them. The levels come from registers,
  // level_*_r for an order that the allocation in X1 leaves alone and fire_*_r,
  // which were loaded with the slot's change a cycle early, for one that it
  // changes. Only the lookahead planner adds the slot's change of this cycle,
  // because the head moves in only when the slot is empty or fires.
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      small_sum_t sum;
      small_sum_t look_base;
      small_sum_t fire_sum;
      count_t     refresh_down;
      count_t     refresh_keep;
      count_t     refresh_up;
      count_t     look_down;
      count_t     look_keep;
      count_t     look_up;
      count_t     refresh_level;
      count_t     look_level;

      // The capacity sums leave the merge out, so they start from registers
      sum = small_sum_t'({1'b0, small_r[m]}) + small_sum_t'({1'b0, init_plus[m]});
      if (i_fired_hit[m]) begin
        sum = sum + small_sum_t'(i_fired_delta[m]);
      end
      near[m] = (sum >= small_sum_t'(NEAR_LIMIT)) ? small_t'(NEAR_LIMIT) : small_t'(sum);

      sum = sum + small_sum_t'(i_slot_delta[m]);
      near_fire[m] = (sum >= small_sum_t'(NEAR_LIMIT)) ? small_t'(NEAR_LIMIT) : small_t'(sum);

      if (i_fired_hit[m]) begin
        refresh_down = fire_down_r[m];
        refresh_keep = fire_keep_r[m];
        refresh_up   = fire_up_r[m];
        look_base    = small_sum_t'({1'b0, fire_small_r[m]}) + small_sum_t'(i_slot_delta[m]);
      end else begin
        refresh_down = level_down_r[m];
        refresh_keep = level_keep_r[m];
        refresh_up   = level_up_r[m];
        look_base    = small_sum_t'({1'b0, small_r[m]}) + small_sum_t'(i_slot_delta[m]);
      end
      if (i_slot_alloc && i_slot_mask[m]) begin
        look_down = seen_level(look_base - small_sum_t'(1));
        look_keep = seen_level(look_base);
        look_up   = seen_level(look_base + small_sum_t'(1));
      end else begin
        look_down = refresh_down;
        look_keep = refresh_keep;
        look_up   = refresh_up;
      end

      if (merge_plus[m]) begin
        refresh_level = refresh_up;
        look_level    = look_up;
      end else if (merge_minus[m]) begin
        refresh_level = refresh_down;
        look_level    = look_down;
      end else begin
        refresh_level = refresh_keep;
        look_level    = look_keep;
      end
      refresh_counts[m] = free_count_t'(refresh_level);
      look_counts[m] = free_count_t'(look_level);

      // Levels of the next cycle, with and without the slot's change
      small_nxt[m] = (count_keep[m] >= free_count_t'(SMALL_LIMIT)) ? small_t'(SMALL_LIMIT) :
          small_t'(count_keep[m]);
      level_keep_nxt[m] = (count_keep[m] >= free_count_t'(PLAN_LIMIT)) ? count_t'(PLAN_LIMIT) :
          count_t'(count_keep[m]);
      level_up_nxt[m] = (count_keep[m] >= free_count_t'(PLAN_LIMIT - 1)) ? count_t'(PLAN_LIMIT) :
          count_t'(count_keep[m]) + count_t'(1);
      level_down_nxt[m] = (count_keep[m] >= free_count_t'(PLAN_LIMIT + 1)) ? count_t'(PLAN_LIMIT) :
          count_t'(count_keep[m]) - count_t'(1);

      fire_sum = small_sum_t'({1'b0, small_nxt[m]}) + small_sum_t'(i_slot_delta[m]);
      if (fire_sum < small_sum_t'(0)) begin
        fire_small_nxt[m] = '0;
      end else if (fire_sum >= small_sum_t'(SMALL_LIMIT)) begin
        fire_small_nxt[m] = small_t'(SMALL_LIMIT);
      end else begin
        fire_small_nxt[m] = small_t'(fire_sum);
      end
      fire_down_nxt[m] = seen_level(fire_sum - small_sum_t'(1));
      fire_keep_nxt[m] = seen_level(fire_sum);
      fire_up_nxt[m]   = seen_level(fire_sum + small_sum_t'(1));
    end
  end

  // Capacities
  //
  // cap_r holds the capacity after every change up to the cycle before,
  // including the allocation that fired there, which is in X1 now, but not
  // the merge of the cycle before, which merge_cap_r holds. It is loaded
  // from one of two sums, with and without the change of the slot's
  // allocation, so the fire only selects. The planners add both merges. A
  // merge raises the capacity of every order up to the freed one by
  // 2^(order-m) and of the orders above it, up to the depth, by one. The
  // saturated sum can take a raise late because a raise is never negative,
  // and the wide copy misses the merges, which only makes it cautious.
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      wide_sum_t keep_sum;
      wide_sum_t fire_sum;
      logic      keep_above;
      logic      fire_above;
      keep_sum   = '0;
      fire_sum   = '0;
      keep_above = 1'b0;
      fire_above = 1'b0;
      for (int j = m; j < MAX_ORDER; j++) begin
        if (j - m < int'(WIDE_TERMS)) begin
          keep_sum = keep_sum + wide_sum_t'(capacity_term(near[j], j - m));
          fire_sum = fire_sum + wide_sum_t'(capacity_term(near_fire[j], j - m));
        end else begin
          keep_above = keep_above | (near[j] != '0);
          fire_above = fire_above | (near_fire[j] != '0);
        end
      end
      big_keep[m] = keep_above || (keep_sum >= wide_sum_t'(WIDE_LIMIT));
      big_fire[m] = fire_above || (fire_sum >= wide_sum_t'(WIDE_LIMIT));
      cap_keep[m] = (big_keep[m] || (keep_sum >= wide_sum_t'(CAP_LIMIT))) ?
          count_t'(CAP_LIMIT) : count_t'(keep_sum);
      cap_fire[m] = (big_fire[m] || (fire_sum >= wide_sum_t'(CAP_LIMIT))) ?
          count_t'(CAP_LIMIT) : count_t'(fire_sum);
    end
  end

  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      logic [TKV_COUNT_W+1:0] raised;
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
      raised = {2'b0, cap_r[m]} + {2'b0, merge_cap_r[m]} + {2'b0, merge_cap[m]};
      plan_cap[m] = (raised >= (TKV_COUNT_W + 2)'(CAP_LIMIT)) ? count_t'(CAP_LIMIT) :
          count_t'(raised);
    end
  end

  // Queue entries left to the head after the allocation in X1
  //
  // A buddy removed in X3 may sit in the queue, so it counts as gone. An
  // insert in X3 is not counted, because it may land in the bitmap.
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      queue_avail[m] = avail_t'(i_queue_count[m]);
      if (i_fired_hit[m]) begin
        queue_avail[m] = queue_avail[m] + avail_t'(i_fired_tail[m]) - avail_t'(i_fired_take[m]);
      end
      if (merge_minus[m] && (queue_avail[m] != '0)) begin
        queue_avail[m] = queue_avail[m] - avail_t'(1);
      end
      o_room[m] = qcount_t'(queue_avail[m]);
    end
  end

  // Orders whose queue holds every free block
  //
  // This is the room above against the count after this cycle's changes.
  // The allocation in X1 changes both alike, so it drops out, except where a
  // removed buddy meets an empty queue and did not come from it.
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      small_sum_t base;
      logic       drained;
      logic       covers;
      base = small_sum_t'({1'b0, small_r[m]});
      drained = 1'b0;
      if (i_fired_hit[m]) begin
        base = base + small_sum_t'(i_fired_delta[m]);
        drained = (avail_t'(i_queue_count[m]) ==
                   avail_t'(i_fired_take[m]) - avail_t'(i_fired_tail[m]));
      end else begin
        drained = (i_queue_count[m] == '0);
      end
      covers = (small_t'(i_queue_count[m]) >= small_r[m]);
      if (merge_minus[m]) begin
        o_stocked[m] = covers || (drained && (base <= small_sum_t'(1)));
      end else if (merge_plus[m]) begin
        o_stocked[m] = (small_t'(i_queue_count[m]) > small_r[m]);
      end else begin
        o_stocked[m] = covers;
      end
    end
  end

  assign o_count = count_r;
  assign o_count_next = count_keep;
  assign o_refresh_count = refresh_counts;
  assign o_look_count = look_counts;
  assign o_plan_cap = plan_cap;
  assign o_big = big_r;

  // Count state
  //
  // A clear comes from the initializer once the engine has drained, and the
  // blocks of the new pool follow it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r      <= '0;
      small_r      <= '0;
      level_down_r <= '0;
      level_keep_r <= '0;
      level_up_r   <= '0;
      fire_small_r <= '0;
      fire_down_r  <= '0;
      fire_keep_r  <= '0;
      fire_up_r    <= '0;
      cap_r        <= '0;
      merge_cap_r  <= '0;
      big_r        <= '0;
    end else begin
      count_r      <= count_keep;
      small_r      <= small_nxt;
      level_down_r <= level_down_nxt;
      level_keep_r <= level_keep_nxt;
      level_up_r   <= level_up_nxt;
      fire_small_r <= fire_small_nxt;
      fire_down_r  <= fire_down_nxt;
      fire_keep_r  <= fire_keep_nxt;
      fire_up_r    <= fire_up_nxt;
      cap_r        <= i_slot_fire ? cap_fire : cap_keep;
      merge_cap_r  <= merge_cap;
      big_r        <= i_slot_fire ? big_fire : big_keep;
    end
  end

`ifndef SYNTHESIS

  logic [MAX_ORDER-1:0] count_wraps;
  logic [MAX_ORDER-1:0] count_over;
  logic [MAX_ORDER-1:0] stocked_ref;

  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      count_wraps[m] = (longint'(count_r[m]) + longint'(delta[m]) < 0);
      count_over[m]  = (count_r[m] > free_count_t'(NUM_PAGES >> m));
      stocked_ref[m] = (free_count_t'(queue_avail[m]) >= count_keep[m]);
    end
  end

  count_never_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) count_wraps == '0);

  count_within_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_over == '0);

  stocked_is_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stocked == stocked_ref);
`endif

endmodule
