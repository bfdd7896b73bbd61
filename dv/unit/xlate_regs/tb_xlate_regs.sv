// Harness of the translation unit's register block and directory, with the
// package structures as plain vectors
module tb_xlate_regs
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned NUM_PORTS = TKV_XL_NUM_PORTS_DEFAULT,
    parameter int unsigned TAG_W     = TKV_XL_TAG_W_DEFAULT,
    parameter int unsigned SEQ_W     = TKV_XL_SEQ_W_DEFAULT,
    parameter int unsigned BLOCK_W   = TKV_XL_BLOCK_W_DEFAULT,
    parameter int unsigned TLB_SETS  = TKV_XL_TLB_SETS_DEFAULT,
    parameter int unsigned TLB_WAYS  = TKV_XL_TLB_WAYS_DEFAULT,
    parameter int unsigned NUM_MSHR  = TKV_XL_NUM_MSHR_DEFAULT,
    parameter int unsigned RSP_DEPTH = TKV_XL_RSP_DEPTH_DEFAULT,
    parameter int unsigned ADDR_W    = TKV_XL_ADDR_W_DEFAULT,
    parameter int unsigned GEN_W     = TKV_XL_GEN_W_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register block
    input  logic                             i_psel,
    input  logic                             i_penable,
    input  logic                             i_pwrite,
    input  logic [    TKV_XL_APB_ADDR_W-1:0] i_paddr,
    input  logic [    TKV_XL_APB_DATA_W-1:0] i_pwdata,
    input  logic [    TKV_XL_APB_STRB_W-1:0] i_pstrb,
    input  logic [                      2:0] i_pprot,
    output logic                             o_pready,
    output logic [    TKV_XL_APB_DATA_W-1:0] o_prdata,
    output logic                             o_pslverr,
    output logic                             o_irq,
    output logic [ $bits(xl_ctrl_reg_t)-1:0] o_ctrl,
    output logic                             o_cmd_setup,
    output logic                             o_cmd_valid,
    output logic [                      1:0] o_cmd_op,
    output logic [                      1:0] o_cmd_kind,
    output logic [      $bits(xl_seq_t)-1:0] o_cmd_seq,
    output logic [    $bits(xl_block_t)-1:0] o_cmd_block,
    output logic [$bits(xl_dir_write_t)-1:0] o_cmd_write,
    input  logic                             i_busy,
    input  logic                             i_cmd_done,
    input  logic                             i_read_done,
    input  logic [ $bits(xl_dir_read_t)-1:0] i_read,
    input  logic [   $bits(xl_events_t)-1:0] i_events,
    input  logic                             i_err_valid,
    input  logic [  $bits(xl_err_rec_t)-1:0] i_err_rec,
    input  logic [ TKV_XL_OUTSTANDING_W-1:0] i_outstanding,
    input  logic                             i_idle,

    // Directory
    input  logic [     $bits(xl_pick_t)-1:0] i_dir_pick,
    input  logic [ $bits(xl_inv_item_t)-1:0] i_dir_item,
    input  logic [$bits(xl_dir_write_t)-1:0] i_dir_write,
    output logic                             o_dir_wrap,
    output logic [ $bits(xl_dir_read_t)-1:0] o_dir_read,
    output logic                             o_dir_read_done,
    input  logic [      $bits(xl_seq_t)-1:0] i_dir_fill_seq,
    output logic [      $bits(xl_gen_t)-1:0] o_dir_fill_gen
);

  xl_ctrl_reg_t  ctrl;
  xl_cmd_op_e    cmd_op;
  xl_inv_kind_e  cmd_kind;
  xl_seq_t       cmd_seq;
  xl_block_t     cmd_block;
  xl_dir_write_t cmd_write;
  xl_dir_read_t  dir_read;
  xl_gen_t       fill_gen;

  assign o_ctrl         = ctrl;
  assign o_cmd_op       = cmd_op;
  assign o_cmd_kind     = cmd_kind;
  assign o_cmd_seq      = cmd_seq;
  assign o_cmd_block    = cmd_block;
  assign o_cmd_write    = cmd_write;
  assign o_dir_read     = dir_read;
  assign o_dir_fill_gen = fill_gen;

  tkv_xlate_regs #(
      .NUM_PORTS(NUM_PORTS),
      .TAG_W    (TAG_W),
      .SEQ_W    (SEQ_W),
      .BLOCK_W  (BLOCK_W),
      .TLB_SETS (TLB_SETS),
      .TLB_WAYS (TLB_WAYS),
      .NUM_MSHR (NUM_MSHR),
      .RSP_DEPTH(RSP_DEPTH),
      .ADDR_W   (ADDR_W),
      .GEN_W    (GEN_W)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_pready     (o_pready),
      .o_prdata     (o_prdata),
      .o_pslverr    (o_pslverr),
      .o_irq        (o_irq),
      .o_ctrl       (ctrl),
      .o_cmd_setup  (o_cmd_setup),
      .o_cmd_valid  (o_cmd_valid),
      .o_cmd_op     (cmd_op),
      .o_cmd_kind   (cmd_kind),
      .o_cmd_seq    (cmd_seq),
      .o_cmd_block  (cmd_block),
      .o_cmd_write  (cmd_write),
      .i_busy       (i_busy),
      .i_cmd_done   (i_cmd_done),
      .i_read_done  (i_read_done),
      .i_read       (xl_dir_read_t'(i_read)),
      .i_events     (xl_events_t'(i_events)),
      .i_err_valid  (i_err_valid),
      .i_err_rec    (xl_err_rec_t'(i_err_rec)),
      .i_outstanding(i_outstanding),
      .i_idle       (i_idle)
  );

  tkv_xlate_dir #(
      .SEQ_W  (SEQ_W),
      .BLOCK_W(BLOCK_W),
      .ADDR_W (ADDR_W),
      .GEN_W  (GEN_W)
  ) u_dir (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_pick     (xl_pick_t'(i_dir_pick)),
      .i_item     (xl_inv_item_t'(i_dir_item)),
      .i_write    (xl_dir_write_t'(i_dir_write)),
      .o_wrap     (o_dir_wrap),
      .o_read     (dir_read),
      .o_read_done(o_dir_read_done),
      .i_fill_seq (xl_seq_t'(i_dir_fill_seq)),
      .o_fill_gen (fill_gen)
  );

endmodule
