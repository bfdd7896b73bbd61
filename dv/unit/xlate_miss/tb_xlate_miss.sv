// Unit testbench top: the miss unit at the build given by its parameters
module tb_xlate_miss
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned NUM_PORTS = TKV_XL_NUM_PORTS_DEFAULT,
    parameter int unsigned SEQ_W     = TKV_XL_SEQ_W_DEFAULT,
    parameter int unsigned BLOCK_W   = TKV_XL_BLOCK_W_DEFAULT,
    parameter int unsigned NUM_MSHR  = TKV_XL_NUM_MSHR_DEFAULT,
    parameter int unsigned RSP_DEPTH = TKV_XL_RSP_DEPTH_DEFAULT,
    parameter int unsigned ADDR_W    = TKV_XL_ADDR_W_DEFAULT,
    parameter int unsigned GEN_W     = TKV_XL_GEN_W_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    input xl_resolve_t  i_resolve,
    input xl_inv_item_t i_item,
    input logic         i_wrap,
    input xl_ctrl_reg_t i_ctrl,

    output logic                          o_axi_arvalid,
    input  logic                          i_axi_arready,
    output logic [   TKV_XL_AXI_ID_W-1:0] o_axi_arid,
    output logic [            ADDR_W-1:0] o_axi_araddr,
    output logic [  TKV_XL_AXI_LEN_W-1:0] o_axi_arlen,
    output logic [ TKV_XL_AXI_SIZE_W-1:0] o_axi_arsize,
    output logic [TKV_XL_AXI_BURST_W-1:0] o_axi_arburst,
    output logic                          o_axi_arlock,
    output logic [TKV_XL_AXI_CACHE_W-1:0] o_axi_arcache,
    output logic [ TKV_XL_AXI_PROT_W-1:0] o_axi_arprot,

    input logic                         i_axi_rvalid,
    input logic [  TKV_XL_AXI_ID_W-1:0] i_axi_rid,
    input logic [TKV_XL_AXI_DATA_W-1:0] i_axi_rdata,
    input logic [TKV_XL_AXI_RESP_W-1:0] i_axi_rresp,
    input logic                         i_axi_rlast,

    output logic         [NUM_MSHR-1:0] o_mshr_busy,
    output logic         [NUM_MSHR-1:0] o_mshr_stale,
    output xl_mshr_key_t [NUM_MSHR-1:0] o_mshr_key,
    output logic         [NUM_MSHR-1:0] o_mshr_free,

    output logic                                       o_unissued,
    output xl_taker_t                                  o_taker,
    output logic      [  NUM_PORTS-1:0][RSP_DEPTH-1:0] o_attach,
    output logic      [TKV_XL_SLOT_W:0]                o_take_merges,

    output xl_bcast_t   o_bcast,
    output xl_fill_t    o_fill,
    output xl_seq_t     o_fill_seq,
    input  xl_gen_t     i_fill_gen,
    output logic        o_err_valid,
    output xl_err_rec_t o_err_rec,

    output logic [TKV_XL_OUTSTANDING_W-1:0] o_outstanding,
    output logic                            o_busy
);

  tkv_xlate_miss #(
      .NUM_PORTS(NUM_PORTS),
      .SEQ_W    (SEQ_W),
      .BLOCK_W  (BLOCK_W),
      .NUM_MSHR (NUM_MSHR),
      .RSP_DEPTH(RSP_DEPTH),
      .ADDR_W   (ADDR_W),
      .GEN_W    (GEN_W)
  ) u_miss (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_resolve    (i_resolve),
      .i_item       (i_item),
      .i_wrap       (i_wrap),
      .i_ctrl       (i_ctrl),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arlock (o_axi_arlock),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .i_axi_rvalid (i_axi_rvalid),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .o_mshr_busy  (o_mshr_busy),
      .o_mshr_stale (o_mshr_stale),
      .o_mshr_key   (o_mshr_key),
      .o_mshr_free  (o_mshr_free),
      .o_unissued   (o_unissued),
      .o_taker      (o_taker),
      .o_attach     (o_attach),
      .o_take_merges(o_take_merges),
      .o_bcast      (o_bcast),
      .o_fill       (o_fill),
      .o_fill_seq   (o_fill_seq),
      .i_fill_gen   (i_fill_gen),
      .o_err_valid  (o_err_valid),
      .o_err_rec    (o_err_rec),
      .o_outstanding(o_outstanding),
      .o_busy       (o_busy)
  );

endmodule
