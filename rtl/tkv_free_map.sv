// Free map of one order
//
// The lowest free blocks sit in a sorted register queue, and the rest in a
// leaf bitmap with summary levels above it. Bitmap inserts and removes wait
// in a small buffer of bit operations until the leaf port is free, unless a
// probe of the same word two cycles earlier lets them write straight away.
// The refill walker follows the summaries upward in address order, takes one
// whole leaf word per cycle and hands its blocks to the queue one per cycle,
// parking the rest of a word in its staging register.
module tkv_free_map
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 20,
    parameter int unsigned MAX_ORDER = 10,
    parameter int unsigned ORDER     = 0
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    output block_t   [TKV_QUEUE_DEPTH-1:0] o_queue_block,
    output qcount_t                        o_queue_count,
    input  count_t                         i_pop_n,
    input  logic                           i_tail_valid,
    input  block_t                         i_tail_block,
    input  logic                           i_probe_valid,
    input  block_t                         i_probe_block,
    output logic                           o_probe_free,
    input  map_upd_t                       i_upd,
    output logic                           o_busy,
    output logic                           o_idle
);

  localparam int unsigned NUM_BLOCKS = NUM_PAGES >> ORDER;
  localparam int unsigned LEAF_WORDS = (NUM_BLOCKS + TKV_WORD_W - 1) / TKV_WORD_W;
  localparam int unsigned PAGE_BITS = $clog2(NUM_PAGES);
  // Summary levels up to a single top word at order 0
  localparam int unsigned LEVELS = (PAGE_BITS - TKV_WORD_BITS_W + TKV_WORD_BITS_W - 1)
      / TKV_WORD_BITS_W;
  localparam int unsigned LEAF_AW = (LEAF_WORDS > 1) ? $clog2(LEAF_WORDS) : 1;
  localparam int unsigned LEAF_RAM_WORDS = LEAF_WORDS;
  localparam int unsigned LEVEL_W = $clog2(LEVELS + 1);
  localparam int unsigned QDEPTH = TKV_QUEUE_DEPTH;

  // Pending bit operations and the room kept for four cycles of micro-ops
  localparam int unsigned PB_DEPTH = 8;
  localparam int unsigned PB_HEADROOM = 5;
  localparam int unsigned PB_COUNT_W = $clog2(PB_DEPTH + 1);

  typedef logic [LEAF_AW-1:0] waddr_t;
  typedef logic [TKV_WORD_BITS_W-1:0] wbit_t;
  typedef logic [TKV_FREE_W-1:0] rest_t;
  typedef logic [PB_COUNT_W-1:0] pb_count_t;
  typedef logic [$clog2(QDEPTH)-1:0] qindex_t;

  typedef enum logic [1:0] {
    S_EMPTY,
    S_DRAIN,
    S_BACK
  } stage_e;

  function automatic waddr_t word_of(block_t block);
    return waddr_t'(block >> TKV_WORD_BITS_W);
  endfunction

  // Only the low six bits of the block are the bit index
  // verilator lint_off UNUSEDSIGNAL
  function automatic wbit_t bit_of(block_t block);
    return wbit_t'(block);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic block_t block_at(waddr_t word, wbit_t position);
    return (block_t'(word) << TKV_WORD_BITS_W) | block_t'(position);
  endfunction

  function automatic word_t bit_mask(block_t block);
    return word_t'(1) << bit_of(block);
  endfunction

  function automatic word_t apply_op(word_t data, upd_e kind, block_t block);
    return (kind == UPD_INSERT) ? (data | bit_mask(block)) : (data & ~bit_mask(block));
  endfunction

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

  // Control state
  logic                   clearing_r;
  logic                   clearing_nxt;
  logic                   busy_r;
  logic                   busy_nxt;
  rest_t                  rest_r;
  rest_t                  rest_nxt;

  logic                   loading_r;
  waddr_t                 take_word_r;

  stage_e                 stage_r;
  stage_e                 stage_nxt;
  waddr_t                 stage_word_r;
  waddr_t                 stage_word_nxt;
  word_t                  stage_bits_r;
  word_t                  stage_bits_nxt;

  logic    [PB_DEPTH-1:0] pb_valid_r;
  logic    [PB_DEPTH-1:0] pb_valid_nxt;
  upd_e    [PB_DEPTH-1:0] pb_kind_r;
  upd_e    [PB_DEPTH-1:0] pb_kind_nxt;
  block_t  [PB_DEPTH-1:0] pb_block_r;
  block_t  [PB_DEPTH-1:0] pb_block_nxt;

  logic                   exec_valid_r;
  logic                   exec_valid_nxt;
  upd_e                   exec_kind_r;
  upd_e                   exec_kind_nxt;
  block_t                 exec_block_r;
  block_t                 exec_block_nxt;

  logic                   direct_valid_r;
  logic                   direct_valid_nxt;
  upd_e                   direct_kind_r;
  upd_e                   direct_kind_nxt;
  block_t                 direct_block_r;
  block_t                 direct_block_nxt;
  word_t                  direct_data_r;
  word_t                  direct_data_nxt;

  logic                   probe_valid_r;
  waddr_t                 probe_word_r;
  wbit_t                  probe_bit_r;
  logic                   probe_hit_r;
  logic                   probe_take_r;
  logic                   probe_removed_r;
  logic                   cache_valid_r;
  waddr_t                 cache_word_r;
  word_t                  cache_data_r;

  // Leaf RAM
  logic                   leaf_busy;
  logic                   leaf_empty;
  logic                   leaf_rd_en;
  waddr_t                 leaf_rd_addr;
  word_t                  leaf_rd_data;
  logic                   leaf_wr_en;
  waddr_t                 leaf_wr_addr;
  word_t                  leaf_wr_data;
  logic                   leaf_change;
  logic                   leaf_nonzero;

  // Summary levels
  logic                   levels_busy;
  logic                   levels_pending;
  logic                   levels_set_pending;
  logic                   walk_rd_en;
  logic    [ LEVEL_W-1:0] walk_rd_level;
  waddr_t                 walk_rd_addr;
  logic                   walk_grant;
  word_t                  walk_rd_data;

  // Queue
  block_t  [  QDEPTH-1:0] queue_block;
  qcount_t                queue_count;
  logic                   q_ins_valid;
  block_t                 q_ins_block;
  logic                   q_rem_valid;
  logic                   q_app_valid;
  block_t                 q_app_block;
  logic                   evict_valid;
  block_t                 evict_block;

  logic                   quiet;
  // Nothing reaches the RAMs in reset, because the stage registers still hold
  // their initial values in the first reset cycle.
  assign quiet = !i_clear && !clearing_r && i_rst_n;

  // Micro-op of this cycle
  // An update and a pop never meet on one map, so one block operation
  // covers both.
  logic    op_insert;
  logic    op_remove;
  block_t  op_block;
  count_t  pop_n;
  qcount_t popped_count;
  block_t  last_block;

  always_comb begin
    op_insert = i_upd.valid ? (i_upd.kind == UPD_INSERT) : i_tail_valid;
    op_remove = i_upd.valid && (i_upd.kind == UPD_REMOVE);
    op_block = i_upd.valid ? i_upd.block : i_tail_block;
    pop_n = i_upd.valid ? '0 : i_pop_n;
    popped_count = queue_count - qcount_t'(pop_n);
    last_block = queue_block[qindex_t'(queue_count-1'b1)];
  end

  // A take read while the previous word loads is speculative. Its load only
  // happens if the previous word left nothing in staging, and otherwise the
  // leaf word stays untouched and the walker starts over.
  logic load_commit;
  assign load_commit = loading_r && (stage_r == S_EMPTY);

  // Staging as seen by this cycle's micro-op
  logic   write_back;
  logic   stage_open;
  logic   stage_ordered;
  waddr_t stage_word;

  always_comb begin
    write_back = (stage_r == S_BACK) && !exec_valid_r && !direct_valid_r && !leaf_busy && quiet;
    stage_open = ((stage_r == S_DRAIN) || ((stage_r == S_BACK) && !write_back) || load_commit);
    stage_ordered = (stage_r == S_DRAIN) || load_commit;
    stage_word = load_commit ? take_word_r : stage_word_r;
  end

  // Placement
  logic in_queue;
  logic ins_queue;
  logic ins_stage;
  logic ins_map;
  logic rem_queue;
  logic rem_stage;
  logic rem_map;
  logic ev_stage;
  logic ev_map;

  always_comb begin
    in_queue = 1'b0;
    for (int i = 0; i < QDEPTH; i++) begin
      if ((qcount_t'(i) < queue_count) && (queue_block[i] == op_block)) begin
        in_queue = 1'b1;
      end
    end

    ins_queue = op_insert && (((popped_count != '0) && (op_block < last_block))
        || ((popped_count < qcount_t'(QDEPTH)) && (rest_r == '0))
        || (stage_ordered && (word_of(op_block) < stage_word) &&
        (popped_count < qcount_t'(QDEPTH))));
    ins_stage = op_insert && !ins_queue && stage_open && (word_of(op_block) == stage_word);
    ins_map = op_insert && !ins_queue && !ins_stage;

    rem_queue = op_remove && in_queue;
    rem_stage = op_remove && !in_queue && stage_open && (word_of(op_block) == stage_word);
    rem_map = op_remove && !in_queue && !rem_stage;

    ev_stage = evict_valid && stage_open && (word_of(evict_block) == stage_word);
    ev_map = evict_valid && !ev_stage;
  end

  // Bitmap operation of this cycle
  logic   map_valid;
  upd_e   map_kind;
  block_t map_block;

  always_comb begin
    map_valid = ins_map || rem_map || ev_map;
    map_kind  = rem_map ? UPD_REMOVE : UPD_INSERT;
    map_block = ev_map ? evict_block : op_block;
  end

  // Pending buffer lookups
  logic  [PB_DEPTH-1:0] pb_cancel;
  logic  [PB_DEPTH-1:0] pb_absorb;
  logic  [PB_DEPTH-1:0] pb_free_slot;
  logic                 cancel;
  logic                 go_direct;
  logic                 enqueue;
  word_t                absorb_set;
  word_t                absorb_clear;

  always_comb begin
    absorb_set   = '0;
    absorb_clear = '0;
    for (int i = 0; i < PB_DEPTH; i++) begin
      pb_cancel[i] = map_valid && pb_valid_r[i] && (pb_block_r[i] == map_block)
          && (pb_kind_r[i] != map_kind);
      pb_absorb[i] = load_commit && pb_valid_r[i] && (word_of(pb_block_r[i]) == take_word_r);
      if (pb_absorb[i]) begin
        if (pb_kind_r[i] == UPD_INSERT) begin
          absorb_set = absorb_set | bit_mask(pb_block_r[i]);
        end else begin
          absorb_clear = absorb_clear | bit_mask(pb_block_r[i]);
        end
      end
    end
    cancel = |pb_cancel;
    go_direct = map_valid && !cancel && cache_valid_r && (word_of(map_block) == cache_word_r);
    enqueue = map_valid && !cancel && !go_direct;

    pb_free_slot = '0;
    for (int i = PB_DEPTH - 1; i >= 0; i--) begin
      if (!pb_valid_r[i]) begin
        pb_free_slot = '0;
        pb_free_slot[i] = 1'b1;
      end
    end
  end

  // Leaf read port
  // Probes come first. A read-modify-write is not started two cycles after a
  // probe, because that probe's word may be written directly in the next
  // cycle and the two writes would collide.
  logic                  rmw_ok;
  logic                  take_start;
  waddr_t                candidate;
  logic                  walk_idle;
  logic                  walk_start_ok;
  logic                  walk_take_ok;
  logic                  walk_drop;
  logic                  walk_insert;
  logic   [PB_DEPTH-1:0] pb_ready;
  logic   [PB_DEPTH-1:0] exec_pick;
  logic                  exec_start;

  assign rmw_ok = quiet && !i_probe_valid && !cache_valid_r && !leaf_busy;

  always_comb begin
    pb_ready  = pb_valid_r & ~pb_cancel & ~pb_absorb;
    exec_pick = '0;
    for (int i = PB_DEPTH - 1; i >= 0; i--) begin
      if (pb_ready[i]) begin
        exec_pick = '0;
        exec_pick[i] = 1'b1;
      end
    end
    exec_start = rmw_ok && !take_start && (|pb_ready);

    exec_block_nxt = exec_block_r;
    exec_kind_nxt = exec_kind_r;
    for (int i = 0; i < PB_DEPTH; i++) begin
      if (exec_pick[i]) begin
        exec_block_nxt = pb_block_r[i];
        exec_kind_nxt  = pb_kind_r[i];
      end
    end
    exec_valid_nxt = exec_start;

    leaf_rd_en = 1'b0;
    leaf_rd_addr = word_of(i_probe_block);
    if (quiet && i_probe_valid) begin
      leaf_rd_en = 1'b1;
    end else if (take_start) begin
      leaf_rd_en   = 1'b1;
      leaf_rd_addr = candidate;
    end else if (exec_start) begin
      leaf_rd_en   = 1'b1;
      leaf_rd_addr = word_of(exec_block_nxt);
    end
  end

  // Leaf write port
  // At most one write per cycle. A write-back waits for a cycle without a
  // read-modify-write or direct write, and a direct write never meets a
  // read-modify-write because none starts while the probe cache is live.
  word_t leaf_old;

  always_comb begin
    leaf_wr_en = 1'b0;
    leaf_wr_addr = stage_word_r;
    leaf_wr_data = stage_bits_r;
    leaf_old = '0;
    if (quiet) begin
      if (exec_valid_r) begin
        leaf_wr_en = 1'b1;
        leaf_wr_addr = word_of(exec_block_r);
        leaf_wr_data = apply_op(leaf_rd_data, exec_kind_r, exec_block_r);
        leaf_old = leaf_rd_data;
      end else if (load_commit) begin
        leaf_wr_en = 1'b1;
        leaf_wr_addr = take_word_r;
        leaf_wr_data = '0;
        leaf_old = leaf_rd_data;
      end else if (direct_valid_r) begin
        leaf_wr_en = 1'b1;
        leaf_wr_addr = word_of(direct_block_r);
        leaf_wr_data = apply_op(direct_data_r, direct_kind_r, direct_block_r);
        leaf_old = direct_data_r;
      end else if (write_back && (stage_bits_r != '0)) begin
        leaf_wr_en = 1'b1;
      end
    end
    leaf_change  = leaf_wr_en && ((|leaf_old) != (|leaf_wr_data));
    leaf_nonzero = |leaf_wr_data;
  end

  tkv_bank_ram #(
      .DEPTH   (LEAF_RAM_WORDS),
      .WR_PORTS(1)
  ) u_leaf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_clear),
      .o_busy   (leaf_busy),
      .o_empty  (leaf_empty),
      .i_rd_en  (leaf_rd_en),
      .i_rd_addr(leaf_rd_addr),
      .o_rd_data(leaf_rd_data),
      .i_wr_en  (leaf_wr_en),
      .i_wr_addr(leaf_wr_addr),
      .i_wr_data(leaf_wr_data)
  );

  tkv_free_levels #(
      .LEAF_WORDS(LEAF_WORDS),
      .LEVELS    (LEVELS),
      .ADDR_W    (LEAF_AW)
  ) u_levels (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .o_busy          (levels_busy),
      .o_pending       (levels_pending),
      .o_set_pending   (levels_set_pending),
      .i_change_valid  (leaf_change),
      .i_change_word   (leaf_wr_addr),
      .i_change_nonzero(leaf_nonzero),
      .i_walk_rd_en    (walk_rd_en),
      .i_walk_level    (walk_rd_level),
      .i_walk_addr     (walk_rd_addr),
      .o_walk_grant    (walk_grant),
      .o_walk_rd_data  (walk_rd_data)
  );

  // Pending buffer and direct writes
  always_comb begin
    pb_valid_nxt = pb_valid_r & ~pb_cancel & ~pb_absorb;
    if (exec_start) begin
      pb_valid_nxt = pb_valid_nxt & ~exec_pick;
    end
    pb_kind_nxt  = pb_kind_r;
    pb_block_nxt = pb_block_r;
    if (enqueue) begin
      for (int i = 0; i < PB_DEPTH; i++) begin
        if (pb_free_slot[i]) begin
          pb_valid_nxt[i] = 1'b1;
          pb_kind_nxt[i]  = map_kind;
          pb_block_nxt[i] = map_block;
        end
      end
    end

    direct_valid_nxt = go_direct && quiet;
    direct_kind_nxt  = map_kind;
    direct_block_nxt = map_block;
    direct_data_nxt  = (leaf_wr_en && (leaf_wr_addr == cache_word_r)) ? leaf_wr_data : cache_data_r;
  end

  // Refill walker
  logic pb_insert;

  always_comb begin
    pb_insert = 1'b0;
    for (int i = 0; i < PB_DEPTH; i++) begin
      if (pb_valid_r[i] && (pb_kind_r[i] == UPD_INSERT)) begin
        pb_insert = 1'b1;
      end
    end
  end

  always_comb begin
    walk_start_ok = (stage_r == S_EMPTY) && !loading_r && (queue_count < qcount_t'(QDEPTH))
        && (rest_r != '0) && !pb_insert && !(exec_valid_r && (exec_kind_r == UPD_INSERT))
        && !(direct_valid_r && (direct_kind_r == UPD_INSERT)) && !levels_set_pending;
    walk_take_ok = rmw_ok && (stage_r == S_EMPTY);
    walk_drop = (queue_count == qcount_t'(QDEPTH)) || (stage_r == S_BACK) || (rest_r == '0)
        || (loading_r && !load_commit);
    walk_insert = map_valid && (map_kind == UPD_INSERT);
  end

  tkv_refill_walker #(
      .LEVELS(LEVELS),
      .ADDR_W(LEAF_AW)
  ) u_walker (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_quiet       (quiet),
      .i_start_ok    (walk_start_ok),
      .i_take_ok     (walk_take_ok),
      .i_drop        (walk_drop),
      .i_insert_valid(walk_insert),
      .i_insert_word (word_of(map_block)),
      .o_rd_en       (walk_rd_en),
      .o_rd_level    (walk_rd_level),
      .o_rd_addr     (walk_rd_addr),
      .i_rd_grant    (walk_grant),
      .i_rd_data     (walk_rd_data),
      .o_take        (take_start),
      .o_take_word   (candidate),
      .o_idle        (walk_idle)
  );

  // Staging and queue refill
  logic    drain;
  word_t   loaded_bits;
  word_t   drain_bits;
  word_t   stage_bits_op;
  qcount_t queue_after;

  always_comb begin
    loaded_bits   = (leaf_rd_data | absorb_set) & ~absorb_clear;
    stage_bits_op = load_commit ? loaded_bits : stage_bits_r;
    if (ins_stage) begin
      stage_bits_op = stage_bits_op | bit_mask(op_block);
    end
    if (rem_stage) begin
      stage_bits_op = stage_bits_op & ~bit_mask(op_block);
    end
    if (ev_stage) begin
      stage_bits_op = stage_bits_op | bit_mask(evict_block);
    end

    // A loaded word hands its first block to the queue in the load cycle
    drain_bits = load_commit ? loaded_bits : stage_bits_r;
    drain = (load_commit || (stage_r == S_DRAIN)) && (drain_bits != '0) && !ins_stage && !rem_stage
        && !ev_stage && !ins_queue && !rem_queue && (popped_count < qcount_t'(QDEPTH)) && quiet;
    q_app_valid = drain;
    q_app_block = block_at(stage_word, first_set(drain_bits));

    stage_bits_nxt = stage_bits_op;
    if (drain) begin
      stage_bits_nxt = stage_bits_nxt & ~(word_t'(1) << first_set(drain_bits));
    end
    stage_word_nxt = load_commit ? take_word_r : stage_word_r;

    queue_after = popped_count + qcount_t'(ins_queue && !evict_valid) - qcount_t'(rem_queue)
        + qcount_t'(drain);

    stage_nxt = stage_r;
    if (load_commit) begin
      stage_nxt = S_DRAIN;
    end
    if (write_back) begin
      stage_nxt = S_EMPTY;
      stage_bits_nxt = '0;
    end else if (stage_nxt == S_DRAIN) begin
      if (stage_bits_nxt == '0) begin
        stage_nxt = S_EMPTY;
      end else if (queue_after == qcount_t'(QDEPTH)) begin
        // A full queue cannot take the staged blocks, and anything evicted or
        // inserted below them must go to the bitmap, so they go back first.
        stage_nxt = S_BACK;
      end
    end
    if (!quiet) begin
      stage_nxt = S_EMPTY;
    end
  end

  // Queue
  always_comb begin
    q_ins_valid = ins_queue;
    q_ins_block = op_block;
    q_rem_valid = rem_queue;
  end

  tkv_free_queue u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_pop_n      (pop_n),
      .i_ins_valid  (q_ins_valid),
      .i_ins_block  (q_ins_block),
      .i_rem_valid  (q_rem_valid),
      .i_rem_block  (op_block),
      .i_app_valid  (q_app_valid),
      .i_app_block  (q_app_block),
      .o_block      (queue_block),
      .o_count      (queue_count),
      .o_evict_valid(evict_valid),
      .o_evict_block(evict_block)
  );

  // Blocks outside the queue
  always_comb begin
    rest_nxt = rest_r;
    if (ins_stage || ins_map) begin
      rest_nxt = rest_nxt + 1'b1;
    end
    if (ev_stage || ev_map) begin
      rest_nxt = rest_nxt + 1'b1;
    end
    if (rem_stage || rem_map) begin
      rest_nxt = rest_nxt - 1'b1;
    end
    if (drain) begin
      rest_nxt = rest_nxt - 1'b1;
    end
    if (i_clear) begin
      rest_nxt = '0;
    end
  end

  // Probe answer
  // The probed block cannot change place or state in the probe's own cycle
  // except by moving between the sources checked here, so the answer combines
  // the registers at the probe with the word read in the same cycle.
  logic probe_queue;
  logic probe_stage;
  logic probe_take;
  logic probe_insert;
  logic probe_remove;

  always_comb begin
    probe_queue = 1'b0;
    for (int i = 0; i < QDEPTH; i++) begin
      if ((qcount_t'(i) < queue_count) && (queue_block[i] == i_probe_block)) begin
        probe_queue = 1'b1;
      end
    end
    probe_stage = (stage_r != S_EMPTY) && (stage_word_r == word_of(i_probe_block)) &&
        stage_bits_r[bit_of(i_probe_block)];
    probe_take = load_commit && (take_word_r == word_of(i_probe_block)) &&
        leaf_rd_data[bit_of(i_probe_block)];
    probe_insert = 1'b0;
    probe_remove = 1'b0;
    for (int i = 0; i < PB_DEPTH; i++) begin
      if (pb_valid_r[i] && (pb_block_r[i] == i_probe_block)) begin
        probe_insert = probe_insert || (pb_kind_r[i] == UPD_INSERT);
        probe_remove = probe_remove || (pb_kind_r[i] == UPD_REMOVE);
      end
    end
    if (exec_valid_r && (exec_block_r == i_probe_block)) begin
      probe_insert = probe_insert || (exec_kind_r == UPD_INSERT);
      probe_remove = probe_remove || (exec_kind_r == UPD_REMOVE);
    end
    if (direct_valid_r && (direct_block_r == i_probe_block)) begin
      probe_insert = probe_insert || (direct_kind_r == UPD_INSERT);
      probe_remove = probe_remove || (direct_kind_r == UPD_REMOVE);
    end
  end

  assign o_probe_free = probe_hit_r
      || ((leaf_rd_data[probe_bit_r] || probe_take_r) && !probe_removed_r);

  // Busy and idle
  pb_count_t pb_count_nxt;

  always_comb begin
    pb_count_nxt = '0;
    for (int i = 0; i < PB_DEPTH; i++) begin
      pb_count_nxt = pb_count_nxt + pb_count_t'(pb_valid_nxt[i]);
    end
    clearing_nxt = i_clear || (clearing_r && (leaf_busy || levels_busy));
    busy_nxt = clearing_nxt || (pb_count_nxt > pb_count_t'(PB_DEPTH - PB_HEADROOM));
  end

  assign o_busy = busy_r || leaf_busy || levels_busy;
  assign o_idle = quiet && leaf_empty && walk_idle && (stage_r == S_EMPTY) && (pb_valid_r == '0)
      && !exec_valid_r && !direct_valid_r && !levels_pending
      && ((queue_count == qcount_t'(QDEPTH)) || (rest_r == '0));

  assign o_queue_block = queue_block;
  assign o_queue_count = queue_count;

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r <= 1'b0;
      busy_r <= 1'b0;
      rest_r <= '0;
      loading_r <= 1'b0;
      stage_r <= S_EMPTY;
      pb_valid_r <= '0;
      exec_valid_r <= 1'b0;
      direct_valid_r <= 1'b0;
      probe_valid_r <= 1'b0;
      cache_valid_r <= 1'b0;
    end else begin
      clearing_r <= clearing_nxt;
      busy_r <= busy_nxt;
      rest_r <= rest_nxt;
      loading_r <= take_start;
      stage_r <= stage_nxt;
      pb_valid_r <= quiet ? pb_valid_nxt : '0;
      exec_valid_r <= exec_valid_nxt && quiet;
      direct_valid_r <= direct_valid_nxt;
      probe_valid_r <= i_probe_valid && quiet;
      cache_valid_r <= probe_valid_r && quiet;
    end
  end

  always_ff @(posedge i_clk) begin
    take_word_r <= candidate;
    stage_word_r <= stage_word_nxt;
    stage_bits_r <= stage_bits_nxt;
    pb_kind_r <= pb_kind_nxt;
    pb_block_r <= pb_block_nxt;
    exec_kind_r <= exec_kind_nxt;
    exec_block_r <= exec_block_nxt;
    direct_kind_r <= direct_kind_nxt;
    direct_block_r <= direct_block_nxt;
    direct_data_r <= direct_data_nxt;
    probe_word_r <= word_of(i_probe_block);
    probe_bit_r <= bit_of(i_probe_block);
    probe_hit_r <= probe_queue || probe_stage || probe_insert;
    probe_take_r <= probe_take;
    probe_removed_r <= probe_remove;
    cache_word_r <= probe_word_r;
    cache_data_r <= (leaf_wr_en && (leaf_wr_addr == probe_word_r)) ? leaf_wr_data : leaf_rd_data;
  end

`ifndef SYNTHESIS
  if (ORDER >= MAX_ORDER) begin : g_bad_order
    $error("ORDER must be below MAX_ORDER");
  end
  if (PAGE_BITS < 2 * TKV_WORD_BITS_W) begin : g_bad_pages
    $error("NUM_PAGES must be at least 4096");
  end

  logic [PB_COUNT_W-1:0] pb_count;
  logic                  stage_above;

  always_comb begin
    pb_count = '0;
    for (int i = 0; i < PB_DEPTH; i++) begin
      pb_count = pb_count + PB_COUNT_W'(pb_valid_r[i]);
    end
    stage_above = (stage_r != S_DRAIN) || (stage_bits_r == '0) || (queue_count == '0)
        || (queue_block[qindex_t'(queue_count-1'b1)]
            < block_at(stage_word_r, first_set(stage_bits_r)));
  end

  a_one_x1_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_probe_valid |-> ((i_pop_n == '0) && !i_tail_valid))
  else $error("probe together with a pop or tail");

  a_no_pop_with_upd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd.valid |-> ((i_pop_n == '0) && !i_tail_valid))
  else $error("update together with a pop or tail");

  a_pop_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qcount_t'(i_pop_n) <= queue_count)
  else $error("pop of %0d with %0d queue entries", i_pop_n, queue_count);

  a_probe_other_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_probe_valid && i_upd.valid) |-> (word_of(
      i_probe_block
  ) != word_of(
      i_upd.block
  )))
  else $error("update and probe on one leaf word in one cycle");

  logic queued_after_pop;

  always_comb begin
    queued_after_pop = 1'b0;
    for (int i = 0; i < QDEPTH; i++) begin
      if ((qcount_t'(i) >= qcount_t'(pop_n)) && (qcount_t'(i) < queue_count)
          && (queue_block[i] == op_block)) begin
        queued_after_pop = 1'b1;
      end
    end
  end

  a_insert_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_insert |-> !queued_after_pop)
  else $error("insert of block %0d that is already queued", op_block);

  a_one_leaf_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {exec_valid_r, load_commit, direct_valid_r}
  ))
  else $error("two leaf writes in one cycle");

  a_block_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (op_insert || op_remove) |-> (32'(op_block) < NUM_BLOCKS))
  else $error("block %0d beyond the map", op_block);

  a_no_op_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clear || clearing_r) |-> !(i_upd.valid || i_probe_valid || i_tail_valid
          || (i_pop_n != '0)))
  else $error("micro-op during a clear");

  a_pb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enqueue |-> (pb_free_slot != '0))
  else $error("pending buffer overflow");

  // Pending inserts are bitmap blocks, so they sit above every queue entry
  logic pending_above;

  always_comb begin
    pending_above = 1'b1;
    if (queue_count != '0) begin
      for (int i = 0; i < PB_DEPTH; i++) begin
        if (pb_valid_r[i] && (pb_kind_r[i] == UPD_INSERT)
            && !(queue_block[qindex_t'(queue_count-1'b1)] < pb_block_r[i])) begin
          pending_above = 1'b0;
        end
      end
      if (exec_valid_r && (exec_kind_r == UPD_INSERT)
          && !(queue_block[qindex_t'(queue_count-1'b1)] < exec_block_r)) begin
        pending_above = 1'b0;
      end
      if (direct_valid_r && (direct_kind_r == UPD_INSERT)
          && !(queue_block[qindex_t'(queue_count-1'b1)] < direct_block_r)) begin
        pending_above = 1'b0;
      end
    end
  end

  a_pending_above_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_above)
  else $error("pending bitmap insert below the queue");

  a_stage_above_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_above)
  else $error("staged block below the queue");

  a_rest_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rest_r == '0) |-> ((stage_bits_r == '0) || (stage_r == S_EMPTY)))
  else $error("staged blocks with an empty rest count");

  a_remove_from_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rem_stage |-> stage_bits_op_had(
      op_block
  ))
  else $error("remove of block %0d that is not staged", op_block);

  function automatic logic stage_bits_op_had(block_t block);
    word_t staged;
    staged = load_commit ? loaded_bits : stage_bits_r;
    return staged[bit_of(block)];
  endfunction
`endif

endmodule
