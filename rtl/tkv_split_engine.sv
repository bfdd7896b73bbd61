// Split engine for allocations and batches
//
// A fired plan pops its share from every map in X1, where we also capture the
// popped blocks relative to the requested order and insert the unused tail of
// the last source block. X1 also decides, from the plan alone, which captured
// block and part every response entry takes, so X2 only selects and shifts to
// give the marks and the response. A plan that does not fit touches no map and
// answers NO_SPACE.
module tkv_split_engine
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 20,
    parameter int unsigned MAX_ORDER = 10
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fired allocation, IS stage
    input logic  i_fire,
    // verilator lint_off UNUSEDSIGNAL
    // The tag and page of an allocation stay in the front end's slot.
    input op_t   i_op,
    // verilator lint_on UNUSEDSIGNAL
    input plan_t i_plan,

    // Free map queues, X1 stage
    input  block_t [MAX_ORDER-1:0][TKV_QUEUE_DEPTH-1:0] i_queue_block,
    output count_t [MAX_ORDER-1:0]                      o_pop_n,
    output logic   [MAX_ORDER-1:0]                      o_tail_valid,
    output block_t [MAX_ORDER-1:0]                      o_tail_block,

    // Marks and response, X2 stage
    output mark_t   o_mark,
    output rsp_wr_t o_rsp
);

  localparam int unsigned PAGE_BITS = $clog2(NUM_PAGES);

  // Segments d = 0..3 hold the blocks popped at k+d, and segment 4 the one
  // block popped at k+4 or above. Segment d has 16 >> d blocks of 2^d parts,
  // and the last segment is read as 16 parts of its single block.
  localparam int unsigned PART_BITS = TKV_COUNT_W - 1;
  localparam int unsigned SEGMENTS = PART_BITS + 1;
  localparam int unsigned CAPTURE = 2 * TKV_BATCH_MAX - 1;
  localparam int unsigned QUEUE_INDEX_W = $clog2(TKV_QUEUE_DEPTH);

  function automatic int unsigned seg_base(int unsigned d);
    return 2 * TKV_BATCH_MAX - ((2 * TKV_BATCH_MAX) >> d);
  endfunction

  function automatic int unsigned seg_depth(int unsigned d);
    return TKV_BATCH_MAX >> d;
  endfunction

  typedef logic [PAGE_BITS-1:0] short_block_t;
  typedef logic [PART_BITS-1:0] part_t;

  // Part index bits inside a block of segment d
  function automatic part_t part_mask(int unsigned d);
    return part_t'((1 << d) - 1);
  endfunction

  // X1 registers
  logic                                          x1_valid_r;
  plan_t                                         x1_plan_r;
  stream_t                                       x1_stream_r;
  slot_t                                         x1_slot_r;

  // X1 decode
  logic         [    MAX_ORDER-1:0]              x1_order_hot;
  logic                                          x1_go;
  count_t       [    PART_BITS-1:0]              take_rel;
  short_block_t                                  high_block;
  short_block_t [      CAPTURE-1:0]              capture;
  count_t       [     SEGMENTS-1:1]              seg_start;
  short_block_t [    MAX_ORDER-1:0]              last_pick;
  short_block_t                                  last_source;
  parts_t                                        used_less;
  short_block_t                                  last_page;

  // X1 entry layout
  count_t       [     SEGMENTS-1:0]              start;
  logic         [TKV_BATCH_MAX-1:0][CAPTURE-1:0] entry_select;
  part_t        [TKV_BATCH_MAX-1:0]              entry_part;
  logic         [TKV_BATCH_MAX-1:0]              entry_valid;

  // X2 registers
  logic                                          x2_valid_r;
  logic                                          x2_fits_r;
  stream_t                                       x2_stream_r;
  slot_t                                         x2_slot_r;
  order_t                                        x2_order_r;
  count_t                                        x2_count_r;
  short_block_t [      CAPTURE-1:0]              x2_block_r;
  logic         [TKV_BATCH_MAX-1:0][CAPTURE-1:0] x2_select_r;
  part_t        [TKV_BATCH_MAX-1:0]              x2_part_r;
  logic         [TKV_BATCH_MAX-1:0]              x2_entry_valid_r;

  // X2 assembly
  short_block_t [TKV_BATCH_MAX-1:0]              part_block;

  // IS to X1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x1_valid_r <= 1'b0;
    end else begin
      x1_valid_r <= i_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fire) begin
      x1_plan_r   <= i_plan;
      x1_stream_r <= i_op.stream;
      x1_slot_r   <= i_op.slot;
    end
  end

  assign x1_go = x1_valid_r && x1_plan_r.fits;

  for (genvar j = 0; j < MAX_ORDER; j++) begin : g_x1_hot
    assign x1_order_hot[j] = (x1_plan_r.order == order_t'(j));
  end

  // Pops
  for (genvar j = 0; j < MAX_ORDER; j++) begin : g_pop
    assign o_pop_n[j] = x1_go ? x1_plan_r.take[j] : '0;
  end

  // Takes and source position relative to k
  always_comb begin
    take_rel   = '0;
    high_block = '0;
    for (int k = 0; k < MAX_ORDER; k++) begin
      for (int d = 0; d < PART_BITS; d++) begin
        if (k + d < MAX_ORDER) begin
          take_rel[d] = take_rel[d] | (x1_order_hot[k] ? x1_plan_r.take[k+d] : '0);
        end
      end
      for (int j = k + PART_BITS; j < MAX_ORDER; j++) begin
        if (x1_order_hot[k] && (x1_plan_r.src_order == order_t'(j))) begin
          high_block = high_block | (short_block_t'(i_queue_block[j][0]) << (j - k));
        end
      end
    end
  end

  // Popped blocks in order-k numbering
  always_comb begin
    capture = '0;
    for (int k = 0; k < MAX_ORDER; k++) begin
      for (int d = 0; d < PART_BITS; d++) begin
        if (k + d < MAX_ORDER) begin
          for (int e = 0; e < seg_depth(d); e++) begin
            capture[seg_base(d)+e] = capture[seg_base(d)+e] |
                (x1_order_hot[k] ? (short_block_t'(i_queue_block[k+d][e]) << d) : '0);
          end
        end
      end
    end
    capture[seg_base(PART_BITS)] = high_block;
  end

  // Segment starts, in order-k parts
  assign seg_start[1] = take_rel[0];
  assign seg_start[2] = take_rel[0] + (take_rel[1] << 1);
  assign seg_start[3] = take_rel[0] + (take_rel[1] << 1) + (take_rel[2] << 2);
  assign seg_start[4] = take_rel[0] + (take_rel[1] << 1) + (take_rel[2] << 2) + (take_rel[3] << 3);

  // Split tail
  //
  // The last allocated part is page W = B*2^src + (used-1)*2^k. Every order j
  // from k to src-1 where bit j of W is clear gets the buddy of W's ancestor,
  // block (W >> j) | 1, which is the binary decomposition of the unused parts.
  //
  // B*2^src is read straight from the queues, because the tail still has to
  // enter them in this cycle. Every order picks its last popped entry with its
  // own take as a binary mux select, then src_order picks one order. The
  // entries are rotated by one so that a take of 1 to 16 needs no decrement.
  always_comb begin
    last_source = '0;
    for (int j = 0; j < MAX_ORDER; j++) begin
      block_t [TKV_QUEUE_DEPTH-1:0] rotated;
      for (int e = 0; e < TKV_QUEUE_DEPTH; e++) begin
        rotated[e] = i_queue_block[j][(e+TKV_QUEUE_DEPTH-1)%TKV_QUEUE_DEPTH];
      end
      last_pick[j] = short_block_t'(rotated[x1_plan_r.take[j][QUEUE_INDEX_W-1:0]]) << j;
      if (x1_plan_r.src_order == order_t'(j)) begin
        last_source = last_source | last_pick[j];
      end
    end
  end

  assign used_less = x1_plan_r.src_used - parts_t'(1);
  assign last_page = last_source | (short_block_t'(used_less) << x1_plan_r.order);

  for (genvar j = 0; j < MAX_ORDER; j++) begin : g_tail
    assign o_tail_valid[j] = x1_go && (x1_plan_r.order <= order_t'(j)) &&
        (x1_plan_r.src_order > order_t'(j)) && !last_page[j];
    assign o_tail_block[j] = (block_t'(last_page) >> j) | block_t'(1);
  end

  // X1 to X2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x2_valid_r <= 1'b0;
    end else begin
      x2_valid_r <= x1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (x1_valid_r) begin
      x2_fits_r   <= x1_plan_r.fits;
      x2_stream_r <= x1_stream_r;
      x2_slot_r   <= x1_slot_r;
      x2_order_r  <= x1_plan_r.order;
      x2_count_r  <= x1_plan_r.count;
      x2_block_r  <= capture;
      x2_select_r <= entry_select;
      x2_part_r   <= entry_part;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x2_entry_valid_r <= '0;
    end else begin
      x2_entry_valid_r <= x1_valid_r ? entry_valid : '0;
    end
  end

  // Parts in allocation order
  //
  // Entry e lies in the last segment whose start is at or below e. Empty
  // segments share their start with the next one, so they are never chosen.
  // A segment's block b holds parts from 2^d*b on, so entry e only looks at
  // the blocks up to e >> d. The layout depends on the plan only, so it runs
  // beside the pops and leaves X2 with a one-hot select.
  assign start[0] = '0;
  for (genvar d = 1; d < SEGMENTS; d++) begin : g_start
    assign start[d] = seg_start[d];
  end

  for (genvar e = 0; e < TKV_BATCH_MAX; e++) begin : g_entry
    logic  [SEGMENTS-1:0] in_seg;
    part_t [SEGMENTS-1:0] offset;
    part_t [SEGMENTS-1:0] part;
    part_t [SEGMENTS-1:0] index;

    for (genvar d = 0; d < SEGMENTS; d++) begin : g_seg
      assign offset[d] = part_t'(count_t'(e) - start[d]);
      assign part[d]   = offset[d] & part_mask(d);
      if (d + 1 < SEGMENTS) begin : g_mid
        assign index[d]  = offset[d] >> d;
        assign in_seg[d] = (start[d] <= count_t'(e)) && (start[d+1] > count_t'(e));
      end else begin : g_last
        assign index[d]  = '0;
        assign in_seg[d] = (start[d] <= count_t'(e));
      end
    end

    always_comb begin
      entry_select[e] = '0;
      entry_part[e]   = '0;
      for (int d = 0; d < SEGMENTS; d++) begin
        for (int b = 0; (b < seg_depth(d)) && (b <= (e >> d)); b++) begin
          if (entry_valid[e] && in_seg[d] && (index[d] == part_t'(b))) begin
            entry_select[e][seg_base(d)+b] = 1'b1;
          end
        end
        if (entry_valid[e] && in_seg[d]) begin
          entry_part[e] = entry_part[e] | part[d];
        end
      end
    end

    assign entry_valid[e] = x1_plan_r.fits && (count_t'(e) < x1_plan_r.count);

    // X2 select over the blocks that entry e can reach
    always_comb begin
      part_block[e] = short_block_t'(x2_part_r[e]);
      for (int d = 0; d < SEGMENTS; d++) begin
        for (int b = 0; (b < seg_depth(d)) && (b <= (e >> d)); b++) begin
          if (x2_select_r[e][seg_base(d)+b]) begin
            part_block[e] = part_block[e] | x2_block_r[seg_base(d)+b];
          end
        end
      end
    end
  end

  // Marks and response
  always_comb begin
    o_mark = '0;
    o_mark.valid = x2_valid_r && x2_fits_r;
    o_mark.order = x2_order_r;
    o_mark.mask = x2_entry_valid_r;

    o_rsp = '0;
    o_rsp.valid = x2_valid_r;
    o_rsp.stream = x2_stream_r;
    o_rsp.slot = x2_slot_r;
    o_rsp.status = x2_fits_r ? ST_OK : ST_NO_SPACE;
    o_rsp.count = x2_fits_r ? x2_count_r : '0;

    // Entries at and beyond the count select nothing, so they read as zero
    for (int e = 0; e < TKV_BATCH_MAX; e++) begin
      o_mark.block[e] = block_t'(part_block[e]);
      o_rsp.page[e]   = page_t'(part_block[e]) << x2_order_r;
    end
  end

`ifndef SYNTHESIS
  // Plan checks
  int unsigned x1_parts;
  int unsigned x1_src_parts;
  logic        x1_limits_ok;

  always_comb begin
    x1_parts = 0;
    x1_limits_ok = 1'b1;
    for (int j = 0; j < TKV_ORDERS_MAX; j++) begin
      if ((j < int'(x1_plan_r.order)) || (j >= MAX_ORDER)) begin
        x1_limits_ok = x1_limits_ok && (x1_plan_r.take[j] == '0);
      end else begin
        x1_parts = x1_parts + (int'(x1_plan_r.take[j]) << (j - int'(x1_plan_r.order)));
        x1_limits_ok = x1_limits_ok &&
            (int'(x1_plan_r.take[j]) <= (TKV_BATCH_MAX >> (j - int'(x1_plan_r.order))) ||
             int'(x1_plan_r.take[j]) <= 1);
        if (j > int'(x1_plan_r.src_order)) begin
          x1_limits_ok = x1_limits_ok && (x1_plan_r.take[j] == '0);
        end
      end
    end
    x1_src_parts = 1 << (int'(x1_plan_r.src_order) - int'(x1_plan_r.order));
  end

  a_fire_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire |-> (i_plan.count != '0) && (i_plan.count <= count_t'(TKV_BATCH_MAX)) &&
               (i_plan.order < order_t'(MAX_ORDER)) && (i_plan.order == i_op.order));

  a_fire_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire && (i_op.op == OP_ALLOC) |-> (i_plan.count == count_t'(1)));

  a_fire_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire |-> (i_op.op == OP_ALLOC) || (i_op.op == OP_BATCH));

  a_read_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    x1_valid_r |-> (x1_plan_r.read_top ==
                    (x1_plan_r.fits ? x1_plan_r.src_order : order_t'(MAX_ORDER - 1))));

  a_pop_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pop_n != '0) |-> x1_go);

  a_no_fit_no_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    x1_valid_r && !x1_plan_r.fits |-> (x1_plan_r.take == '0));

  a_take_limits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    x1_go |-> x1_limits_ok && (x1_plan_r.src_order >= x1_plan_r.order) &&
              (x1_plan_r.src_order < order_t'(MAX_ORDER)) &&
              (x1_plan_r.take[x1_plan_r.src_order] != '0));

  // The last source block is needed, and its used parts close the count
  a_take_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    x1_go |-> (x1_parts >= int'(x1_plan_r.count)) &&
              (x1_parts - x1_src_parts < int'(x1_plan_r.count)) &&
              (int'(x1_plan_r.src_used) == int'(x1_plan_r.count) - (x1_parts - x1_src_parts)));

  for (genvar j = 0; j < MAX_ORDER; j++) begin : g_assert_order
    a_tail_below_src :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tail_valid[j] |-> x1_go && (order_t'(j) >= x1_plan_r.order) &&
                          (order_t'(j) < x1_plan_r.src_order));

    for (genvar e = 0; e < TKV_QUEUE_DEPTH; e++) begin : g_entry
      a_popped_in_pool :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_pop_n[j] > count_t'(e)) |->
          (int'(i_queue_block[j][e]) < (NUM_PAGES >> j)));
    end
  end

  a_mark_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp.valid |-> (o_mark.valid == (o_rsp.status == ST_OK)) &&
                    (o_mark.mask == ((TKV_BATCH_MAX)'(1) << o_rsp.count) - 1'b1));

  for (genvar e = 0; e < TKV_BATCH_MAX; e++) begin : g_assert_entry
    a_select_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) x2_valid_r |-> $onehot0(
        x2_select_r[e]
    ) && ((x2_select_r[e] != '0) == (x2_fits_r && (count_t'(e) < x2_count_r))));
  end

  a_mark_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mark.valid |-> o_rsp.valid && (o_mark.mask != '0));
`endif

endmodule
