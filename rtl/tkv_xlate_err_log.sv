// Error log of the translation unit's R beats
//
// A ring of LOG_DEPTH records that takes at most one record per cycle and
// gives up its oldest record on a pop. A pop in the same cycle makes room for
// the arriving record first. A record that finds no room is dropped and
// counted in a saturating counter, and a drop at the edge of a clear is
// counted after the clear.
module tkv_xlate_err_log
  import tkv_xlate_pkg::*;
#(
    parameter  int unsigned LOG_DEPTH = TKV_XL_ERR_LOG_DEPTH,
    parameter  int unsigned DROP_W    = TKV_XL_ERR_DROPPED_W,
    localparam int unsigned LEVEL_W   = $clog2(LOG_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_valid,
    input xl_err_rec_t i_rec,

    input  logic                      i_pop,
    input  logic                      i_clear_dropped,
    output xl_err_rec_t               o_head,
    output logic        [LEVEL_W-1:0] o_level,
    output logic        [ DROP_W-1:0] o_dropped,
    output logic                      o_drop
);

  localparam int unsigned PTR_W = $clog2(LOG_DEPTH);
  localparam logic [DROP_W-1:0] DROP_MAX = '1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [LEVEL_W-1:0] level_t;

  xl_err_rec_t [LOG_DEPTH-1:0] mem_r;
  ptr_t                        rd_ptr_r;
  ptr_t                        wr_ptr_r;
  level_t                      level_r;
  logic        [   DROP_W-1:0] dropped_r;

  logic                        pop_take;
  logic                        full_after_pop;
  logic                        keep;
  logic                        drop;
  logic        [   DROP_W-1:0] dropped_base;
  logic        [   DROP_W-1:0] dropped_nxt;

  // Room and drops
  assign pop_take       = i_pop && (level_r != '0);
  assign full_after_pop = (level_r == level_t'(LOG_DEPTH)) && !pop_take;
  assign keep           = i_valid && !full_after_pop;
  assign drop           = i_valid && full_after_pop;

  always_comb begin
    dropped_base = i_clear_dropped ? '0 : dropped_r;
    dropped_nxt  = dropped_base;
    if (drop && (dropped_base != DROP_MAX)) begin
      dropped_nxt = dropped_base + 1'b1;
    end
  end

  // Pointers and level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r  <= '0;
      wr_ptr_r  <= '0;
      level_r   <= '0;
      dropped_r <= '0;
    end else begin
      rd_ptr_r  <= rd_ptr_r + ptr_t'(pop_take);
      wr_ptr_r  <= wr_ptr_r + ptr_t'(keep);
      level_r   <= level_r + level_t'(keep) - level_t'(pop_take);
      dropped_r <= dropped_nxt;
    end
  end

  // Record storage
  always_ff @(posedge i_clk) begin
    if (keep) begin
      mem_r[wr_ptr_r] <= i_rec;
    end
  end

  // The storage is not reset, so the head reads as zero while the log is empty.
  assign o_head    = (level_r != '0) ? mem_r[rd_ptr_r] : '0;
  assign o_level   = level_r;
  assign o_dropped = dropped_r;
  assign o_drop    = drop;

`ifndef SYNTHESIS
  if ((1 << PTR_W) != LOG_DEPTH) begin : g_bad_depth
    $error("LOG_DEPTH must be a power of two");
  end

  a_level_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= level_t'(LOG_DEPTH))
  else $error("error log level beyond its depth");

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_r == rd_ptr_r + ptr_t'(level_r))
  else $error("error log pointers out of step with the level");

  a_drop_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |=> level_r == level_t'(LOG_DEPTH))
  else $error("error log dropped a record while it had room");

  a_dropped_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dropped_r == DROP_MAX) && !i_clear_dropped |=> dropped_r == DROP_MAX)
  else $error("dropped count wrapped");
`endif

endmodule
