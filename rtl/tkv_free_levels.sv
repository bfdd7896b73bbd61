// Summary levels of one free map
//
// Level L holds one bit per word of level L-1, set while that word is nonzero.
// A leaf word that turns zero or nonzero starts a read-modify-write of its
// level 1 word, and each level passes its own zero and nonzero changes up, one
// level every two cycles. A level of one word is a register of its live bits,
// and the walker reads it at any time. A larger level is a RAM whose port the
// walker gets only when no change reads it.
module tkv_free_levels
  import tkv_pkg::*;
#(
    parameter  int unsigned LEAF_WORDS = 64,
    parameter  int unsigned LEVELS     = 1,
    parameter  int unsigned ADDR_W     = 6,
    localparam int unsigned LEVEL_W    = $clog2(LEVELS + 1)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_clear,
    output logic                o_busy,
    output logic                o_pending,
    output logic                o_set_pending,
    input  logic                i_change_valid,
    input  logic  [ ADDR_W-1:0] i_change_word,
    input  logic                i_change_nonzero,
    input  logic                i_walk_rd_en,
    input  logic  [LEVEL_W-1:0] i_walk_level,
    // Summary word addresses are six bits narrower than leaf word addresses
    // verilator lint_off UNUSEDSIGNAL
    input  logic  [ ADDR_W-1:0] i_walk_addr,
    // verilator lint_on UNUSEDSIGNAL
    output logic                o_walk_grant,
    output word_t               o_walk_rd_data
);

  function automatic int unsigned level_words(int unsigned level);
    int unsigned words;
    words = LEAF_WORDS;
    for (int unsigned i = 0; i < level; i++) begin
      words = (words + TKV_WORD_W - 1) / TKV_WORD_W;
    end
    return words;
  endfunction

  // Child indices carry at least a full bit index, even in maps of one word
  typedef logic [ADDR_W+TKV_WORD_BITS_W-1:0] addr_t;

  // Change pipeline, index L-1 for level L
  logic  [LEVELS-1:0] rd_valid_r;
  addr_t [LEVELS-1:0] rd_child_r;
  logic  [LEVELS-1:0] rd_nonzero_r;
  logic  [LEVELS-1:0] wr_valid_r;
  addr_t [LEVELS-1:0] wr_child_r;
  logic  [LEVELS-1:0] wr_nonzero_r;

  logic  [LEVELS-1:0] up_valid;
  addr_t [LEVELS-1:0] up_child;
  logic  [LEVELS-1:0] up_nonzero;

  logic  [LEVELS-1:0] ram_busy;
  logic  [LEVELS-1:0] ram_empty;
  word_t [LEVELS-1:0] ram_rd_data;
  logic  [LEVELS-1:0] walk_here;
  logic  [LEVELS-1:0] walk_here_r;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned WORDS = level_words(l + 1);
    localparam int unsigned CHILDREN = level_words(l);
    localparam int unsigned RAM_AW = (WORDS > 1) ? $clog2(WORDS) : 1;

    word_t wr_data;
    addr_t write_word;

    assign write_word = wr_child_r[l] >> TKV_WORD_BITS_W;

    // Write half of the read-modify-write
    always_comb begin
      word_t bit_mask;
      bit_mask = word_t'(1) << wr_child_r[l][TKV_WORD_BITS_W-1:0];
      wr_data = wr_nonzero_r[l] ? (ram_rd_data[l] | bit_mask) : (ram_rd_data[l] & ~bit_mask);
      up_valid[l] = wr_valid_r[l] && ((|ram_rd_data[l]) != (|wr_data));
      up_child[l] = write_word;
      up_nonzero[l] = |wr_data;
    end

    if (WORDS == 1) begin : g_register
      localparam int unsigned LIVE_W = (CHILDREN < TKV_WORD_W) ? CHILDREN : TKV_WORD_W;

      logic [LIVE_W-1:0] word_r;

      assign walk_here[l] = i_walk_rd_en && (i_walk_level == LEVEL_W'(l + 1));
      assign ram_busy[l] = 1'b0;
      assign ram_empty[l] = 1'b1;
      assign ram_rd_data[l] = word_t'(word_r);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_clear) begin
          word_r <= '0;
        end else if (wr_valid_r[l]) begin
          word_r <= wr_data[LIVE_W-1:0];
        end
      end

      // Only the bit index of a change matters in a single word
      // verilator lint_off UNUSEDSIGNAL
      logic unused_child;
      assign unused_child = |write_word;
      // verilator lint_on UNUSEDSIGNAL
    end else begin : g_ram
      logic              rd_en;
      logic [RAM_AW-1:0] rd_addr;
      logic              wr_en;
      logic [RAM_AW-1:0] wr_addr;

      assign walk_here[l] = i_walk_rd_en && (i_walk_level == LEVEL_W'(l + 1)) && !rd_valid_r[l];

      always_comb begin
        rd_en   = (rd_valid_r[l] || walk_here[l]) && !i_clear;
        rd_addr = rd_valid_r[l] ? RAM_AW'(rd_child_r[l] >> TKV_WORD_BITS_W) : RAM_AW'(i_walk_addr);
        wr_en   = wr_valid_r[l] && !i_clear;
        wr_addr = RAM_AW'(write_word);
      end

      tkv_bank_ram #(
          .DEPTH   (WORDS),
          .WR_PORTS(1)
      ) u_ram (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_clear  (i_clear),
          .o_busy   (ram_busy[l]),
          .o_empty  (ram_empty[l]),
          .i_rd_en  (rd_en),
          .i_rd_addr(rd_addr),
          .o_rd_data(ram_rd_data[l]),
          .i_wr_en  (wr_en),
          .i_wr_addr(wr_addr),
          .i_wr_data(wr_data)
      );
    end
  end

  // Stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rd_valid_r  <= '0;
      wr_valid_r  <= '0;
      walk_here_r <= '0;
    end else begin
      rd_valid_r[0] <= i_change_valid;
      for (int l = 1; l < LEVELS; l++) begin
        rd_valid_r[l] <= up_valid[l-1];
      end
      wr_valid_r  <= rd_valid_r;
      walk_here_r <= walk_here;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_child_r[0]   <= addr_t'(i_change_word);
    rd_nonzero_r[0] <= i_change_nonzero;
    for (int l = 1; l < LEVELS; l++) begin
      rd_child_r[l]   <= up_child[l-1];
      rd_nonzero_r[l] <= up_nonzero[l-1];
    end
    wr_child_r   <= rd_child_r;
    wr_nonzero_r <= rd_nonzero_r;
  end

  // Walker read port
  always_comb begin
    o_walk_grant   = |walk_here;
    o_walk_rd_data = '0;
    for (int l = 0; l < LEVELS; l++) begin
      if (walk_here_r[l]) begin
        o_walk_rd_data = ram_rd_data[l];
      end
    end
  end

  assign o_busy        = |ram_busy;
  assign o_pending     = (|rd_valid_r) || (|wr_valid_r) || !(&ram_empty);
  assign o_set_pending = (|(rd_valid_r & rd_nonzero_r)) || (|(wr_valid_r & wr_nonzero_r));

`ifndef SYNTHESIS
  a_walk_level_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_rd_en |-> (i_walk_level != '0))
  else $error("walker read of level 0 in the summaries");

  if ((1 << LEVEL_W) - 1 > LEVELS) begin : g_level_range
    a_walk_level_high :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_walk_rd_en |-> (i_walk_level <= LEVEL_W'(LEVELS)))
    else $error("walker read above the top summary level");
  end

  a_top_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid_r[LEVELS-1] |-> (write_top_word() == '0))
  else $error("change above the top summary word");

  function automatic addr_t write_top_word();
    return wr_child_r[LEVELS-1] >> TKV_WORD_BITS_W;
  endfunction
`endif

endmodule
