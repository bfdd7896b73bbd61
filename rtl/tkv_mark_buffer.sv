// Mark buffer of the order table
//
// Marks of recent allocations wait here until their bits reach the table RAMs.
// Every check looks up all entries and the mark of its own cycle, so it sees
// marks that are not written yet, and a passed check takes its block out of
// the entry. The head entry drains one table word per cycle: the word of its
// lowest remaining block, with every block of the entry in that word merged
// into one read-modify-write. The caller never grants a drain to a table that
// a check reads in the same cycle, so no block is drained and taken out at
// once.
module tkv_mark_buffer
  import tkv_pkg::*;
#(
    parameter  int unsigned NUM_PAGES   = 1 << 20,
    parameter  int unsigned MAX_ORDER   = 10,
    parameter  int unsigned DEPTH       = 10,
    parameter  int unsigned MARGIN      = 8,
    localparam int unsigned PAGE_BITS   = $clog2(NUM_PAGES),
    localparam int unsigned WORD_ADDR_W = PAGE_BITS - TKV_WORD_BITS_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Upper block and page bits are zero below NUM_PAGES and are not stored.
    /* verilator lint_off UNUSEDSIGNAL */
    input mark_t  i_mark,
    input check_t i_check,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [MAX_ORDER-1:0] o_hit,

    output logic                     o_drain_valid,
    output order_t                   o_drain_order,
    output logic   [WORD_ADDR_W-1:0] o_drain_word,
    output word_t                    o_drain_bits,
    input  logic                     i_drain_grant,

    // o_full is the full condition of the next cycle, for the table's busy
    // register
    output logic o_full,
    output logic o_empty
);

  localparam int unsigned SLOTS = TKV_BATCH_MAX;
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  typedef logic [PAGE_BITS-1:0] index_t;
  typedef logic [SLOTS-1:0] slots_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  // Head and tail are one-hot rings over the entries
  typedef logic [DEPTH-1:0] ring_t;
  typedef logic [FILL_W-1:0] fill_t;

  function automatic ring_t ring_next(ring_t ring);
    return {ring[DEPTH-2:0], ring[DEPTH-1]};
  endfunction

  // Entries
  slots_t [DEPTH-1:0]            mask_r;
  slots_t [DEPTH-1:0]            mask_nxt;
  order_t [DEPTH-1:0]            order_r;
  order_t [DEPTH-1:0]            order_nxt;
  index_t [DEPTH-1:0][SLOTS-1:0] block_r;
  index_t [DEPTH-1:0][SLOTS-1:0] block_nxt;
  ring_t                         head_r;
  ring_t                         head_nxt;
  ring_t                         tail_r;
  ring_t                         tail_nxt;
  fill_t                         fill_r;
  fill_t                         fill_nxt;

  // Check lookup
  // Alignment is left to the caller, which drops every order that the check
  // page is not aligned to.
  index_t                        check_page;
  index_t [DEPTH-1:0]            entry_block;
  index_t                        mark_check_block;
  index_t [SLOTS-1:0]            mark_block;
  slots_t [DEPTH-1:0]            entry_match;
  slots_t [DEPTH-1:0]            entry_clear;
  slots_t                        mark_match;
  slots_t                        mark_clear;

  assign check_page = i_check.page[PAGE_BITS-1:0];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      mark_block[i] = i_mark.block[i][PAGE_BITS-1:0];
    end
  end

  always_comb begin
    o_hit = '0;

    for (int e = 0; e < DEPTH; e++) begin
      entry_block[e] = check_page >> order_r[e];
      for (int i = 0; i < SLOTS; i++) begin
        entry_match[e][i] = i_check.valid && mask_r[e][i] && (block_r[e][i] == entry_block[e]);
      end
      entry_clear[e] = (order_r[e] == i_check.order) ? entry_match[e] : '0;
      for (int m = 0; m < MAX_ORDER; m++) begin
        if ((order_r[e] == order_t'(m)) && (|entry_match[e])) begin
          o_hit[m] = 1'b1;
        end
      end
    end

    // The mark of this cycle is older than the check
    mark_check_block = check_page >> i_mark.order;
    for (int i = 0; i < SLOTS; i++) begin
      mark_match[i] = i_check.valid && i_mark.valid && i_mark.mask[i]
          && (mark_block[i] == mark_check_block);
    end
    mark_clear = (i_mark.order == i_check.order) ? mark_match : '0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if ((i_mark.order == order_t'(m)) && (|mark_match)) begin
        o_hit[m] = 1'b1;
      end
    end
  end

  // Drain of the head entry
  // The head entry is an AND-OR over the ring, and its lowest block a one-hot
  // select by the mask AND its two's complement.
  slots_t                 head_mask;
  slots_t                 head_clear;
  order_t                 head_order;
  index_t     [SLOTS-1:0] head_block;
  slots_t                 lowest;
  word_addr_t             drain_word;
  slots_t                 same_word;
  slots_t                 drained;

  always_comb begin
    head_mask  = '0;
    head_clear = '0;
    head_order = '0;
    head_block = '0;
    for (int e = 0; e < DEPTH; e++) begin
      head_mask  = head_mask | (mask_r[e] & {SLOTS{head_r[e]}});
      head_clear = head_clear | (entry_clear[e] & {SLOTS{head_r[e]}});
      head_order = head_order | (order_r[e] & {TKV_ORDER_W{head_r[e]}});
      for (int i = 0; i < SLOTS; i++) begin
        head_block[i] = head_block[i] | (block_r[e][i] & {PAGE_BITS{head_r[e]}});
      end
    end
    lowest = head_mask & (~head_mask + 1'b1);
    drain_word = '0;
    for (int i = 0; i < SLOTS; i++) begin
      drain_word = drain_word
          | (head_block[i][PAGE_BITS-1:TKV_WORD_BITS_W] & {WORD_ADDR_W{lowest[i]}});
    end
  end

  // Each block's bit is decoded as two 3-bit halves, which costs far less
  // than a 64-bit shift per block.
  logic [SLOTS-1:0][7:0] bit_high;
  logic [SLOTS-1:0][7:0] bit_low;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      same_word[i] = head_mask[i] && (head_block[i][PAGE_BITS-1:TKV_WORD_BITS_W] == drain_word);
      bit_high[i]  = 8'(same_word[i]) << head_block[i][TKV_WORD_BITS_W-1:3];
      bit_low[i]   = 8'(1) << head_block[i][2:0];
    end
    for (int b = 0; b < TKV_WORD_W; b++) begin
      o_drain_bits[b] = 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        o_drain_bits[b] = o_drain_bits[b] | (bit_high[i][b/8] & bit_low[i][b%8]);
      end
    end
  end

  assign o_drain_valid = (fill_r != '0) && (head_mask != '0);
  assign o_drain_order = head_order;
  assign o_drain_word  = drain_word;
  assign drained       = (o_drain_valid && i_drain_grant) ? same_word : '0;

  // Entry updates
  logic push;
  logic pop;

  always_comb begin
    mask_nxt  = mask_r;
    order_nxt = order_r;
    block_nxt = block_r;

    for (int e = 0; e < DEPTH; e++) begin
      mask_nxt[e] = mask_r[e] & ~entry_clear[e] & ~(drained &{SLOTS{head_r[e]}});
    end

    // The pop looks at the head before this cycle's push. A push lands on the
    // head only when the buffer is empty, and then nothing pops, so this keeps
    // the incoming mark off the path to the pointers and the fill count.
    pop  = (fill_r != '0) && ((head_mask & ~head_clear & ~drained) == '0);

    // A mark emptied by the check of its own cycle still takes an entry, which
    // keeps the lookup off the fill count. The empty entry leaves at the head.
    push = i_mark.valid && (|i_mark.mask);
    for (int e = 0; e < DEPTH; e++) begin
      if (push && tail_r[e]) begin
        mask_nxt[e]  = i_mark.mask & ~mark_clear;
        order_nxt[e] = i_mark.order;
        block_nxt[e] = mark_block;
      end
    end

    head_nxt = pop ? ring_next(head_r) : head_r;
    tail_nxt = push ? ring_next(tail_r) : tail_r;
    fill_nxt = fill_r + fill_t'(push) - fill_t'(pop);

    if (i_clear) begin
      mask_nxt = '0;
      head_nxt = ring_t'(1);
      tail_nxt = ring_t'(1);
      fill_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
      head_r <= ring_t'(1);
      tail_r <= ring_t'(1);
      fill_r <= '0;
    end else begin
      mask_r <= mask_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      fill_r <= fill_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    order_r <= order_nxt;
    block_r <= block_nxt;
  end

  assign o_full  = fill_nxt > fill_t'(DEPTH - MARGIN);
  assign o_empty = (fill_r == '0);

`ifndef SYNTHESIS
  if (MARGIN >= DEPTH) begin : g_bad_margin
    $error("MARGIN must be below DEPTH");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (fill_r < fill_t'(DEPTH)))
  else $error("mark buffer overflow");

  a_empty_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fill_r == '0) |-> (mask_r == '0))
  else $error("mark bits outside the valid entries");

  a_drain_not_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drained & head_clear) == '0)
  else $error("a drained block was also taken by a check");

  a_rings_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(head_r) && $onehot(tail_r))
  else $error("mark buffer head or tail ring not one-hot");

  a_drain_in_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drained & ~head_mask) == '0)
  else $error("drained block outside the head entry");

  a_mark_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mark.valid |-> (32'(i_mark.order) < MAX_ORDER))
  else $error("mark order out of range");
`endif

endmodule
