// Summary levels and refill walker of one map, with a shadow of the leaf words
module tb_walker_unit
  import tkv_pkg::*;
#(
    parameter  int unsigned LEAF_WORDS = 64,
    parameter  int unsigned LEVELS     = 1,
    parameter  int unsigned ADDR_W     = 6,
    localparam int unsigned LEVEL_W    = $clog2(LEVELS + 1)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic              i_change_valid,
    input  logic [ADDR_W-1:0] i_change_word,
    input  logic              i_change_nonzero,
    input  logic              i_start_ok,
    input  logic              i_take_ok,
    input  logic              i_drop,
    input  logic              i_insert_valid,
    input  logic [ADDR_W-1:0] i_insert_word,
    output logic              o_take,
    output logic [ADDR_W-1:0] o_take_word,
    output logic              o_idle,
    output logic              o_busy,
    output logic              o_set_pending,
    output logic              o_rd_en,
    output logic              o_rd_grant
);

  logic                clearing_r;
  logic                quiet;
  logic                levels_busy;
  logic                levels_pending;
  logic  [LEVEL_W-1:0] rd_level;
  logic  [ ADDR_W-1:0] rd_addr;
  word_t               rd_data;

  // Clear handshake as in the free map
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r <= 1'b0;
    end else begin
      clearing_r <= i_clear || (clearing_r && levels_busy);
    end
  end

  assign quiet  = !i_clear && !clearing_r && i_rst_n;
  assign o_busy = clearing_r || levels_busy;

  tkv_free_levels #(
      .LEAF_WORDS(LEAF_WORDS),
      .LEVELS    (LEVELS),
      .ADDR_W    (ADDR_W)
  ) u_levels (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .o_busy          (levels_busy),
      .o_pending       (levels_pending),
      .o_set_pending   (o_set_pending),
      .i_change_valid  (i_change_valid && quiet),
      .i_change_word   (i_change_word),
      .i_change_nonzero(i_change_nonzero),
      .i_walk_rd_en    (o_rd_en),
      .i_walk_level    (rd_level),
      .i_walk_addr     (rd_addr),
      .o_walk_grant    (o_rd_grant),
      .o_walk_rd_data  (rd_data)
  );

  tkv_refill_walker #(
      .LEVELS(LEVELS),
      .ADDR_W(ADDR_W)
  ) u_walker (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_quiet       (quiet),
      .i_start_ok    (i_start_ok),
      .i_take_ok     (i_take_ok && quiet),
      .i_drop        (i_drop),
      .i_insert_valid(i_insert_valid && quiet),
      .i_insert_word (i_insert_word),
      .o_rd_en       (o_rd_en),
      .o_rd_level    (rd_level),
      .o_rd_addr     (rd_addr),
      .i_rd_grant    (o_rd_grant),
      .i_rd_data     (rd_data),
      .o_take        (o_take),
      .o_take_word   (o_take_word),
      .o_idle        (o_idle)
  );

  // Leaf shadow
  // A word is live while its last change said nonzero. The word taken in the
  // previous cycle is loaded in this one, so it no longer counts as live.
  logic [LEAF_WORDS-1:0] leaf_live_r;
  logic                  take_r;
  logic [    ADDR_W-1:0] take_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      // The 2^20-page shadow is 16,384 bits wide
      // verilator lint_off WIDTHCONCAT
      leaf_live_r <= '0;
      // verilator lint_on WIDTHCONCAT
      take_r <= 1'b0;
    end else begin
      if (i_change_valid && quiet) begin
        leaf_live_r[i_change_word] <= i_change_nonzero;
      end
      take_r <= o_take;
    end
    take_word_r <= o_take_word;
  end

  logic live_below;

  always_comb begin
    logic [LEAF_WORDS-1:0] live;
    live = leaf_live_r;
    if (i_change_valid && quiet) begin
      live[i_change_word] = i_change_nonzero;
    end
    if (take_r) begin
      live[take_word_r] = 1'b0;
    end
    live_below = 1'b0;
    for (int w = 0; w < LEAF_WORDS; w++) begin
      if (live[w] && (w < int'(o_take_word))) begin
        live_below = 1'b1;
      end
    end
  end

  a_take_lowest_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> !live_below)
  else $error("take of leaf word %0d above a live leaf word", o_take_word);

  // The pending flag only covers changes that are still moving up
  // verilator lint_off UNUSEDSIGNAL
  logic unused_pending;
  assign unused_pending = levels_pending;
  // verilator lint_on UNUSEDSIGNAL

endmodule
