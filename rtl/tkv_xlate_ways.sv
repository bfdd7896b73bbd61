// TLB ways of the translation unit, with their valid and pseudo-LRU flops
//
// Every way is a tkv_ram read with the set of the read stage, or two side by
// side when the way word is wider than 64 bits. The valid and pseudo-LRU bits
// are flops, read by the compare stage in its own cycle, so that an ALL clears
// every way at one edge. A fill writes its hint way, else the lowest invalid
// way, else the pseudo-LRU victim, and the last fill is held for a cycle to
// cover a lookup that read its set at the edge of the write.
module tkv_xlate_ways
  import tkv_pkg::TKV_WORD_W;
  import tkv_pkg::word_t;
  import tkv_xlate_pkg::*;
#(
    parameter  int unsigned SEQ_W    = TKV_XL_SEQ_W_DEFAULT,
    parameter  int unsigned BLOCK_W  = TKV_XL_BLOCK_W_DEFAULT,
    parameter  int unsigned TLB_SETS = TKV_XL_TLB_SETS_DEFAULT,
    parameter  int unsigned TLB_WAYS = TKV_XL_TLB_WAYS_DEFAULT,
    parameter  int unsigned GEN_W    = TKV_XL_GEN_W_DEFAULT,
    localparam int unsigned SET_W    = $clog2(TLB_SETS),
    localparam int unsigned PAIR_W   = BLOCK_W - 1,
    localparam int unsigned WAY_W    = $clog2(TLB_WAYS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read stage
    input logic             i_rd_en,
    input logic [SET_W-1:0] i_rd_set,

    // Compare stage
    input  logic     [   SET_W-1:0] i_cmp_set,
    input  logic     [   SEQ_W-1:0] i_cmp_seq,
    input  logic     [  PAIR_W-1:0] i_cmp_pair,
    input  logic     [   GEN_W-1:0] i_cmp_gen,
    input  logic                    i_cmp_half,
    output logic     [TLB_WAYS-1:0] o_match,
    output logic     [TLB_WAYS-1:0] o_current,
    output xl_half_t [TLB_WAYS-1:0] o_half,

    // Valid and pseudo-LRU updates at the end of this cycle
    input logic                i_clear_all,
    input logic                i_clear,
    input logic [   SET_W-1:0] i_clear_set,
    input logic [TLB_WAYS-1:0] i_clear_ways,
    input logic                i_touch,
    input logic [   SET_W-1:0] i_touch_set,
    input logic [   WAY_W-1:0] i_touch_way,

    // Fill, written at the end of this cycle
    // Fields sized for the largest build
    /* verilator lint_off UNUSEDSIGNAL */
    input xl_fill_t i_fill
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned HIGH_W = (PAIR_W > SET_W) ? PAIR_W - SET_W : 0;
  localparam int unsigned WAY_TAG_W = SEQ_W + HIGH_W;
  localparam int unsigned LRU_W = TLB_WAYS - 1;
  localparam int unsigned TREE_W = TKV_XL_TLB_WAYS_MAX - 1;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [WAY_TAG_W-1:0] way_tag_t;
  typedef logic [LRU_W-1:0] lru_t;
  typedef logic [TREE_W-1:0] tree_t;

  // Way word in the RAM
  typedef struct packed {
    way_tag_t         tag;
    logic [GEN_W-1:0] gen;
    xl_half_t         odd;
    xl_half_t         even;
  } way_word_t;

  localparam int unsigned WORD_W = $bits(way_word_t);
  localparam int unsigned RAMS = (WORD_W + TKV_WORD_W - 1) / TKV_WORD_W;

  typedef logic [RAMS*TKV_WORD_W-1:0] line_t;

  // The pair is widened first, because builds with few pair bits shift all of
  // them out.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic way_tag_t tag_of(logic [SEQ_W-1:0] seq, logic [PAIR_W-1:0] pair);
    logic [PAIR_W+SET_W-1:0] high;
    high = {{SET_W{1'b0}}, pair} >> SET_W;
    return (way_tag_t'(seq) << HIGH_W) | way_tag_t'(high);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pseudo-LRU tree
  // Bit 0 names the half of the ways not used last, and with four ways bits 1
  // and 2 name the way not used last in ways 0-1 and 2-3.
  function automatic tree_t lru_use(tree_t bits, way_t way);
    tree_t next;
    next = bits;
    if (TLB_WAYS == 2) begin
      next[0] = !way[0];
    end else begin
      next[0] = !way[WAY_W-1];
      if (way[WAY_W-1]) begin
        next[2] = !way[0];
      end else begin
        next[1] = !way[0];
      end
    end
    return next;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic way_t lru_victim(tree_t bits);
    int unsigned way;
    if (TLB_WAYS == 2) begin
      way = 32'(bits[0]);
    end else begin
      way = bits[0] ? 32'd2 + 32'(bits[2]) : 32'(bits[1]);
    end
    return way_t'(way);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Valid and pseudo-LRU state
  logic      [TLB_SETS-1:0][TLB_WAYS-1:0] valid_r;
  logic      [TLB_SETS-1:0][TLB_WAYS-1:0] valid_nxt;
  lru_t      [TLB_SETS-1:0]               lru_r;
  lru_t      [TLB_SETS-1:0]               lru_nxt;

  // Fill decode
  set_t                                   fill_set;
  way_t                                   fill_way;
  way_word_t                              fill_word;
  logic      [TLB_WAYS-1:0]               fill_set_valid;
  logic                                   fill_free_found;
  way_t                                   fill_free_way;

  always_comb begin
    fill_set = set_t'(xl_set_index(
      xl_seq_t'(i_fill.key.seq[SEQ_W-1:0]),
      xl_pair_index_t'(i_fill.key.pair[PAIR_W-1:0]),
      SEQ_W,
      SET_W
    ));
    fill_set_valid = valid_r[fill_set];

    fill_free_found = 1'b0;
    fill_free_way = '0;
    for (int w = TLB_WAYS - 1; w >= 0; w--) begin
      if (!fill_set_valid[w]) begin
        fill_free_found = 1'b1;
        fill_free_way   = way_t'(w);
      end
    end

    if (i_fill.hint_valid) begin
      fill_way = way_t'(i_fill.hint);
    end else if (fill_free_found) begin
      fill_way = fill_free_way;
    end else begin
      fill_way = lru_victim(tree_t'(lru_r[fill_set]));
    end

    fill_word.tag  = tag_of(i_fill.key.seq[SEQ_W-1:0], i_fill.key.pair[PAIR_W-1:0]);
    fill_word.gen  = i_fill.key.gen[GEN_W-1:0];
    fill_word.odd  = '{mapped: i_fill.data.odd.mapped, page: i_fill.data.odd.page};
    fill_word.even = '{mapped: i_fill.data.even.mapped, page: i_fill.data.even.page};
  end

  // Way RAMs
  way_word_t [TLB_WAYS-1:0] ram_word;
  line_t                    fill_line;

  assign fill_line = line_t'(fill_word);

  for (genvar w = 0; w < TLB_WAYS; w++) begin : g_way
    logic  write;
    line_t read_line;

    assign write = i_fill.valid && (fill_way == way_t'(w));

    for (genvar r = 0; r < RAMS; r++) begin : g_ram
      // Never cleared, because the valid flops guard every word
      /* verilator lint_off UNUSEDSIGNAL */
      logic clearing;
      /* verilator lint_on UNUSEDSIGNAL */

      tkv_ram #(
          .DEPTH(TLB_SETS)
      ) u_ram (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_clear   (1'b0),
          .o_clearing(clearing),
          .i_rd_en   (i_rd_en),
          .i_rd_addr (i_rd_set),
          .o_rd_data (read_line[r*TKV_WORD_W+:TKV_WORD_W]),
          .i_wr_en   (write),
          .i_wr_addr (fill_set),
          .i_wr_data (word_t'(fill_line[r*TKV_WORD_W+:TKV_WORD_W]))
      );
    end

    // Bits above the word in the last RAM
    /* verilator lint_off UNUSEDSIGNAL */
    line_t unused_line;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_line = read_line;
    assign ram_word[w] = way_word_t'(read_line[WORD_W-1:0]);
  end

  // Fill register
  // The macro returns the old word when a fill is written at the edge that
  // latches a read of the same set, so the compare stage takes the held fill
  // for that way in the next cycle.
  logic      held_r;
  set_t      held_set_r;
  way_t      held_way_r;
  way_word_t held_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= i_fill.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fill.valid) begin
      held_set_r  <= fill_set;
      held_way_r  <= fill_way;
      held_word_r <= fill_word;
    end
  end

  // Compare view
  way_word_t [TLB_WAYS-1:0] cmp_word;
  way_tag_t                 cmp_tag;
  logic      [TLB_WAYS-1:0] cmp_valid;

  always_comb begin
    cmp_tag   = tag_of(i_cmp_seq, i_cmp_pair);
    cmp_valid = valid_r[i_cmp_set];
    for (int w = 0; w < TLB_WAYS; w++) begin
      if (held_r && (held_set_r == i_cmp_set) && (held_way_r == way_t'(w))) begin
        cmp_word[w] = held_word_r;
      end else begin
        cmp_word[w] = ram_word[w];
      end
      o_match[w]   = cmp_valid[w] && (cmp_word[w].tag == cmp_tag);
      o_current[w] = (cmp_word[w].gen == i_cmp_gen);
      o_half[w]    = i_cmp_half ? cmp_word[w].odd : cmp_word[w].even;
    end
  end

  // Valid and pseudo-LRU updates
  // The fill is applied after the PAIR clear, so it wins when both reach one
  // way at the same edge. The ALL clear is applied last.
  always_comb begin
    valid_nxt = valid_r;
    if (i_clear) begin
      valid_nxt[i_clear_set] = valid_nxt[i_clear_set] & ~i_clear_ways;
    end
    if (i_fill.valid) begin
      valid_nxt[fill_set][fill_way] = 1'b1;
    end
    if (i_clear_all) begin
      valid_nxt = '0;
    end

    lru_nxt = lru_r;
    if (i_touch) begin
      lru_nxt[i_touch_set] = lru_t'(lru_use(tree_t'(lru_nxt[i_touch_set]), i_touch_way));
    end
    if (i_fill.valid) begin
      lru_nxt[fill_set] = lru_t'(lru_use(tree_t'(lru_nxt[fill_set]), fill_way));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      lru_r   <= '0;
    end else begin
      valid_r <= valid_nxt;
      lru_r   <= lru_nxt;
    end
  end

`ifndef SYNTHESIS
  if (TLB_WAYS != 2 && TLB_WAYS != 4) begin : g_bad_ways
    $error("TLB_WAYS must be 2 or 4");
  end

  if (RAMS > 2) begin : g_bad_word
    $error("a way word needs more than two RAMs");
  end

  // The miss unit drops a fill at the edge of an ALL or a wrapping SEQ
  a_no_fill_at_clear_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill.valid |-> !i_clear_all)
  else $error("fill at the edge that clears every way");

  if (TLB_WAYS < (1 << TKV_XL_WAY_W)) begin : g_hint_check
    a_hint_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fill.valid && i_fill.hint_valid |-> 32'(i_fill.hint) < TLB_WAYS)
    else $error("fill hint beyond TLB_WAYS");
  end

  // One valid way per key
  // We keep a copy of every written tag and generation, so a fill may not
  // leave its key valid in a second way of its set.
  way_word_t [TLB_SETS-1:0][TLB_WAYS-1:0] shadow_r;
  logic                                   fill_twice;

  always_ff @(posedge i_clk) begin
    if (i_fill.valid) begin
      shadow_r[fill_set][fill_way] <= fill_word;
    end
  end

  always_comb begin
    fill_twice = 1'b0;
    for (int w = 0; w < TLB_WAYS; w++) begin
      if (way_t'(w) != fill_way && fill_set_valid[w] && !(i_clear && i_clear_set == fill_set
          && i_clear_ways[w]) && shadow_r[fill_set][w].tag == fill_word.tag
          && shadow_r[fill_set][w].gen == fill_word.gen) begin
        fill_twice = 1'b1;
      end
    end
  end

  a_one_way_per_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill.valid |-> !fill_twice)
  else $error("fill leaves its key valid in two ways");
`endif

endmodule
