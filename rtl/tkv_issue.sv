// Issue and hazard unit
//
// We keep the exact free count of every order and its capacity in order-m
// blocks saturated at 16, plan the operation at the head of the issue queue
// from them and fire at most one operation per cycle, in queue order. An
// operation waits only for an older free in flight that it depends on, for
// queue entries that a map has not refilled yet, or for a capacity register
// that has not caught up with the counts of the cycle before.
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
    input logic                      i_busy,
    input init_blk_t                 i_init_blk,
    input merge_t                    i_merge,

    // Fired operation
    output logic  o_alloc_fire,
    output logic  o_free_fire,
    output op_t   o_fire_op,
    output plan_t o_fire_plan,

    output free_count_t [MAX_ORDER-1:0] o_free_count,
    output logic                        o_idle
);

  localparam int unsigned TOP_ORDER = MAX_ORDER - 1;
  localparam int unsigned PROBE_TOP = MAX_ORDER - 2;
  localparam int unsigned WORD_SHIFT = PROBE_TOP + TKV_WORD_BITS_W;
  localparam int unsigned FREE_STAGES = 3;
  localparam int unsigned PROBE_STAGES = 2;
  localparam int unsigned IDLE_CYCLES = 4;

  // Capacity saturates at the batch limit. A second copy saturated at twice
  // the limit tells whether one allocation can pull the first copy below it.
  localparam int unsigned CAP_LIMIT = TKV_BATCH_MAX;
  localparam int unsigned WIDE_LIMIT = 2 * TKV_BATCH_MAX;
  localparam int unsigned WIDE_TERMS = $clog2(WIDE_LIMIT);
  localparam int unsigned WIDE_CAP_W = $clog2(WIDE_LIMIT + 1);
  localparam int unsigned WIDE_SUM_W = $clog2(WIDE_TERMS * WIDE_LIMIT + 1);

  localparam int unsigned DELTA_W = TKV_COUNT_W + 2;
  localparam int unsigned LOW_W = TKV_COUNT_W + 1;
  localparam int unsigned LOW_SUM_W = LOW_W + 2;
  localparam int unsigned HIGH_W = TKV_FREE_W - LOW_W;
  localparam int unsigned AVAIL_W = TKV_QCOUNT_W + 1;
  localparam int unsigned SHIFTED_W = TKV_PARTS_W + TKV_ORDERS_MAX;

  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [LOW_SUM_W-1:0] low_sum_t;
  typedef logic [HIGH_W-1:0] high_t;
  typedef logic [AVAIL_W-1:0] avail_t;
  typedef logic [WIDE_CAP_W-1:0] wide_cap_t;
  typedef logic [WIDE_SUM_W-1:0] wide_sum_t;

  // Contribution of one order to a wider order's saturated capacity
  function automatic wide_cap_t capacity_term(free_count_t count, int unsigned shift);
    free_count_t limit;
    limit = free_count_t'(WIDE_LIMIT >> shift);
    if (count >= limit) begin
      return wide_cap_t'(WIDE_LIMIT);
    end
    return wide_cap_t'(count << shift);
  endfunction

  // Counts and capacities
  free_count_t [   MAX_ORDER-1:0] count_r;
  free_count_t [   MAX_ORDER-1:0] count_nxt;
  free_count_t [   MAX_ORDER-1:0] count_keep;
  free_count_t [   MAX_ORDER-1:0] count_fire;
  count_t      [   MAX_ORDER-1:0] cap_r;
  count_t      [   MAX_ORDER-1:0] cap_nxt;
  logic        [   MAX_ORDER-1:0] big_r;
  logic        [   MAX_ORDER-1:0] big_nxt;
  delta_t      [   MAX_ORDER-1:0] other_delta;
  delta_t      [   MAX_ORDER-1:0] alloc_delta;
  low_sum_t    [   MAX_ORDER-1:0] low_sum;
  high_t       [   MAX_ORDER-1:0] high_keep;
  high_t       [   MAX_ORDER-1:0] high_up;
  high_t       [   MAX_ORDER-1:0] high_down;

  // Plan of the head operation
  plan_t                          plan;
  parts_t                         tail_parts;
  logic        [   SHIFTED_W-1:0] tail_shifted;
  logic        [   MAX_ORDER-1:0] tail_mask;

  // Frees in X1 to X3, index 0 is X1
  logic        [ FREE_STAGES-1:0] free_valid_r;
  order_t      [ FREE_STAGES-1:0] free_order_r;
  page_t       [PROBE_STAGES-1:0] free_page_r;

  // Allocation in X1
  logic                           alloc_valid_r;
  order_t                         alloc_order_r;
  order_t                         alloc_source_r;
  count_t      [   MAX_ORDER-1:0] alloc_take_r;
  logic        [   MAX_ORDER-1:0] alloc_tail_r;
  avail_t      [   MAX_ORDER-1:0] queue_avail;

  // Count changes of the cycle before, for the capacity check
  logic                           merge_valid_r;
  order_t                         merge_depth_r;
  logic                           init_seen_r;
  logic        [   MAX_ORDER-1:0] cap_stale;
  logic                           alloc_base_big;

  logic        [ IDLE_CYCLES-1:0] fire_history_r;

  // Wait decisions
  logic                           is_free;
  logic                           engine_open;
  logic                           older_free_hit;
  logic                           probe_conflict;
  logic                           queue_short;
  logic                           cap_wait;
  logic                           alloc_go;
  logic                           free_go;
  logic                           fire;

  tkv_split_plan #(
      .MAX_ORDER(MAX_ORDER)
  ) u_plan (
      .i_order     (i_op.order),
      .i_count     (i_op.count),
      .i_free_count(count_r),
      .i_cap       (cap_r),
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

  // Saturated capacities from the registered counts
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      wide_sum_t sum;
      logic      above;
      sum   = '0;
      above = 1'b0;
      for (int j = m; j < MAX_ORDER; j++) begin
        if (j - m < int'(WIDE_TERMS)) begin
          sum = sum + wide_sum_t'(capacity_term(count_r[j], j - m));
        end else begin
          above = above | (count_r[j] != '0);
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

  // Stale capacity orders
  //
  // cap_r lags count_r by one cycle. An allocation in X1 lowers the capacity
  // of an order m at or above its own order k by at most 16, and below k by a
  // multiple of the capacity at k, so big_r says the old value still holds. A
  // merge only raises capacities, which matters only below saturation.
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
      cap_stale[m] = (alloc_valid_r && (order_t'(m) <= alloc_source_r) && !still_big) ||
          (merge_valid_r && (order_t'(m) <= merge_depth_r) && (cap_r[m] < count_t'(CAP_LIMIT)));
    end
  end

  // Queue entries left to the head after the allocation in X1
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      queue_avail[m] = avail_t'(i_queue_count[m]) + avail_t'(alloc_tail_r[m]);
      if (alloc_valid_r) begin
        queue_avail[m] = queue_avail[m] - avail_t'(alloc_take_r[m]);
      end
    end
  end

  // Wait rules
  always_comb begin
    is_free        = (i_op.op == OP_FREE);
    engine_open    = i_op_valid && !i_busy && !i_init_blk.valid && !init_seen_r;

    older_free_hit = 1'b0;
    for (int s = 0; s < int'(FREE_STAGES); s++) begin
      if (free_valid_r[s] && (free_order_r[s] <= plan.read_top)) begin
        older_free_hit = 1'b1;
      end
    end

    probe_conflict = 1'b0;
    for (int s = 0; s < int'(PROBE_STAGES); s++) begin
      if (free_valid_r[s] && (free_order_r[s] <= order_t'(PROBE_TOP)) &&
          (i_op.order <= order_t'(PROBE_TOP)) &&
          ((free_page_r[s] >> WORD_SHIFT) == (i_op.page >> WORD_SHIFT))) begin
        probe_conflict = 1'b1;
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

    alloc_go = !older_free_hit && !queue_short && !cap_wait;
    free_go  = !probe_conflict;
    fire     = engine_open && (is_free ? free_go : alloc_go);
  end

  assign o_op_pop     = fire;
  assign o_alloc_fire = fire && !is_free;
  assign o_free_fire  = fire && is_free;
  assign o_fire_op    = i_op;
  assign o_fire_plan  = plan;
  assign o_free_count = count_r;
  assign o_idle       = (fire_history_r == '0);

  // Count updates
  //
  // Merges and initializer blocks never meet a fired plan on one order. We
  // form their sum early and add the plan's change as a narrow low part with
  // the upper part selected from precomputed +1, 0 and -1, so the plan is
  // followed by a short add and two selects instead of a full-width adder.
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      other_delta[m] = '0;
      if (i_merge.valid) begin
        if (order_t'(m) == i_merge.depth) begin
          other_delta[m] = other_delta[m] + delta_t'(1);
        end else if ((order_t'(m) >= i_merge.order) && (order_t'(m) < i_merge.depth)) begin
          other_delta[m] = other_delta[m] - delta_t'(1);
        end
      end
      if (i_init_blk.valid && (i_init_blk.order == order_t'(m))) begin
        other_delta[m] = other_delta[m] + delta_t'(1);
      end
      count_keep[m] = count_r[m] + free_count_t'(other_delta[m]);

      alloc_delta[m] = delta_t'({1'b0, tail_mask[m]}) - delta_t'({1'b0, plan.take[m]});
      low_sum[m] = low_sum_t'({1'b0, count_keep[m][LOW_W-1:0]}) + low_sum_t'(alloc_delta[m]);
      high_keep[m] = count_keep[m][TKV_FREE_W-1:LOW_W];
      high_up[m] = high_keep[m] + high_t'(1);
      high_down[m] = high_keep[m] - high_t'(1);

      if (low_sum[m][LOW_SUM_W-1]) begin
        count_fire[m] = {high_down[m], low_sum[m][LOW_W-1:0]};
      end else if (low_sum[m][LOW_W]) begin
        count_fire[m] = {high_up[m], low_sum[m][LOW_W-1:0]};
      end else begin
        count_fire[m] = {high_keep[m], low_sum[m][LOW_W-1:0]};
      end

      count_nxt[m] = (o_alloc_fire && plan.fits) ? count_fire[m] : count_keep[m];
    end
  end

  // Control state
  //
  // A clear comes from the initializer once the engine has drained, and the
  // blocks of the new pool follow it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r        <= '0;
      cap_r          <= '0;
      big_r          <= '0;
      free_valid_r   <= '0;
      alloc_valid_r  <= 1'b0;
      merge_valid_r  <= 1'b0;
      init_seen_r    <= 1'b0;
      fire_history_r <= '0;
    end else begin
      count_r        <= count_nxt;
      cap_r          <= cap_nxt;
      big_r          <= big_nxt;
      free_valid_r   <= {free_valid_r[FREE_STAGES-2:0], o_free_fire};
      alloc_valid_r  <= o_alloc_fire && plan.fits;
      merge_valid_r  <= i_merge.valid;
      init_seen_r    <= i_init_blk.valid;
      fire_history_r <= {fire_history_r[IDLE_CYCLES-2:0], fire};
    end
  end

  // Stage payloads, qualified by the valid bits above
  always_ff @(posedge i_clk) begin
    free_order_r   <= {free_order_r[FREE_STAGES-2:0], i_op.order};
    free_page_r    <= {free_page_r[PROBE_STAGES-2:0], i_op.page};
    alloc_order_r  <= plan.order;
    alloc_source_r <= plan.src_order;
    alloc_tail_r   <= tail_mask;
    merge_depth_r  <= i_merge.depth;
    for (int m = 0; m < MAX_ORDER; m++) begin
      alloc_take_r[m] <= plan.take[m];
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
  logic                   head_legal;

  always_comb begin
    cap_matches = 1'b1;
    for (int m = 0; m < MAX_ORDER; m++) begin
      longint signed next_value;
      cap_exact[m] = exact_capacity(count_r, m);
      if ((order_t'(m) >= i_op.order) && (cap_r[m] != cap_exact[m])) begin
        cap_matches = 1'b0;
      end
      next_value = longint'(count_r[m]) + longint'(other_delta[m]);
      if (o_alloc_fire && plan.fits) begin
        next_value = next_value + longint'(alloc_delta[m]);
      end
      count_wraps[m] = (next_value < 0);
      take_over[m] = plan.fits && (free_count_t'(plan.take[m]) > count_r[m]);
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

  no_fire_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !o_op_pop);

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

  fits_matches_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_fire |-> plan.fits == (exact_capacity(
      count_r, int'(i_op.order)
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

  no_fire_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy |-> !o_op_pop);

`endif

endmodule
