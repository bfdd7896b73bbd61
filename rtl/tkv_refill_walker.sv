// Refill walker of one free map
//
// The walker holds one word per summary level and works on the lowest level
// that still has a set bit. At level 1 it takes the leaf word of the lowest
// bit, and above that it reads the child word of the lowest bit, so leaf words
// are taken in address order. A take that uses the last bit of the level-1
// word reads the next level-1 word in the same cycle. A held word can show a
// bit over a word that has emptied since, and the walker then reads or takes
// a zero word and goes on.
module tkv_refill_walker
  import tkv_pkg::*;
#(
    parameter  int unsigned LEVELS  = 1,
    parameter  int unsigned ADDR_W  = 6,
    localparam int unsigned LEVEL_W = $clog2(LEVELS + 1)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_quiet,
    input  logic                i_start_ok,
    input  logic                i_take_ok,
    input  logic                i_drop,
    input  logic                i_insert_valid,
    input  logic  [ ADDR_W-1:0] i_insert_word,
    output logic                o_rd_en,
    output logic  [LEVEL_W-1:0] o_rd_level,
    output logic  [ ADDR_W-1:0] o_rd_addr,
    input  logic                i_rd_grant,
    input  word_t               i_rd_data,
    output logic                o_take,
    output logic  [ ADDR_W-1:0] o_take_word,
    output logic                o_idle
);

  typedef logic [ADDR_W-1:0] waddr_t;
  typedef logic [TKV_WORD_BITS_W-1:0] wbit_t;
  typedef logic [LEVEL_W-1:0] level_t;

  typedef enum logic {
    W_IDLE,
    W_RUN
  } walk_e;

  // Bits that can be set in the word held at a level. The top word of a
  // small map has fewer than 64 children, and the rest of it is left out.
  function automatic word_t level_mask(int level);
    int child_w;
    child_w = int'(ADDR_W) - int'(TKV_WORD_BITS_W) * level;
    if (child_w >= int'(TKV_WORD_BITS_W)) begin
      return '1;
    end
    if (child_w <= 0) begin
      return word_t'(1);
    end
    return word_t'((65'(1) << (1 << child_w)) - 1);
  endfunction

  // Address bits of the word held at a level
  function automatic waddr_t address_mask(int level);
    int word_w;
    word_w = int'(ADDR_W) - int'(TKV_WORD_BITS_W) * (level + 1);
    if (word_w <= 0) begin
      return '0;
    end
    return waddr_t'((65'(1) << word_w) - 1);
  endfunction

  // Index of the lowest set bit, by a tree of pairs
  function automatic wbit_t lowest_bit(word_t data);
    logic  [TKV_WORD_W-1:0] found;
    wbit_t                  position[TKV_WORD_W];
    found = data;
    for (int i = 0; i < TKV_WORD_W; i++) begin
      position[i] = '0;
    end
    for (int s = 0; s < TKV_WORD_BITS_W; s++) begin
      for (int i = 0; i < (TKV_WORD_W >> (s + 1)); i++) begin
        position[i] = found[2*i] ? position[2*i] : (position[2*i+1] | (wbit_t'(1) << s));
        found[i] = found[2*i] | found[2*i+1];
      end
    end
    return position[0];
  endfunction

  // The word without its lowest set bit, from a prefix OR of the bits below
  function automatic word_t without_lowest(word_t data);
    word_t below;
    below = data << 1;
    for (int s = 0; s < TKV_WORD_BITS_W; s++) begin
      below = below | (below << (1 << s));
    end
    return data & below;
  endfunction

  walk_e               walk_r;
  walk_e               walk_nxt;
  logic                rd_pending_r;
  logic                rd_pending_nxt;
  level_t              rd_level_r;
  level_t              rd_level_nxt;
  logic   [LEVELS-1:0] level_valid_r;
  logic   [LEVELS-1:0] level_valid_nxt;
  word_t  [LEVELS-1:0] level_bits_r;
  word_t  [LEVELS-1:0] level_bits_nxt;
  waddr_t [LEVELS-1:0] level_addr_r;
  waddr_t [LEVELS-1:0] level_addr_nxt;
  logic                low_valid_r;
  logic                low_valid_nxt;
  waddr_t              low_word_r;
  waddr_t              low_word_nxt;

  // Held words and their lowest bits
  logic   [LEVELS-1:0] arriving;
  word_t  [LEVELS-1:0] level_bits;
  logic   [LEVELS-1:0] level_live;
  word_t  [LEVELS-1:0] level_rest;
  waddr_t [LEVELS-1:0] level_child;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam word_t BIT_MASK = level_mask(l);

    assign arriving[l] = rd_pending_r && (rd_level_r == level_t'(l));
    assign level_bits[l] = (arriving[l] ? i_rd_data : level_bits_r[l]) & BIT_MASK;
    assign level_live[l] = (level_valid_r[l] || arriving[l]) && (level_bits[l] != '0);
    assign level_rest[l] = without_lowest(level_bits[l]);
    assign level_child[l] = waddr_t'({level_addr_r[l], lowest_bit(level_bits[l])});
  end

  // Lowest level with work
  logic   work_found;
  level_t work_level;
  waddr_t work_child;

  always_comb begin
    work_found = |level_live;
    work_level = '0;
    for (int l = LEVELS - 1; l >= 0; l--) begin
      if (level_live[l]) begin
        work_level = level_t'(l);
      end
    end
    work_child = level_child[0];
    for (int l = 1; l < LEVELS; l++) begin
      if (work_level == level_t'(l)) begin
        work_child = level_child[l];
      end
    end
  end

  // Take decision
  // A bitmap insert below the candidate that the held words may not show
  // would put blocks out of order, so the walker drops its words and starts
  // again from the top instead. The compare is split at the held level-1
  // word, so only six bits of it wait for the lowest-bit search.
  function automatic waddr_t parent_of(waddr_t word);
    return waddr_t'({{TKV_WORD_BITS_W{1'b0}}, word} >> TKV_WORD_BITS_W);
  endfunction

  function automatic logic below_candidate(waddr_t word);
    waddr_t word_high;
    word_high = parent_of(word);
    return (word_high < level_addr_r[0])
        || ((word_high == level_addr_r[0]) && (wbit_t'(word) < wbit_t'(level_child[0])));
  endfunction

  logic   take_abort;
  logic   stream;
  waddr_t stream_child;

  always_comb begin
    take_abort = (low_valid_r && below_candidate(low_word_r)) ||
        (i_insert_valid && below_candidate(i_insert_word));
    o_take = (walk_r == W_RUN) && level_live[0] && !take_abort && i_take_ok && !i_drop;
    o_take_word = level_child[0];
  end

  if (LEVELS > 1) begin : g_stream
    assign stream = o_take && (level_rest[0] == '0) && level_live[1];
    assign stream_child = level_child[1];
  end else begin : g_no_stream
    assign stream = 1'b0;
    assign stream_child = '0;
  end

  // Read requests
  logic start_read;
  logic descend_read;
  logic granted;

  always_comb begin
    start_read = (walk_r == W_IDLE) && i_quiet && i_start_ok;
    descend_read = (walk_r == W_RUN) && work_found && !level_live[0] && !i_drop && i_quiet;
    o_rd_en = start_read || descend_read || (stream && i_quiet);
    o_rd_level = work_level;
    o_rd_addr = work_child;
    if (start_read) begin
      o_rd_level = level_t'(LEVELS);
      o_rd_addr  = '0;
    end else if (stream) begin
      o_rd_level = level_t'(1);
      o_rd_addr  = stream_child;
    end
  end

  assign granted = o_rd_en && i_rd_grant;

  // Next state
  always_comb begin
    walk_nxt = walk_r;
    unique case (walk_r)
      W_IDLE: begin
        if (start_read && i_rd_grant) begin
          walk_nxt = W_RUN;
        end
      end
      W_RUN: begin
        if (!work_found || i_drop || (level_live[0] && take_abort)) begin
          walk_nxt = W_IDLE;
        end
      end
      default: walk_nxt = W_IDLE;
    endcase
    if (!i_quiet) begin
      walk_nxt = W_IDLE;
    end

    rd_pending_nxt = granted && i_quiet;
    rd_level_nxt   = o_rd_level - 1'b1;

    // A granted read uses up the lowest bit of the word it came from and
    // empties the word below until its data returns.
    for (int l = 0; l < LEVELS; l++) begin
      level_bits_nxt[l]  = level_bits[l];
      level_valid_nxt[l] = (level_valid_r[l] || arriving[l]) && !(granted && start_read);
      level_addr_nxt[l]  = level_addr_r[l];
      if (granted && !start_read && (o_rd_level == level_t'(l + 1))) begin
        level_valid_nxt[l] = 1'b0;
        level_addr_nxt[l]  = o_rd_addr;
      end
      if ((l == 0) ? o_take : (granted && !start_read && (o_rd_level == level_t'(l)))) begin
        level_bits_nxt[l] = level_rest[l];
      end
    end

    // Bitmap inserts since the top word was read
    low_valid_nxt = low_valid_r && !(granted && start_read);
    low_word_nxt  = low_word_r;
    if (((walk_r != W_IDLE) || (walk_nxt != W_IDLE)) && i_insert_valid) begin
      if (!low_valid_nxt || (i_insert_word < low_word_nxt)) begin
        low_valid_nxt = 1'b1;
        low_word_nxt  = i_insert_word;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= W_IDLE;
      rd_pending_r <= 1'b0;
      level_valid_r <= '0;
      low_valid_r <= 1'b0;
    end else begin
      walk_r <= walk_nxt;
      rd_pending_r <= rd_pending_nxt;
      level_valid_r <= i_quiet ? level_valid_nxt : '0;
      low_valid_r <= low_valid_nxt && i_quiet;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_level_r <= rd_level_nxt;
    low_word_r <= low_word_nxt;
    for (int l = 0; l < LEVELS; l++) begin
      level_bits_r[l] <= level_bits_nxt[l] & level_mask(l);
      level_addr_r[l] <= level_addr_nxt[l] & address_mask(l);
    end
  end

  assign o_idle = (walk_r == W_IDLE);

`ifndef SYNTHESIS
  a_take_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> (walk_r == W_RUN))
  else $error("walker take outside a run");

  a_take_above_inserts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_take |-> !(low_valid_r && (low_word_r < o_take_word)))
  else $error("walker take above a newer bitmap insert");

  a_take_above_new_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_take |-> !(i_insert_valid && (i_insert_word < o_take_word)))
  else $error("walker take above a bitmap insert of the same cycle");

  a_pending_read_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pending_r |-> (walk_r == W_RUN))
  else $error("summary data returned to an idle walker");

  a_read_level_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> (o_rd_level != '0))
  else $error("walker read of the leaf level as a summary");

  if ((1 << LEVEL_W) - 1 > LEVELS) begin : g_level_range
    a_read_level_high :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rd_en |-> (o_rd_level <= level_t'(LEVELS)))
    else $error("walker read above the top summary level");
  end

  a_stream_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_en && o_take) |-> (o_rd_level == level_t'(1)))
  else $error("read beside a take above level 1");

  // Takes and reads at each level ascend within a run
  logic              took_r;
  waddr_t            last_take_r;
  logic   [LEVELS:0] read_seen_r;
  waddr_t [LEVELS:0] last_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (walk_r == W_IDLE)) begin
      took_r <= 1'b0;
      read_seen_r <= '0;
    end else begin
      if (o_take) begin
        took_r <= 1'b1;
        last_take_r <= o_take_word;
      end
      if (o_rd_en && i_rd_grant) begin
        read_seen_r[o_rd_level] <= 1'b1;
        last_read_r[o_rd_level] <= o_rd_addr;
      end
    end
  end

  a_takes_ascend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_take && took_r) |-> (o_take_word > last_take_r))
  else $error("take of word %0d after word %0d in one run", o_take_word, last_take_r);

  a_reads_ascend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_en && i_rd_grant && (walk_r == W_RUN) && read_seen_r[o_rd_level])
      |-> (o_rd_addr > last_read_r[o_rd_level]))
  else
    $error(
        "read of level %0d word %0d after word %0d in one run",
        o_rd_level,
        o_rd_addr,
        last_read_r[o_rd_level]
    );

  // Every bit still held above the walker's path lies beyond it, so the
  // candidate is the lowest word that the held words show.
  logic held_beyond_path;

  always_comb begin
    held_beyond_path = 1'b1;
    for (int l = 1; l < LEVELS; l++) begin
      if (level_valid_r[l] && (level_valid_r[l-1] || (rd_pending_r && (rd_level_r == level_t'(l-1))))
          && (parent_of(
              level_addr_r[l-1]
          ) == level_addr_r[l])) begin
        for (int b = 0; b < TKV_WORD_W; b++) begin
          if (level_bits_r[l][b] && (wbit_t'(b) <= wbit_t'(level_addr_r[l-1]))) begin
            held_beyond_path = 1'b0;
          end
        end
      end
    end
  end

  a_held_beyond_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (walk_r == W_RUN) |-> held_beyond_path)
  else $error("held summary bit at or below the walker's path");
`endif

endmodule
