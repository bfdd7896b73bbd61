// Unissued misses of the translation unit, oldest first
//
// Misses that found every MSHR busy wait here in resolve order, one queue
// position each, with their key, pair address and way hint. The oldest live
// position is the taker and is kept in a register. In a cycle with a free MSHR
// the taker takes it, every live position with the taker's key attaches to the
// same MSHR, and the register is refreshed from the positions that remain.
module tkv_xlate_unissued
  import tkv_xlate_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = TKV_XL_NUM_PORTS_DEFAULT,
    parameter  int unsigned SEQ_W     = TKV_XL_SEQ_W_DEFAULT,
    parameter  int unsigned BLOCK_W   = TKV_XL_BLOCK_W_DEFAULT,
    parameter  int unsigned RSP_DEPTH = TKV_XL_RSP_DEPTH_DEFAULT,
    parameter  int unsigned ADDR_W    = TKV_XL_ADDR_W_DEFAULT,
    parameter  int unsigned GEN_W     = TKV_XL_GEN_W_DEFAULT,
    localparam int unsigned SLOTS     = NUM_PORTS * RSP_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Miss leaving resolve
    // Fields sized for the largest build
    /* verilator lint_off UNUSEDSIGNAL */
    input xl_resolve_t i_resolve,
    /* verilator lint_on UNUSEDSIGNAL */

    // An MSHR can be allocated in this cycle
    input logic i_mshr_ready,

    // Taker
    output logic                                           o_valid,
    output logic                                           o_take,
    output xl_mshr_key_t                                   o_key,
    output xl_pair_addr_t                                  o_addr,
    output logic                                           o_hint_valid,
    output xl_way_t                                        o_hint,
    output logic          [  NUM_PORTS-1:0][RSP_DEPTH-1:0] o_attach,
    output logic          [TKV_XL_SLOT_W:0]                o_take_merges
);

  localparam int unsigned POS_W = $clog2(SLOTS);
  localparam int unsigned PAIR_W = BLOCK_W - 1;
  localparam int unsigned PAIR_ADDR_W = ADDR_W - TKV_XL_PAIR_BYTES_W;
  localparam int unsigned TREE_LEAVES = 1 << POS_W;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [SLOTS-1:0] pos_mask_t;
  typedef logic [TKV_XL_SLOT_W:0] merges_t;

  function automatic pos_t pos_next(pos_t pos);
    return (pos == pos_t'(SLOTS - 1)) ? '0 : pos + 1'b1;
  endfunction

  function automatic xl_mshr_key_t trim_key(xl_mshr_key_t key);
    xl_mshr_key_t trimmed;
    trimmed = '0;
    trimmed.seq[SEQ_W-1:0] = key.seq[SEQ_W-1:0];
    trimmed.pair[PAIR_W-1:0] = key.pair[PAIR_W-1:0];
    trimmed.gen[GEN_W-1:0] = key.gen[GEN_W-1:0];
    return trimmed;
  endfunction

  // Lowest set bit, with a log-depth prefix OR
  function automatic pos_mask_t first_one(pos_mask_t bits);
    pos_mask_t below;
    below = bits;
    for (int shift = 1; shift < SLOTS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~(below << 1);
  endfunction

  // Positions
  pos_mask_t     live_r;
  pos_t          slot_r        [SLOTS];
  xl_mshr_key_t  key_r         [SLOTS];
  xl_pair_addr_t addr_r        [SLOTS];
  logic          hint_valid_r  [SLOTS];
  xl_way_t       hint_r        [SLOTS];
  pos_t          tail_r;

  // Taker register
  logic          taker_valid_r;
  pos_t          taker_pos_r;
  xl_mshr_key_t  taker_key_r;

  // Push from resolve
  logic          push;
  pos_t          push_slot;
  xl_mshr_key_t  push_key;

  assign push = i_resolve.valid && (i_resolve.kind == XL_RES_UNISSUED);
  assign push_slot = pos_t'(int'(i_resolve.port) * RSP_DEPTH + int'(i_resolve.entry));
  assign push_key = trim_key(i_resolve.key);

  // Take
  // The compare, the remaining mask, the search from the head and the key mux
  // into the taker register are the longest path of the unit. Both halves of
  // the circular search run in parallel and the muxes are one-hot AND-OR
  // trees, so nothing here depends on a position index.
  logic         take;
  pos_mask_t    taken;
  pos_mask_t    remaining;
  pos_mask_t    after_head;
  pos_mask_t    upper;
  pos_mask_t    lower;
  pos_mask_t    next_onehot;
  logic         next_valid;
  pos_t         next_pos;
  xl_mshr_key_t next_key;

  assign take = taker_valid_r && i_mshr_ready;

  always_comb begin
    for (int pos = 0; pos < SLOTS; pos++) begin
      taken[pos]      = take && live_r[pos] && (key_r[pos] == taker_key_r);
      after_head[pos] = (pos_t'(pos) > taker_pos_r);
    end
  end

  assign remaining = live_r & ~taken;
  assign upper = remaining & after_head;
  assign lower = remaining & ~after_head;
  assign next_onehot = (upper != '0) ? first_one(upper) : first_one(lower);
  assign next_valid = (remaining != '0);

  // One-hot muxes and the slot decode, as generate loops so that no
  // procedural loop runs over positions times bits
  for (genvar bit_index = 0; bit_index < POS_W; bit_index++) begin : g_next_pos
    pos_mask_t column;

    for (genvar pos = 0; pos < SLOTS; pos++) begin : g_column
      localparam pos_t POS = pos_t'(pos);
      assign column[pos] = POS[bit_index];
    end

    assign next_pos[bit_index] = |(next_onehot & column);
  end

  for (genvar bit_index = 0; bit_index < $bits(xl_mshr_key_t); bit_index++) begin : g_next_key
    pos_mask_t column;

    for (genvar pos = 0; pos < SLOTS; pos++) begin : g_column
      assign column[pos] = key_r[pos][bit_index];
    end

    assign next_key[bit_index] = |(next_onehot & column);
  end

  // Attach in slot order
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_attach_port
    for (genvar entry = 0; entry < RSP_DEPTH; entry++) begin : g_attach_entry
      pos_mask_t column;

      for (genvar pos = 0; pos < SLOTS; pos++) begin : g_column
        assign column[pos] = (slot_r[pos] == pos_t'(port * RSP_DEPTH + entry));
      end

      assign o_attach[port][entry] = |(taken & column);
    end
  end

  // Merges, less the taker
  always_comb begin
    merges_t sums[2*TREE_LEAVES];
    for (int leaf = 0; leaf < TREE_LEAVES; leaf++) begin
      if (leaf < SLOTS) begin
        sums[TREE_LEAVES+leaf] = merges_t'(taken[leaf] && (pos_t'(leaf) != taker_pos_r));
      end else begin
        sums[TREE_LEAVES+leaf] = '0;
      end
    end
    for (int node = TREE_LEAVES - 1; node >= 1; node--) begin
      sums[node] = sums[2*node] + sums[2*node+1];
    end
    o_take_merges = sums[1];
  end

  // Queue state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r        <= '0;
      tail_r        <= '0;
      taker_valid_r <= 1'b0;
      taker_pos_r   <= '0;
    end else begin
      live_r <= remaining;
      if (push) begin
        live_r[tail_r] <= 1'b1;
        tail_r         <= pos_next(tail_r);
      end

      if (!taker_valid_r || (take && !next_valid)) begin
        taker_valid_r <= push;
        taker_pos_r   <= tail_r;
      end else if (take) begin
        taker_pos_r <= next_pos;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!taker_valid_r || (take && !next_valid)) begin
      taker_key_r <= push_key;
    end else if (take) begin
      taker_key_r <= next_key;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      slot_r[tail_r]       <= push_slot;
      key_r[tail_r]        <= push_key;
      addr_r[tail_r]       <= xl_pair_addr_t'(i_resolve.addr[PAIR_ADDR_W-1:0]);
      hint_valid_r[tail_r] <= i_resolve.hint_valid;
      hint_r[tail_r]       <= i_resolve.hint;
    end
  end

  assign o_valid      = taker_valid_r;
  assign o_take       = take;
  assign o_key        = taker_key_r;
  assign o_addr       = addr_r[taker_pos_r];
  assign o_hint_valid = hint_valid_r[taker_pos_r];
  assign o_hint       = hint_r[taker_pos_r];

`ifndef SYNTHESIS
  a_taker_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taker_valid_r == (live_r != '0))
  else $error("taker register out of step with the live positions");

  a_taker_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taker_valid_r |-> live_r[taker_pos_r] && (key_r[taker_pos_r] == taker_key_r))
  else $error("taker register does not hold a live position and its key");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !remaining[tail_r])
  else $error("unissued miss pushed over a live position");

  a_push_not_taker_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push && take) |-> (push_key != taker_key_r))
  else $error("miss of the taker's key left unissued in the take cycle");

  pos_mask_t same_slot;

  always_comb begin
    for (int pos = 0; pos < SLOTS; pos++) begin
      same_slot[pos] = (slot_r[pos] == push_slot);
    end
  end

  a_push_entry_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> ((live_r & same_slot) == '0))
  else $error("unissued miss pushed for an entry that is already unissued");
`endif

endmodule
