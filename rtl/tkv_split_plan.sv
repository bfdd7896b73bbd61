// Allocation planner
//
// We plan N blocks of order k the way N single allocations in a row would take
// them: order k gives its own blocks first, then each larger nonempty order
// gives whole blocks that are split into order-k parts. Every step works from
// the parts still needed in front of it, which is N less a prefix sum of the
// counts below it, so the steps are evaluated side by side and not in a chain.
module tkv_split_plan
  import tkv_pkg::*;
#(
    parameter int unsigned MAX_ORDER = 10
) (
    input  order_t                      i_order,
    input  count_t                      i_count,
    input  free_count_t [MAX_ORDER-1:0] i_free_count,
    input  count_t      [MAX_ORDER-1:0] i_cap,
    output plan_t                       o_plan,

    // Orders that receive a split tail, and orders from i_order to read_top
    output logic [MAX_ORDER-1:0] o_tail,
    output logic [MAX_ORDER-1:0] o_reads
);

  // The orders k to k+3 give up to 16 >> d blocks each. From k+4 on a single
  // block covers any batch, so those orders only need a nonempty flag.
  localparam int unsigned PART_BITS = TKV_COUNT_W - 1;

  // Parts still needed less one, in two's complement. It runs from N-1 down
  // to N-1-64 after four full steps of 16 parts.
  localparam int unsigned REST_W = TKV_COUNT_W + 2;

  typedef logic [REST_W-1:0] rest_t;

  // Critical path: the saturation and k-mux of one count, the five-operand
  // sum of rest at k+4, its sign into the source choice, and the shift back
  // into absolute orders with the source order encode. The fit decision
  // stays off it because it compares the registered capacity.

  logic   [MAX_ORDER-1:0] order_hot;
  count_t                 cap_sel;
  logic                   fits;

  count_t [PART_BITS-1:0] avail;
  rest_t  [  PART_BITS:0] rest;
  logic   [  PART_BITS:0] done;

  count_t [MAX_ORDER-1:0] take_rel;
  logic   [MAX_ORDER-1:0] last_rel;
  logic   [PART_BITS-1:0] used_less;

  logic   [MAX_ORDER-1:0] above_rel;
  logic   [MAX_ORDER-1:0] tail_rel;
  logic   [MAX_ORDER-1:0] reads_rel;

  count_t [MAX_ORDER-1:0] take_abs;
  logic   [MAX_ORDER-1:0] last_abs;
  logic   [MAX_ORDER-1:0] tail_abs;
  logic   [MAX_ORDER-1:0] reads_abs;
  order_t                 src_order;
  parts_t                 src_used;

  // Requested order, one-hot
  for (genvar j = 0; j < MAX_ORDER; j++) begin : g_hot
    assign order_hot[j] = (i_order == order_t'(j));
  end

  // Fit from the saturated capacity
  always_comb begin
    cap_sel = '0;
    for (int k = 0; k < MAX_ORDER; k++) begin
      cap_sel = cap_sel | (order_hot[k] ? i_cap[k] : '0);
    end
  end

  assign fits = (cap_sel >= i_count);

  // Counts at k to k+3, saturated at 16 >> d before the k-mux
  for (genvar d = 0; d < PART_BITS; d++) begin : g_avail
    localparam int unsigned LIMIT = TKV_BATCH_MAX >> d;

    count_t [MAX_ORDER-1:0] limited;

    for (genvar j = 0; j < MAX_ORDER; j++) begin : g_limit
      assign limited[j] = (i_free_count[j] >= free_count_t'(LIMIT)) ?
          count_t'(LIMIT) : count_t'(i_free_count[j]);
    end

    always_comb begin
      avail[d] = '0;
      for (int k = 0; k + d < MAX_ORDER; k++) begin
        avail[d] = avail[d] | (order_hot[k] ? limited[k+d] : '0);
      end
    end
  end

  // Parts still needed in front of every step
  always_comb begin
    for (int d = 0; d <= PART_BITS; d++) begin
      rest[d] = rest_t'(i_count) - rest_t'(1);
      for (int i = 0; i < d; i++) begin
        rest[d] = rest[d] - (rest_t'(avail[i]) << i);
      end
      done[d] = rest[d][REST_W-1];
    end
  end

  // Steps at k to k+3
  for (genvar d = 0; d < PART_BITS; d++) begin : g_step
    localparam int unsigned W = TKV_COUNT_W - d;

    logic [W-1:0] need;

    // Blocks needed if this is the source step, the parts still needed over
    // 2^d, rounded up
    assign need = W'(rest[d] >> d) + W'(1);

    assign last_rel[d] = !done[d] && done[d+1];
    assign take_rel[d] = !done[d+1] ? avail[d] : (last_rel[d] ? count_t'(need) : '0);
    assign used_less[d] = !done[d+1] && rest[d+1][d];
  end

  // Orders from k+4 on, one block from the first nonempty one
  for (genvar d = PART_BITS; d < MAX_ORDER; d++) begin : g_flag
    logic avail_flag;
    logic below;

    always_comb begin
      avail_flag = 1'b0;
      below = 1'b0;
      for (int k = 0; k + d < MAX_ORDER; k++) begin
        avail_flag = avail_flag | (order_hot[k] && (i_free_count[k+d] != '0));
        for (int i = PART_BITS; i < d; i++) begin
          below = below | (order_hot[k] && (i_free_count[k+i] != '0));
        end
      end
    end

    assign last_rel[d] = !done[PART_BITS] && avail_flag && !below;
    assign take_rel[d] = count_t'(last_rel[d]);
  end

  // Tail and read orders
  //
  // A step below the source keeps a tail block where the unused parts of the
  // source block, 2^n less the used ones, have a set bit. In the low n bits
  // that is the complement of the used parts less one, and from bit 4 on it
  // is always set.
  always_comb begin
    for (int d = 0; d < MAX_ORDER; d++) begin
      above_rel[d] = 1'b0;
      for (int j = d + 1; j < MAX_ORDER; j++) begin
        above_rel[d] = above_rel[d] | last_rel[j];
      end
      if (d < int'(PART_BITS)) begin
        tail_rel[d] = above_rel[d] && !used_less[d];
      end else begin
        tail_rel[d] = above_rel[d];
      end
      reads_rel[d] = above_rel[d] || last_rel[d];
    end
  end

  // Back into absolute orders
  always_comb begin
    take_abs  = '0;
    last_abs  = '0;
    tail_abs  = '0;
    reads_abs = '0;
    for (int j = 0; j < MAX_ORDER; j++) begin
      for (int d = 0; d <= j; d++) begin
        take_abs[j]  = take_abs[j] | (order_hot[j-d] ? take_rel[d] : '0);
        last_abs[j]  = last_abs[j] | (order_hot[j-d] && last_rel[d]);
        tail_abs[j]  = tail_abs[j] | (order_hot[j-d] && tail_rel[d]);
        reads_abs[j] = reads_abs[j] | (order_hot[j-d] && reads_rel[d]);
      end
    end
  end

  assign o_tail  = fits ? tail_abs : '0;
  assign o_reads = fits ? reads_abs : '0;

  // Source order and its used parts
  always_comb begin
    src_order = '0;
    for (int j = 0; j < MAX_ORDER; j++) begin
      if (last_abs[j]) begin
        src_order = src_order | order_t'(j);
      end
    end
  end

  // Bit d of the used parts less one is bit d of the rest in front of k+d+1,
  // because every later step takes a multiple of 2^(d+1) parts away.
  assign src_used = parts_t'(used_less) + parts_t'(1);

  always_comb begin
    o_plan = '0;
    o_plan.fits = fits;
    o_plan.order = i_order;
    o_plan.count = i_count;
    o_plan.src_order = i_order;
    o_plan.read_top = order_t'(MAX_ORDER - 1);
    if (fits) begin
      for (int j = 0; j < MAX_ORDER; j++) begin
        o_plan.take[j] = take_abs[j];
      end
      o_plan.src_order = src_order;
      o_plan.src_used  = src_used;
      o_plan.read_top  = src_order;
    end
  end

`ifndef SYNTHESIS
  // Plan against the policy
  // A second, plain model of the policy walks the orders upward from k with
  // exact arithmetic. The planner has no clock, so this is an immediate
  // assertion, checked whenever the capacity input matches the counts.
  localparam int unsigned REF_W = TKV_FREE_W + MAX_ORDER + 1;

  typedef logic [REF_W-1:0] ref_t;

  plan_t ref_plan;
  logic  ref_cap_ok;

  always_comb begin
    ref_t need;
    ref_t parts;
    ref_t blocks;
    ref_t capacity;

    ref_plan = '0;
    parts = '0;
    blocks = '0;
    ref_plan.order = i_order;
    ref_plan.count = i_count;
    ref_plan.read_top = order_t'(MAX_ORDER - 1);

    capacity = '0;
    for (int j = 0; j < MAX_ORDER; j++) begin
      if (order_t'(j) >= i_order) begin
        capacity = capacity + (ref_t'(i_free_count[j]) << (order_t'(j) - i_order));
      end
    end
    ref_plan.fits = (capacity >= ref_t'(i_count));
    ref_cap_ok = (cap_sel == ((capacity > ref_t'(TKV_BATCH_MAX)) ?
        count_t'(TKV_BATCH_MAX) : count_t'(capacity)));

    need = ref_t'(i_count);
    for (int j = 0; j < MAX_ORDER; j++) begin
      if (ref_plan.fits && (order_t'(j) >= i_order) && (need != '0)
          && (i_free_count[j] != '0)) begin
        parts  = ref_t'(1) << (order_t'(j) - i_order);
        blocks = (need + parts - ref_t'(1)) >> (order_t'(j) - i_order);
        if (blocks > ref_t'(i_free_count[j])) begin
          blocks = ref_t'(i_free_count[j]);
        end
        ref_plan.take[j] = count_t'(blocks);
        if (blocks * parts >= need) begin
          ref_plan.src_order = order_t'(j);
          ref_plan.src_used = parts_t'(need - (blocks - ref_t'(1)) * parts);
          ref_plan.read_top = order_t'(j);
          need = '0;
        end else begin
          need = need - blocks * parts;
        end
      end
    end
  end

  always_comb begin
    if ((i_order < order_t'(MAX_ORDER)) && (i_count != '0)
        && (i_count <= count_t'(TKV_BATCH_MAX)) && ref_cap_ok) begin
      a_plan_policy :
      assert ((o_plan.fits == ref_plan.fits) && (o_plan.order == ref_plan.order)
          && (o_plan.count == ref_plan.count) && (o_plan.take == ref_plan.take)
          && (o_plan.read_top == ref_plan.read_top) && (!ref_plan.fits
          || ((o_plan.src_order == ref_plan.src_order) && (o_plan.src_used == ref_plan.src_used))))
      else $error("plan of %0d blocks at order %0d differs from the policy", i_count, i_order);
    end
  end
`endif

endmodule
