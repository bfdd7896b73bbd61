// Order table unit testbench top with the structures flattened into plain ports
module tb_order_table
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 4096,
    parameter int unsigned MAX_ORDER = 4,
    parameter int unsigned MARK_RESERVE = 7
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic                                     i_mark_valid,
    input logic [  TKV_ORDER_W-1:0]                 i_mark_order,
    input logic [TKV_BATCH_MAX-1:0]                 i_mark_mask,
    input logic [TKV_BATCH_MAX-1:0][TKV_PAGE_W-1:0] i_mark_block,

    input logic                   i_ahead_valid,
    input logic [TKV_ORDER_W-1:0] i_ahead_order,
    input logic [ TKV_PAGE_W-1:0] i_ahead_page,

    input logic                   i_check_valid,
    input logic [TKV_ORDER_W-1:0] i_check_order,
    input logic [ TKV_PAGE_W-1:0] i_check_page,

    output logic [2:0] o_check_status,
    output logic       o_busy,
    output logic       o_idle
);

  ahead_t  ahead;
  mark_t   mark;
  check_t  check;
  status_e status;

  always_comb begin
    ahead.valid = i_ahead_valid;
    ahead.order = i_ahead_order;
    ahead.page  = i_ahead_page;
    mark.valid  = i_mark_valid;
    mark.order  = i_mark_order;
    mark.mask   = i_mark_mask;
    mark.block  = i_mark_block;
    check.valid = i_check_valid;
    check.order = i_check_order;
    check.page  = i_check_page;
  end

  assign o_check_status = status;

  tkv_order_table #(
      .NUM_PAGES(NUM_PAGES),
      .MAX_ORDER   (MAX_ORDER),
      .MARK_RESERVE(MARK_RESERVE)
  ) u_table (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_ahead       (ahead),
      .i_mark        (mark),
      .i_check       (check),
      .o_check_status(status),
      .o_busy        (o_busy),
      .o_idle        (o_idle)
  );

endmodule
