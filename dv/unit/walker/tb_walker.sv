// Harness for the walker unit tests, one level stack per map size
//
// Every port is a packed vector with one field per unit, and word fields are
// WORD_W bits wide, of which each unit uses its own address width.
module tb_walker #(
    parameter  int unsigned UNITS   = 5,
    parameter  int unsigned WORD_W  = 14,
    localparam int unsigned WORD_VW = UNITS * WORD_W
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [  UNITS-1:0] i_clear,
    input  logic [  UNITS-1:0] i_change_valid,
    input  logic [WORD_VW-1:0] i_change_word,
    input  logic [  UNITS-1:0] i_change_nonzero,
    input  logic [  UNITS-1:0] i_start_ok,
    input  logic [  UNITS-1:0] i_take_ok,
    input  logic [  UNITS-1:0] i_drop,
    input  logic [  UNITS-1:0] i_insert_valid,
    input  logic [WORD_VW-1:0] i_insert_word,
    output logic [  UNITS-1:0] o_take,
    output logic [WORD_VW-1:0] o_take_word,
    output logic [  UNITS-1:0] o_idle,
    output logic [  UNITS-1:0] o_busy,
    output logic [  UNITS-1:0] o_set_pending,
    output logic [  UNITS-1:0] o_rd_en,
    output logic [  UNITS-1:0] o_rd_grant
);

  // Units: 4,096 pages at order 9 (one leaf word) and order 3 (8 words, one
  // level), 16,384 pages at order 3 (32 words, a top word of one bit) and
  // order 0 (256 words, two levels), and 2^20 pages at order 0 (16,384 words,
  // three levels)
  localparam int unsigned LEAF_WORDS[5] = '{1, 8, 32, 256, 16384};
  localparam int unsigned LEVELS[5] = '{1, 1, 2, 2, 3};
  localparam int unsigned ADDR_W[5] = '{1, 3, 5, 8, 14};

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    localparam int unsigned AW = ADDR_W[u];

    logic [AW-1:0] take_word;

    tb_walker_unit #(
        .LEAF_WORDS(LEAF_WORDS[u]),
        .LEVELS    (LEVELS[u]),
        .ADDR_W    (AW)
    ) u_unit (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_clear         (i_clear[u]),
        .i_change_valid  (i_change_valid[u]),
        .i_change_word   (i_change_word[u*WORD_W+:AW]),
        .i_change_nonzero(i_change_nonzero[u]),
        .i_start_ok      (i_start_ok[u]),
        .i_take_ok       (i_take_ok[u]),
        .i_drop          (i_drop[u]),
        .i_insert_valid  (i_insert_valid[u]),
        .i_insert_word   (i_insert_word[u*WORD_W+:AW]),
        .o_take          (o_take[u]),
        .o_take_word     (take_word),
        .o_idle          (o_idle[u]),
        .o_busy          (o_busy[u]),
        .o_set_pending   (o_set_pending[u]),
        .o_rd_en         (o_rd_en[u]),
        .o_rd_grant      (o_rd_grant[u])
    );

    assign o_take_word[u*WORD_W+:WORD_W] = WORD_W'(take_word);
  end

  // The upper bits of the narrower word fields are not used
  // verilator lint_off UNUSEDSIGNAL
  logic unused_words;
  assign unused_words = ^{i_change_word, i_insert_word};
  // verilator lint_on UNUSEDSIGNAL

endmodule
