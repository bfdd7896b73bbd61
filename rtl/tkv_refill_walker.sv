// Refill walker of one free map
//
// The walker keeps one word per summary level and always works on the lowest
// level that still has a set bit: a leaf word to take at level 1, a child word
// to read above it. Bits are used up as the walker moves on, so it streams
// through the leaf words in address order, one take per cycle at best. A held
// word can show a bit over a word that has emptied since, and the walker then
// reads a zero word and goes on to the next bit.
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

  function automatic wbit_t first_set(word_t data);
    wbit_t position;
    position = '0;
    for (int i = TKV_WORD_W - 1; i >= 0; i--) begin
      if (data[i]) begin
        position = wbit_t'(i);
      end
    end
    return position;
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

  // Lowest level with work
  logic   [LEVELS-1:0] level_live;
  word_t  [LEVELS-1:0] level_bits;
  logic                work_found;
  level_t              work_level;
  wbit_t               work_bit;
  waddr_t              candidate;

  always_comb begin
    for (int l = 0; l < LEVELS; l++) begin
      level_bits[l] = (rd_pending_r && (rd_level_r == level_t'(l))) ? i_rd_data : level_bits_r[l];
      level_live[l] = (level_valid_r[l] || (rd_pending_r && (rd_level_r == level_t'(l))))
          && (level_bits[l] != '0);
    end
    work_found = |level_live;
    work_level = '0;
    for (int l = LEVELS - 1; l >= 0; l--) begin
      if (level_live[l]) begin
        work_level = level_t'(l);
      end
    end
    work_bit  = '0;
    candidate = '0;
    for (int l = 0; l < LEVELS; l++) begin
      if (work_level == level_t'(l)) begin
        work_bit  = first_set(level_bits[l]);
        candidate = waddr_t'({level_addr_r[l], work_bit});
      end
    end
  end

  // Take decision
  // A bitmap insert below the candidate that the held words may not show
  // would put blocks out of order, so the walker drops its words and starts
  // again from the top instead.
  logic take_abort;

  always_comb begin
    take_abort = (low_valid_r && (low_word_r < candidate))
        || (i_insert_valid && (i_insert_word < candidate));
    o_take = (walk_r == W_RUN) && work_found && (work_level == '0) && !take_abort && i_take_ok
        && !i_drop;
    o_take_word = candidate;
  end

  // Next state
  always_comb begin
    walk_nxt = walk_r;
    rd_pending_nxt = 1'b0;
    rd_level_nxt = rd_level_r;
    level_valid_nxt = level_valid_r;
    level_bits_nxt = level_bits;
    level_addr_nxt = level_addr_r;
    o_rd_en = 1'b0;
    o_rd_level = level_t'(LEVELS);
    o_rd_addr = '0;
    low_valid_nxt = low_valid_r;
    low_word_nxt = low_word_r;

    for (int l = 0; l < LEVELS; l++) begin
      if (rd_pending_r && (rd_level_r == level_t'(l))) begin
        level_valid_nxt[l] = 1'b1;
      end
    end

    unique case (walk_r)
      W_IDLE: begin
        if (i_quiet && i_start_ok) begin
          o_rd_en = 1'b1;
          if (i_rd_grant) begin
            walk_nxt = W_RUN;
            rd_pending_nxt = 1'b1;
            rd_level_nxt = level_t'(LEVELS - 1);
            level_valid_nxt = '0;
            level_addr_nxt[LEVELS-1] = '0;
            low_valid_nxt = 1'b0;
          end
        end
      end

      W_RUN: begin
        if (!work_found || i_drop) begin
          walk_nxt = W_IDLE;
        end else if (work_level == '0) begin
          if (take_abort) begin
            walk_nxt = W_IDLE;
          end else if (o_take) begin
            level_bits_nxt[0] = level_bits[0] & ~(word_t'(1) << work_bit);
          end
        end else begin
          o_rd_en = i_quiet;
          o_rd_level = work_level;
          o_rd_addr = candidate;
          if (i_rd_grant) begin
            for (int l = 0; l < LEVELS; l++) begin
              if (work_level == level_t'(l)) begin
                level_bits_nxt[l] = level_bits[l] & ~(word_t'(1) << work_bit);
              end
              if (work_level == level_t'(l + 1)) begin
                level_valid_nxt[l] = 1'b0;
                level_addr_nxt[l]  = candidate;
              end
            end
            rd_pending_nxt = 1'b1;
            rd_level_nxt   = work_level - 1'b1;
          end
        end
      end

      default: walk_nxt = W_IDLE;
    endcase

    // Bitmap inserts since the top word was read
    if (((walk_r != W_IDLE) || (walk_nxt != W_IDLE)) && i_insert_valid) begin
      if (!low_valid_nxt || (i_insert_word < low_word_nxt)) begin
        low_valid_nxt = 1'b1;
        low_word_nxt  = i_insert_word;
      end
    end

    if (!i_quiet) begin
      walk_nxt = W_IDLE;
      rd_pending_nxt = 1'b0;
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
    rd_level_r   <= rd_level_nxt;
    level_bits_r <= level_bits_nxt;
    level_addr_r <= level_addr_nxt;
    low_word_r   <= low_word_nxt;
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

  a_pending_read_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pending_r |-> (walk_r == W_RUN))
  else $error("summary data returned to an idle walker");
`endif

endmodule
