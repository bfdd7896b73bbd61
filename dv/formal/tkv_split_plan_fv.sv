// Allocation plan against the policy, for every request and count
module tkv_split_plan_fv
  import tkv_pkg::*;
#(
    parameter int unsigned MAX_ORDER = 4
) (
    input order_t                      i_order,
    input count_t                      i_count,
    input free_count_t [MAX_ORDER-1:0] i_free_count
);

  // Wide enough for every count at the top order in order-0 parts
  localparam int unsigned SUM_W = TKV_FREE_W + MAX_ORDER + 1;

  typedef logic [SUM_W-1:0] sum_t;

  count_t [MAX_ORDER-1:0] cap;
  plan_t                  plan;
  plan_t                  expect_plan;

  // Capacity in order-k blocks, saturated at one full batch
  always_comb begin
    for (int k = 0; k < MAX_ORDER; k++) begin
      sum_t total;
      total = '0;
      for (int j = k; j < MAX_ORDER; j++) begin
        total = total + (sum_t'(i_free_count[j]) << (j - k));
      end
      cap[k] = (total > sum_t'(TKV_BATCH_MAX)) ? count_t'(TKV_BATCH_MAX) : count_t'(total);
    end
  end

  tkv_split_plan #(
      .MAX_ORDER(MAX_ORDER)
  ) u_plan (
      .i_order     (i_order),
      .i_count     (i_count),
      .i_free_count(i_free_count),
      .i_cap       (cap),
      .o_plan      (plan)
  );

  // Reference policy
  // Order k gives its blocks first, then each larger order in turn gives
  // whole blocks, as many as the rest needs rounded up, and the last block
  // taken is the source whose unused parts form the tail.
  always_comb begin
    sum_t rest;
    sum_t parts;
    sum_t blocks;
    sum_t capacity;

    expect_plan = '0;
    expect_plan.order = i_order;
    expect_plan.count = i_count;
    expect_plan.read_top = order_t'(MAX_ORDER - 1);

    capacity = '0;
    for (int j = 0; j < MAX_ORDER; j++) begin
      if (j >= i_order) begin
        capacity = capacity + (sum_t'(i_free_count[j]) << (j - i_order));
      end
    end
    expect_plan.fits = (capacity >= sum_t'(i_count));

    rest = sum_t'(i_count);
    for (int j = 0; j < MAX_ORDER; j++) begin
      if (expect_plan.fits && (j >= i_order) && (rest != '0) && (i_free_count[j] != '0)) begin
        parts  = sum_t'(1) << (j - i_order);
        blocks = (rest + parts - sum_t'(1)) >> (j - i_order);
        if (blocks > sum_t'(i_free_count[j])) begin
          blocks = sum_t'(i_free_count[j]);
        end
        expect_plan.take[j] = count_t'(blocks);
        if (blocks * parts >= rest) begin
          expect_plan.src_order = order_t'(j);
          expect_plan.src_used = parts_t'(rest - (blocks - sum_t'(1)) * parts);
          expect_plan.read_top = order_t'(j);
          rest = '0;
        end else begin
          rest = rest - blocks * parts;
        end
      end
    end
  end

  // Requests that reach the planner
  logic legal;

  assign legal = (i_order < order_t'(MAX_ORDER)) && (i_count != '0)
      && (i_count <= count_t'(TKV_BATCH_MAX));

  // A plan that does not fit leaves its source fields undefined
  always_comb begin
    if (legal) begin
      assert (plan.fits == expect_plan.fits);
      assert (plan.order == expect_plan.order);
      assert (plan.count == expect_plan.count);
      assert (plan.take == expect_plan.take);
      assert (plan.read_top == expect_plan.read_top);
      if (expect_plan.fits) begin
        assert (plan.src_order == expect_plan.src_order);
        assert (plan.src_used == expect_plan.src_used);
      end
    end
  end

endmodule
