// Unit testbench top: the lookup pipeline at the default build
module tb_xlate_lookup
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned NUM_MSHR = TKV_XL_NUM_MSHR_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    input xl_pick_t     i_pick,
    input xl_dir_read_t i_dir,
    input xl_inv_item_t i_item,
    input logic         i_wrap,

    input logic         [NUM_MSHR-1:0] i_mshr_busy,
    input logic         [NUM_MSHR-1:0] i_mshr_stale,
    input xl_mshr_key_t [NUM_MSHR-1:0] i_mshr_key,
    input logic         [NUM_MSHR-1:0] i_mshr_free,
    input logic                        i_unissued,
    input xl_taker_t                   i_taker,
    input xl_bcast_t                   i_bcast,
    input xl_fill_t                    i_fill,

    output xl_resolve_t o_resolve,
    output logic        o_hit,
    output logic        o_miss,
    output logic        o_merge
);

  tkv_xlate_lookup #(
      .NUM_MSHR(NUM_MSHR)
  ) u_lookup (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pick      (i_pick),
      .i_dir       (i_dir),
      .i_item      (i_item),
      .i_wrap      (i_wrap),
      .i_mshr_busy (i_mshr_busy),
      .i_mshr_stale(i_mshr_stale),
      .i_mshr_key  (i_mshr_key),
      .i_mshr_free (i_mshr_free),
      .i_unissued  (i_unissued),
      .i_taker     (i_taker),
      .i_bcast     (i_bcast),
      .i_fill      (i_fill),
      .o_resolve   (o_resolve),
      .o_hit       (o_hit),
      .o_miss      (o_miss),
      .o_merge     (o_merge)
  );

endmodule
