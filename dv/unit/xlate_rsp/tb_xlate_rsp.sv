// Unit testbench top: the translation unit's response entries with flat writer ports
module tb_xlate_rsp
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 3,
    parameter int unsigned TAG_W = 6,
    parameter int unsigned NUM_MSHR = 4,
    parameter int unsigned RSP_DEPTH = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // Take at the pick
    input logic                        i_take_valid,
    input logic [   TKV_XL_PORT_W-1:0] i_take_port,
    input logic [TKV_XL_RSP_IDX_W-1:0] i_take_entry,
    input logic [           TAG_W-1:0] i_take_tag,
    input logic                        i_take_half,
    input logic                        i_take_epoch,

    // Resolve
    input logic                        i_resolve_valid,
    input logic [   TKV_XL_PORT_W-1:0] i_resolve_port,
    input logic [TKV_XL_RSP_IDX_W-1:0] i_resolve_entry,
    input logic [                 1:0] i_resolve_kind,
    input logic [ TKV_XL_STATUS_W-1:0] i_resolve_status,
    input logic [   TKV_XL_PAGE_W-1:0] i_resolve_page,
    input logic [   TKV_XL_MSHR_W-1:0] i_resolve_mshr,

    // Broadcast and attach
    input logic                                        i_bcast_valid,
    input logic [    TKV_XL_MSHR_W-1:0]                i_bcast_mshr,
    input logic                                        i_bcast_error,
    input logic [TKV_XL_AXI_DATA_W-1:0]                i_bcast_data,
    input logic [        NUM_PORTS-1:0][RSP_DEPTH-1:0] i_attach,
    input logic [    TKV_XL_MSHR_W-1:0]                i_attach_mshr,

    // Response channels and flags
    output logic [NUM_PORTS-1:0]                      o_lr_valid,
    input  logic [NUM_PORTS-1:0]                      i_lr_ready,
    output logic [NUM_PORTS-1:0][          TAG_W-1:0] o_lr_tag,
    output logic [NUM_PORTS-1:0][TKV_XL_STATUS_W-1:0] o_lr_status,
    output logic [NUM_PORTS-1:0][  TKV_XL_PAGE_W-1:0] o_lr_page,
    output logic [NUM_PORTS-1:0][      RSP_DEPTH-1:0] o_entry_free,
    output logic [NUM_PORTS-1:0]                      o_hs,
    output logic [NUM_PORTS-1:0]                      o_hs_epoch,
    output logic                                      o_pending
);

  xl_take_t    take;
  xl_resolve_t resolve;
  xl_bcast_t   bcast;

  // Writer structures, with every field this unit never reads left at zero
  always_comb begin
    take           = '0;
    take.valid     = i_take_valid;
    take.port      = i_take_port;
    take.entry     = i_take_entry;
    take.tag       = xl_tag_t'(i_take_tag);
    take.half      = i_take_half;
    take.epoch     = i_take_epoch;

    resolve        = '0;
    resolve.valid  = i_resolve_valid;
    resolve.port   = i_resolve_port;
    resolve.entry  = i_resolve_entry;
    resolve.kind   = xl_res_e'(i_resolve_kind);
    resolve.status = xl_status_e'(i_resolve_status);
    resolve.page   = i_resolve_page;
    resolve.mshr   = i_resolve_mshr;

    bcast          = '0;
    bcast.valid    = i_bcast_valid;
    bcast.mshr     = i_bcast_mshr;
    bcast.error    = i_bcast_error;
    bcast.data     = i_bcast_data;
  end

  tkv_xlate_rsp #(
      .NUM_PORTS(NUM_PORTS),
      .TAG_W    (TAG_W),
      .NUM_MSHR (NUM_MSHR),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_rsp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_take       (take),
      .i_resolve    (resolve),
      .i_bcast      (bcast),
      .i_attach     (i_attach),
      .i_attach_mshr(i_attach_mshr),
      .o_lr_valid   (o_lr_valid),
      .i_lr_ready   (i_lr_ready),
      .o_lr_tag     (o_lr_tag),
      .o_lr_status  (o_lr_status),
      .o_lr_page    (o_lr_page),
      .o_entry_free (o_entry_free),
      .o_hs         (o_hs),
      .o_hs_epoch   (o_hs_epoch),
      .o_pending    (o_pending)
  );

endmodule
