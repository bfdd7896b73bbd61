// Unit testbench top: the planner feeding the split engine
module tb_split
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 20,
    parameter int unsigned MAX_ORDER = 10
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request and counts, IS stage
    input logic                                             i_fire,
    input logic        [          1:0]                      i_op_code,
    input stream_t                                          i_stream,
    input slot_t                                            i_slot,
    input order_t                                           i_order,
    input count_t                                           i_count,
    input free_count_t [MAX_ORDER-1:0]                      i_free_count,
    input count_t      [MAX_ORDER-1:0]                      i_cap,
    input block_t      [MAX_ORDER-1:0][TKV_QUEUE_DEPTH-1:0] i_queue_block,

    // Plan fields
    output logic                                         o_fits,
    output order_t                                       o_plan_order,
    output count_t                                       o_plan_count,
    output logic   [TKV_ORDERS_MAX-1:0][TKV_COUNT_W-1:0] o_take,
    output order_t                                       o_src_order,
    output parts_t                                       o_src_used,
    output order_t                                       o_read_top,
    output logic   [     MAX_ORDER-1:0]                  o_tail_mask,
    output logic   [     MAX_ORDER-1:0]                  o_read_mask,

    // Engine outputs
    output count_t  [    MAX_ORDER-1:0]                 o_pop_n,
    output logic    [    MAX_ORDER-1:0]                 o_tail_valid,
    output block_t  [    MAX_ORDER-1:0]                 o_tail_block,
    output logic                                        o_mark_valid,
    output order_t                                      o_mark_order,
    output logic    [TKV_BATCH_MAX-1:0]                 o_mark_mask,
    output logic    [TKV_BATCH_MAX-1:0][TKV_PAGE_W-1:0] o_mark_block,
    output logic                                        o_rsp_valid,
    output stream_t                                     o_rsp_stream,
    output slot_t                                       o_rsp_slot,
    output logic    [              2:0]                 o_rsp_status,
    output count_t                                      o_rsp_count,
    output logic    [TKV_BATCH_MAX-1:0][TKV_PAGE_W-1:0] o_rsp_page
);

  op_t     op;
  plan_t   plan;
  mark_t   mark;
  rsp_wr_t rsp;

  always_comb begin
    op        = '0;
    op.op     = op_e'(i_op_code);
    op.order  = i_order;
    op.count  = i_count;
    op.stream = i_stream;
    op.slot   = i_slot;
  end

  tkv_split_plan #(
      .MAX_ORDER(MAX_ORDER)
  ) u_plan (
      .i_order     (i_order),
      .i_count     (i_count),
      .i_free_count(i_free_count),
      .i_cap       (i_cap),
      .o_plan      (plan),
      .o_tail      (o_tail_mask),
      .o_reads     (o_read_mask)
  );

  tkv_split_engine #(
      .NUM_PAGES(NUM_PAGES),
      .MAX_ORDER(MAX_ORDER)
  ) u_split (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fire       (i_fire),
      .i_op         (op),
      .i_plan       (plan),
      .i_queue_block(i_queue_block),
      .o_pop_n      (o_pop_n),
      .o_tail_valid (o_tail_valid),
      .o_tail_block (o_tail_block),
      .o_mark       (mark),
      .o_rsp        (rsp)
  );

  assign o_fits       = plan.fits;
  assign o_plan_order = plan.order;
  assign o_plan_count = plan.count;
  assign o_take       = plan.take;
  assign o_src_order  = plan.src_order;
  assign o_src_used   = plan.src_used;
  assign o_read_top   = plan.read_top;

  assign o_mark_valid = mark.valid;
  assign o_mark_order = mark.order;
  assign o_mark_mask  = mark.mask;
  assign o_mark_block = mark.block;

  assign o_rsp_valid  = rsp.valid;
  assign o_rsp_stream = rsp.stream;
  assign o_rsp_slot   = rsp.slot;
  assign o_rsp_status = rsp.status;
  assign o_rsp_count  = rsp.count;
  assign o_rsp_page   = rsp.page;

endmodule
