// Error log of rejected requests
//
// A ring of LOG_DEPTH records that takes up to two records per cycle, the
// engine's check error ahead of the front end's decode error, and gives up its
// oldest record on a pop. A pop in the same cycle makes room first. Records
// that find no room are dropped and counted in a saturating counter.
module tkv_err_log
  import tkv_pkg::*;
#(
    parameter  int unsigned LOG_DEPTH = 8,
    parameter  int unsigned DROP_W    = 8,
    localparam int unsigned LEVEL_W   = $clog2(LOG_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input err_rec_t i_check_err,
    input err_rec_t i_decode_err,

    input  logic                   i_pop,
    input  logic                   i_clear_dropped,
    output err_rec_t               o_head,
    output logic     [LEVEL_W-1:0] o_level,
    output logic     [ DROP_W-1:0] o_dropped,
    output logic                   o_logged,
    output logic                   o_dropped_event
);

  localparam int unsigned PTR_W = $clog2(LOG_DEPTH);
  localparam logic [DROP_W-1:0] DROP_MAX = '1;

  typedef logic [PTR_W-1:0] ptr_t;

  err_rec_t [LOG_DEPTH-1:0] mem_r;
  ptr_t                     rd_ptr_r;
  ptr_t                     wr_ptr_r;
  logic     [  LEVEL_W-1:0] level_r;
  logic     [   DROP_W-1:0] dropped_r;

  // Arrival
  err_rec_t                 first;
  err_rec_t                 second;
  logic     [          1:0] arrive_n;
  logic                     pop_take;
  logic     [  LEVEL_W-1:0] room;
  logic                     keep_first;
  logic                     keep_second;
  logic     [          1:0] keep_n;
  logic     [          1:0] drop_n;
  logic     [     DROP_W:0] dropped_sum;
  logic     [   DROP_W-1:0] dropped_nxt;

  // Arrival order
  always_comb begin
    first  = i_check_err.valid ? i_check_err : i_decode_err;
    second = '0;
    if (i_check_err.valid && i_decode_err.valid) second = i_decode_err;
  end

  assign arrive_n    = 2'(i_check_err.valid) + 2'(i_decode_err.valid);

  // Room and drops
  assign pop_take    = i_pop && (level_r != '0);
  assign room        = LEVEL_W'(LOG_DEPTH) - level_r + LEVEL_W'(pop_take);
  assign keep_first  = first.valid && (room != '0);
  assign keep_second = second.valid && (room > LEVEL_W'(1));
  assign keep_n      = 2'(keep_first) + 2'(keep_second);
  assign drop_n      = arrive_n - keep_n;

  // A clear in the same cycle as a drop still counts the drop.
  always_comb begin
    dropped_sum = (i_clear_dropped ? '0 : {1'b0, dropped_r}) + (DROP_W + 1)'(drop_n);
    dropped_nxt = dropped_sum[DROP_W] ? DROP_MAX : dropped_sum[DROP_W-1:0];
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
      wr_ptr_r  <= wr_ptr_r + ptr_t'(keep_n);
      level_r   <= level_r + LEVEL_W'(keep_n) - LEVEL_W'(pop_take);
      dropped_r <= dropped_nxt;
    end
  end

  // Record storage
  always_ff @(posedge i_clk) begin
    if (keep_first) mem_r[wr_ptr_r] <= first;
    if (keep_second) mem_r[wr_ptr_r+ptr_t'(1)] <= second;
  end

  // The storage is not reset, so the head is masked while the log is empty.
  assign o_head          = (level_r != '0) ? mem_r[rd_ptr_r] : '0;
  assign o_level         = level_r;
  assign o_dropped       = dropped_r;
  assign o_logged        = keep_first;
  assign o_dropped_event = (drop_n != '0);

`ifndef SYNTHESIS
  if ((1 << PTR_W) != LOG_DEPTH) begin : g_bad_depth
    $error("LOG_DEPTH must be a power of two");
  end

  a_level_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(LOG_DEPTH));

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_r == rd_ptr_r + ptr_t'(level_r));

  a_drop_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   drop_n != '0 |-> level_r + LEVEL_W'(keep_n) - LEVEL_W'(pop_take) ==
                   LEVEL_W'(LOG_DEPTH));

  a_second_needs_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep_second |-> keep_first);

  a_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (level_r != '0) |-> o_head.valid);
`endif

endmodule
