// Coalescing engine
//
// A fired free sends its order-table check and a buddy probe to every map from
// its own order to MAX_ORDER-2 in X1. In X2 the merge depth is the first order
// whose buddy is not free, a prefix AND over the probe answers after we patch
// them with the X3 updates of the free one stage ahead. In X3 a passed check
// removes the merged buddies, inserts the merged block, reports the count
// change and answers OK, and a failed check changes nothing and logs its status.
module tkv_coalesce
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 20,
    parameter int unsigned MAX_ORDER = 10
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fired free, in IS. A free never reads the count field.
    input logic i_fire,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t  i_op,
    /* verilator lint_on UNUSEDSIGNAL */

    // Buddy probes, X1 and X2
    output logic   [MAX_ORDER-1:0] o_probe_valid,
    output block_t [MAX_ORDER-1:0] o_probe_block,
    input  logic   [MAX_ORDER-1:0] i_probe_free,

    // Order-table check, X1 and X2
    output check_t  o_check,
    input  status_e i_check_status,

    // Results, X3
    output map_upd_t [MAX_ORDER-1:0] o_upd,
    output merge_t                   o_merge,
    output rsp_wr_t                  o_rsp,
    output err_rec_t                 o_err
);

  localparam int unsigned TOP_ORDER = MAX_ORDER - 1;
  localparam int unsigned PROBE_TOP = MAX_ORDER - 2;

  typedef struct packed {
    order_t  order;
    page_t   page;
    tag_t    tag;
    stream_t stream;
    slot_t   slot;
  } free_op_t;

  free_op_t                 fired;

  // X1 and X2
  logic                     x1_valid_r;
  free_op_t                 x1_op_r;
  logic                     x2_valid_r;
  free_op_t                 x2_op_r;

  // Merge decision in X2
  block_t   [MAX_ORDER-1:0] x2_buddy;
  logic     [MAX_ORDER-1:0] older_hit;
  logic     [MAX_ORDER-1:0] probe_answer;
  logic     [MAX_ORDER-1:0] buddy_free;
  logic     [MAX_ORDER-1:0] merge_remove;
  logic     [MAX_ORDER-1:0] merge_insert;
  order_t                   merge_depth;
  logic                     check_pass;

  // X3
  logic                     x3_pass_r;
  logic                     x3_fail_r;
  free_op_t                 x3_op_r;
  status_e                  x3_status_r;
  order_t                   x3_depth_r;
  logic     [MAX_ORDER-1:0] x3_remove_r;
  logic     [MAX_ORDER-1:0] x3_insert_r;

  assign fired.order  = i_op.order;
  assign fired.page   = i_op.page;
  assign fired.tag    = i_op.tag;
  assign fired.stream = i_op.stream;
  assign fired.slot   = i_op.slot;

  // Check and probes
  assign o_check.valid = x1_valid_r;
  assign o_check.order = x1_op_r.order;
  assign o_check.page  = x1_op_r.page;

  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_probe
    if (m <= PROBE_TOP) begin : g_buddy
      assign o_probe_valid[m] = x1_valid_r && (x1_op_r.order <= order_t'(m));
    end else begin : g_top
      assign o_probe_valid[m] = 1'b0;
    end
    assign o_probe_block[m] = block_t'(x1_op_r.page >> m) ^ block_t'(1);
  end

  // Probe answers patched with the older free's updates
  //
  // A probe answers for every micro-op up to its own cycle, so a free that
  // fired one cycle earlier is the only one whose updates it can miss. Those
  // reach the maps in our X2, and we apply them to the answers here.
  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      x2_buddy[m] = block_t'(x2_op_r.page >> m) ^ block_t'(1);
      older_hit[m] = o_upd[m].valid && (o_upd[m].block == x2_buddy[m]);
      probe_answer[m] = older_hit[m] ? (o_upd[m].kind == UPD_INSERT) : i_probe_free[m];
    end
  end

  // Merge depth
  //
  // Orders below the free's own order count as merged, so the run of merged
  // orders is a plain prefix AND. The top order has no buddy and always stops.
  always_comb begin
    logic run;
    for (int m = 0; m < MAX_ORDER; m++) begin
      buddy_free[m] = (order_t'(m) < x2_op_r.order) || ((m <= int'(PROBE_TOP)) && probe_answer[m]);
    end

    run = 1'b1;
    for (int m = 0; m < MAX_ORDER; m++) begin
      merge_insert[m] = run && !buddy_free[m];
      run = run && buddy_free[m];
      merge_remove[m] = run && (order_t'(m) >= x2_op_r.order);
    end

    merge_depth = '0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (merge_insert[m]) begin
        merge_depth = merge_depth | order_t'(m);
      end
    end

    check_pass = (i_check_status == ST_OK);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x1_valid_r <= 1'b0;
      x2_valid_r <= 1'b0;
      x3_pass_r  <= 1'b0;
      x3_fail_r  <= 1'b0;
    end else begin
      x1_valid_r <= i_fire;
      x2_valid_r <= x1_valid_r;
      x3_pass_r  <= x2_valid_r && check_pass;
      x3_fail_r  <= x2_valid_r && !check_pass;
    end
  end

  always_ff @(posedge i_clk) begin
    x1_op_r     <= fired;
    x2_op_r     <= x1_op_r;
    x3_op_r     <= x2_op_r;
    x3_status_r <= i_check_status;
    x3_depth_r  <= merge_depth;
    x3_remove_r <= merge_remove;
    x3_insert_r <= merge_insert;
  end

  // Buddy removes and merged insert
  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_upd
    assign o_upd[m].valid = x3_pass_r && (x3_remove_r[m] || x3_insert_r[m]);
    assign o_upd[m].kind  = x3_remove_r[m] ? UPD_REMOVE : UPD_INSERT;
    assign o_upd[m].block = block_t'(x3_op_r.page >> m) ^ block_t'(x3_remove_r[m]);
  end

  always_comb begin
    o_merge          = '0;
    o_merge.valid    = x3_pass_r;
    o_merge.order    = x3_op_r.order;
    o_merge.depth    = x3_depth_r;
    o_merge.removed  = TKV_ORDERS_MAX'(x3_remove_r & {MAX_ORDER{x3_pass_r}});
    o_merge.inserted = TKV_ORDERS_MAX'(x3_insert_r & {MAX_ORDER{x3_pass_r}});
  end

  // Response and error record
  always_comb begin
    o_rsp        = '0;
    o_rsp.valid  = x3_pass_r || x3_fail_r;
    o_rsp.stream = x3_op_r.stream;
    o_rsp.slot   = x3_op_r.slot;
    o_rsp.status = x3_fail_r ? x3_status_r : ST_OK;

    o_err        = '0;
    o_err.valid  = x3_fail_r;
    o_err.status = x3_status_r;
    o_err.stream = x3_op_r.stream;
    o_err.tag    = x3_op_r.tag;
    o_err.order  = x3_op_r.order;
    o_err.page   = req_page_t'(x3_op_r.page);
  end

`ifndef SYNTHESIS

  logic [MAX_ORDER-1:0] probe_expected;
  logic                 upd_any;

  always_comb begin
    upd_any = 1'b0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      upd_any = upd_any || o_upd[m].valid;
    end
    for (int m = 0; m < MAX_ORDER; m++) begin
      probe_expected[m] = o_check.valid && (m <= int'(PROBE_TOP)) && (order_t'(m) >= o_check.order);
    end
  end

  fire_is_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fire |-> (i_op.op == OP_FREE) && (i_op.order <= order_t'(TOP_ORDER)) &&
                 (32'(i_op.page) < NUM_PAGES));

  check_follows_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_check.valid |-> $past(i_fire));

  one_probe_set_per_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_probe_valid == probe_expected);

  check_status_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x2_valid_r |-> (i_check_status inside {ST_OK, ST_NOT_ALLOCATED, ST_WRONG_ORDER}));

  one_merged_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x2_valid_r |-> $onehot(merge_insert));

  depth_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_merge.valid |-> (o_merge.depth >= o_merge.order) && (o_merge.depth <= order_t'(TOP_ORDER)));

  updates_after_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (upd_any || o_merge.valid) |-> $past(
      x2_valid_r && i_check_status == ST_OK
  ));

  merge_masks_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_merge.valid |-> o_merge.inserted == (TKV_ORDERS_MAX'(1) << o_merge.depth) &&
                        o_merge.removed == ((TKV_ORDERS_MAX'(1) << o_merge.depth) -
                                            (TKV_ORDERS_MAX'(1) << o_merge.order)));

  failed_check_is_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x3_fail_r |-> !o_merge.valid && o_err.valid && o_rsp.status != ST_OK);

`endif

endmodule
