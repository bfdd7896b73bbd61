// Unissued misses of the translation unit, oldest first
//
// We queue keys, not misses. Each key with unissued misses has one group in a
// FIFO, ordered by its oldest miss, and every miss is kept at its response
// entry's slot with the index of its group. A take always takes the head group
// and attaches all of its misses, which is what the take rule asks for, so no
// group ever dies inside the FIFO, and since every live group holds at least
// one of the NUM_PORTS x RSP_DEPTH live misses, SLOTS groups always suffice.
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

  // Misses, one per response entry
  pos_mask_t     slot_live_r;
  pos_t          slot_group_r      [SLOTS];

  // Groups, a FIFO of keys from head to tail
  pos_mask_t     group_live_r;
  xl_mshr_key_t  group_key_r       [SLOTS];
  xl_pair_addr_t group_addr_r      [SLOTS];
  logic          group_hint_valid_r[SLOTS];
  xl_way_t       group_hint_r      [SLOTS];
  pos_t          head_r;
  pos_t          tail_r;

  // Taker register, the head group's key
  logic          taker_valid_r;
  xl_mshr_key_t  taker_key_r;

  // Decodes of the registered pointers
  pos_mask_t     head_onehot;
  pos_mask_t     after_head_onehot;
  pos_t          after_head;

  assign after_head = pos_next(head_r);

  for (genvar pos = 0; pos < SLOTS; pos++) begin : g_pointer_decode
    assign head_onehot[pos]       = (head_r == pos_t'(pos));
    assign after_head_onehot[pos] = (after_head == pos_t'(pos));
  end

  // Take
  // The head group goes to the MSHR and the group behind it becomes the next
  // taker, so the take is a compare of group indices and one registered
  // pointer mux, with no search over the slots.
  logic      take;
  pos_mask_t attach;
  logic      next_valid;

  assign take = taker_valid_r && i_mshr_ready;
  assign next_valid = |(group_live_r & after_head_onehot);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_attach
    assign attach[slot] = take && slot_live_r[slot] && (slot_group_r[slot] == head_r);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_attach_port
    for (genvar entry = 0; entry < RSP_DEPTH; entry++) begin : g_attach_entry
      assign o_attach[port][entry] = attach[port*RSP_DEPTH+entry];
    end
  end

  // Merges, less the taker
  always_comb begin
    merges_t sums[2*TREE_LEAVES];
    sums[0] = '0;
    for (int leaf = 0; leaf < TREE_LEAVES; leaf++) begin
      if (leaf < SLOTS) begin
        sums[TREE_LEAVES+leaf] = merges_t'(attach[leaf]);
      end else begin
        sums[TREE_LEAVES+leaf] = '0;
      end
    end
    for (int node = TREE_LEAVES - 1; node >= 1; node--) begin
      sums[node] = sums[2*node] + sums[2*node+1];
    end
    o_take_merges = sums[1] - merges_t'(take);
  end

  // Push from resolve
  // A miss joins the live group of its key, or opens a group at the tail. The
  // head group is left out of the match in a take cycle because it dies at
  // this edge, although resolve has already attached such a miss to the take.
  logic         push;
  pos_t         push_slot;
  xl_mshr_key_t push_key;
  pos_mask_t    push_slot_onehot;
  pos_mask_t    push_match;
  pos_t         push_match_pos;
  logic         push_join;
  logic         push_open;
  pos_t         push_group;

  assign push = i_resolve.valid && (i_resolve.kind == XL_RES_UNISSUED);
  assign push_slot = pos_t'(int'(i_resolve.port) * RSP_DEPTH + int'(i_resolve.entry));
  assign push_key = trim_key(i_resolve.key);

  for (genvar pos = 0; pos < SLOTS; pos++) begin : g_push_match
    assign push_slot_onehot[pos] = push && (push_slot == pos_t'(pos));
    assign push_match[pos] = group_live_r[pos] && !(take && head_onehot[pos])
        && (group_key_r[pos] == push_key);
  end

  // Group index of the match, as an OR over the one-hot match
  for (genvar bit_index = 0; bit_index < POS_W; bit_index++) begin : g_match_pos
    pos_mask_t column;

    for (genvar pos = 0; pos < SLOTS; pos++) begin : g_column
      localparam pos_t POS = pos_t'(pos);
      assign column[pos] = POS[bit_index];
    end

    assign push_match_pos[bit_index] = |(push_match & column);
  end

  assign push_join  = push && (push_match != '0);
  assign push_open  = push && (push_match == '0);
  assign push_group = push_join ? push_match_pos : tail_r;

  // Key of the group behind the head, one-hot AND-OR
  xl_mshr_key_t after_head_key;

  for (genvar bit_index = 0; bit_index < $bits(xl_mshr_key_t); bit_index++) begin : g_after_key
    pos_mask_t column;

    for (genvar pos = 0; pos < SLOTS; pos++) begin : g_column
      assign column[pos] = group_key_r[pos][bit_index];
    end

    assign after_head_key[bit_index] = |(after_head_onehot & column);
  end

  // Queue state
  pos_mask_t group_open_onehot;

  for (genvar pos = 0; pos < SLOTS; pos++) begin : g_open
    assign group_open_onehot[pos] = push_open && (tail_r == pos_t'(pos));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_live_r   <= '0;
      group_live_r  <= '0;
      head_r        <= '0;
      tail_r        <= '0;
      taker_valid_r <= 1'b0;
    end else begin
      slot_live_r  <= (slot_live_r & ~attach) | push_slot_onehot;
      group_live_r <= (group_live_r & ~(take ? head_onehot : '0)) | group_open_onehot;
      if (take) begin
        head_r <= after_head;
      end
      if (push_open) begin
        tail_r <= pos_next(tail_r);
      end

      if (take) begin
        taker_valid_r <= next_valid || push_open;
      end else if (push_open) begin
        taker_valid_r <= 1'b1;
      end
    end
  end

  // A group opened in a take cycle that empties the queue sits right behind
  // the old head, which is where the taker looks next.
  always_ff @(posedge i_clk) begin
    if (take) begin
      taker_key_r <= next_valid ? after_head_key : push_key;
    end else if (!taker_valid_r) begin
      taker_key_r <= push_key;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      slot_group_r[push_slot] <= push_group;
    end

    if (push_open) begin
      group_key_r[tail_r]        <= push_key;
      group_addr_r[tail_r]       <= xl_pair_addr_t'(i_resolve.addr[PAIR_ADDR_W-1:0]);
      group_hint_valid_r[tail_r] <= i_resolve.hint_valid;
      group_hint_r[tail_r]       <= i_resolve.hint;
    end
  end

  assign o_valid      = taker_valid_r;
  assign o_take       = take;
  assign o_key        = taker_key_r;
  assign o_addr       = group_addr_r[head_r];
  assign o_hint_valid = group_hint_valid_r[head_r];
  assign o_hint       = group_hint_r[head_r];

`ifndef SYNTHESIS
  pos_mask_t slot_group_live;
  pos_mask_t group_has_slot;
  pos_mask_t head_to_tail;
  logic      group_keys_unique;

  always_comb begin
    group_has_slot = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_group_live[slot] = group_live_r[slot_group_r[slot]];
      if (slot_live_r[slot]) begin
        group_has_slot[slot_group_r[slot]] = 1'b1;
      end
    end

    for (int pos = 0; pos < SLOTS; pos++) begin
      if (head_r < tail_r) begin
        head_to_tail[pos] = (pos_t'(pos) >= head_r) && (pos_t'(pos) < tail_r);
      end else if (head_r > tail_r) begin
        head_to_tail[pos] = (pos_t'(pos) >= head_r) || (pos_t'(pos) < tail_r);
      end else begin
        head_to_tail[pos] = taker_valid_r;
      end
    end

    group_keys_unique = 1'b1;
    for (int first = 0; first < SLOTS; first++) begin
      for (int second = first + 1; second < SLOTS; second++) begin
        if (group_live_r[first] && group_live_r[second]
            && (group_key_r[first] == group_key_r[second])) begin
          group_keys_unique = 1'b0;
        end
      end
    end
  end

  a_taker_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taker_valid_r == (slot_live_r != '0))
  else $error("taker register out of step with the live misses");

  a_taker_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taker_valid_r |-> group_live_r[head_r] && (group_key_r[head_r] == taker_key_r))
  else $error("taker register does not hold the head group and its key");

  a_groups_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_live_r == head_to_tail)
  else $error("live groups do not run from the head to the tail");

  a_slot_in_live_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_live_r & ~slot_group_live) == '0)
  else $error("unissued miss in a group that is not live");

  a_group_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_has_slot == group_live_r)
  else $error("live group with no unissued miss");

  a_group_keys_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_keys_unique)
  else $error("two live groups hold one key");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_open |-> !group_live_r[tail_r])
  else $error("group opened over a live group");

  a_push_not_taker_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push && take) |-> (push_key != taker_key_r))
  else $error("miss of the taker's key left unissued in the take cycle");

  a_push_entry_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !slot_live_r[push_slot])
  else $error("unissued miss pushed for an entry that is already unissued");
`endif

endmodule
