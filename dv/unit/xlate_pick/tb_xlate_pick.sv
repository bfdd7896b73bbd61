// Unit testbench top: the port front end and the invalidation control, wired as in the top level
module tb_xlate_pick
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 3,
    parameter int unsigned TAG_W = 5,
    parameter int unsigned SEQ_W = 5,
    parameter int unsigned BLOCK_W = 9,
    parameter int unsigned TLB_SETS = 16,
    parameter int unsigned RSP_DEPTH = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookup channels
    input  logic [        NUM_PORTS-1:0] i_lk_valid,
    output logic [        NUM_PORTS-1:0] o_lk_ready,
    input  logic [  NUM_PORTS*TAG_W-1:0] i_lk_tag,
    input  logic [  NUM_PORTS*SEQ_W-1:0] i_lk_seq,
    input  logic [NUM_PORTS*BLOCK_W-1:0] i_lk_block,

    input logic                           i_enable,
    input logic [NUM_PORTS*RSP_DEPTH-1:0] i_entry_free,
    input logic [          NUM_PORTS-1:0] i_hs,
    input logic [          NUM_PORTS-1:0] i_hs_epoch,

    // Invalidation channel
    input  logic               i_inv_valid,
    output logic               o_inv_ready,
    input  logic [        1:0] i_inv_kind,
    input  logic [  SEQ_W-1:0] i_inv_seq,
    input  logic [BLOCK_W-1:0] i_inv_block,
    output logic               o_inv_done,

    // Commands
    input logic                             i_cmd_setup,
    input logic                             i_cmd_valid,
    input logic [                      1:0] i_cmd_op,
    input logic [                      1:0] i_cmd_kind,
    input logic [     TKV_XL_SEQ_W_MAX-1:0] i_cmd_seq,
    input logic [   TKV_XL_BLOCK_W_MAX-1:0] i_cmd_block,
    input logic [$bits(xl_dir_write_t)-1:0] i_cmd_write,

    // Take, pick and item, field by field
    output logic                             o_take_valid,
    output logic [        TKV_XL_PORT_W-1:0] o_take_port,
    output logic [     TKV_XL_RSP_IDX_W-1:0] o_take_entry,
    output logic [     TKV_XL_TAG_W_MAX-1:0] o_take_tag,
    output logic                             o_take_half,
    output logic                             o_take_epoch,
    output logic                             o_pick_valid,
    output logic [                      2:0] o_pick_item,
    output logic [        TKV_XL_PORT_W-1:0] o_pick_port,
    output logic [     TKV_XL_RSP_IDX_W-1:0] o_pick_entry,
    output logic [     TKV_XL_SEQ_W_MAX-1:0] o_pick_seq,
    output logic [   TKV_XL_BLOCK_W_MAX-1:0] o_pick_block,
    output logic [     TKV_XL_SET_W_MAX-1:0] o_pick_set,
    output logic                             o_empty,
    output logic                             o_item_valid,
    output logic [                      2:0] o_item_item,
    output logic [     TKV_XL_SEQ_W_MAX-1:0] o_item_seq,
    output logic [   TKV_XL_BLOCK_W_MAX-1:0] o_item_block,
    output logic [$bits(xl_dir_write_t)-1:0] o_write,
    output logic                             o_epoch,
    output logic                             o_busy,
    output logic                             o_cmd_done
);

  xl_inv_item_t item;
  xl_take_t     take;
  xl_pick_t     pick;
  logic         epoch;

  tkv_xlate_front #(
      .NUM_PORTS(NUM_PORTS),
      .TAG_W    (TAG_W),
      .SEQ_W    (SEQ_W),
      .BLOCK_W  (BLOCK_W),
      .TLB_SETS (TLB_SETS),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_front (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lk_valid  (i_lk_valid),
      .o_lk_ready  (o_lk_ready),
      .i_lk_tag    (i_lk_tag),
      .i_lk_seq    (i_lk_seq),
      .i_lk_block  (i_lk_block),
      .i_enable    (i_enable),
      .i_item      (item),
      .i_epoch     (epoch),
      .i_entry_free(i_entry_free),
      .o_take      (take),
      .o_pick      (pick),
      .o_empty     (o_empty)
  );

  tkv_xlate_inval #(
      .NUM_PORTS(NUM_PORTS),
      .SEQ_W    (SEQ_W),
      .BLOCK_W  (BLOCK_W),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_inval (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_inv_valid(i_inv_valid),
      .o_inv_ready(o_inv_ready),
      .i_inv_kind (i_inv_kind),
      .i_inv_seq  (i_inv_seq),
      .i_inv_block(i_inv_block),
      .o_inv_done (o_inv_done),
      .i_cmd_setup(i_cmd_setup),
      .i_cmd_valid(i_cmd_valid),
      .i_cmd_op   (xl_cmd_op_e'(i_cmd_op)),
      .i_cmd_kind (xl_inv_kind_e'(i_cmd_kind)),
      .i_cmd_seq  (i_cmd_seq),
      .i_cmd_block(i_cmd_block),
      .i_cmd_write(i_cmd_write),
      .i_take     (take),
      .i_hs       (i_hs),
      .i_hs_epoch (i_hs_epoch),
      .o_item     (item),
      .o_write    (o_write),
      .o_epoch    (epoch),
      .o_busy     (o_busy),
      .o_cmd_done (o_cmd_done)
  );

  assign o_take_valid = take.valid;
  assign o_take_port  = take.port;
  assign o_take_entry = take.entry;
  assign o_take_tag   = take.tag;
  assign o_take_half  = take.half;
  assign o_take_epoch = take.epoch;
  assign o_pick_valid = pick.valid;
  assign o_pick_item  = pick.item;
  assign o_pick_port  = pick.port;
  assign o_pick_entry = pick.entry;
  assign o_pick_seq   = pick.seq;
  assign o_pick_block = pick.block;
  assign o_pick_set   = pick.set;
  assign o_item_valid = item.valid;
  assign o_item_item  = item.item;
  assign o_item_seq   = item.seq;
  assign o_item_block = item.block;
  assign o_epoch      = epoch;

endmodule
