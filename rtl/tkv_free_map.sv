// Free map of one order
//
// The lowest free blocks sit in a sorted register queue, and the rest in a
// leaf bitmap with summary levels above it. A bitmap update whose word the
// same free probed two cycles earlier is written straight from that read, and
// any other bit operation waits in tkv_free_pending for a read-modify-write
// slot. The refill walker follows the summaries upward in address order and
// takes one whole leaf word into its staging register, which hands its blocks
// one per cycle through the refill register to the back of the queue. The
// leaf RAM reads two cycles ahead: a probe's word is read from the early read
// of its free, and takes and read-modify-writes are proposed on the leaf port
// two cycles before their nominal cycle, where the map confirms or drops them.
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
    input  ahead_t                         i_ahead,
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
    output logic                           o_busy_soon,
    output logic                           o_refill,
    output logic                           o_idle
);

  localparam int unsigned NUM_BLOCKS = NUM_PAGES >> ORDER;
  // Blocks of this order have BLOCK_W bits, and the queue, the pending
  // buffer and the compares keep only those.
  localparam int unsigned BLOCK_W = $clog2(NUM_PAGES) - ORDER;
  localparam int unsigned LEAF_WORDS = (NUM_BLOCKS + TKV_WORD_W - 1) / TKV_WORD_W;
  localparam int unsigned PAGE_BITS = $clog2(NUM_PAGES);
  // Summary levels up to a single top word at order 0
  localparam int unsigned LEVELS = (PAGE_BITS - TKV_WORD_BITS_W + TKV_WORD_BITS_W - 1)
      / TKV_WORD_BITS_W;
  localparam int unsigned LEAF_AW = (LEAF_WORDS > 1) ? $clog2(LEAF_WORDS) : 1;
  localparam int unsigned LEVEL_W = $clog2(LEVELS + 1);
  localparam int unsigned QDEPTH = TKV_QUEUE_DEPTH;
  // The top order has no buddy, so it is never probed
  localparam bit TOP_ORDER = (ORDER == MAX_ORDER - 1);

  // Pending bit operations and the room kept for four cycles of micro-ops
  localparam int unsigned PB_DEPTH = 8;
  localparam int unsigned PB_HEADROOM = 5;

  typedef logic [LEAF_AW-1:0] waddr_t;
  typedef logic [BLOCK_W-1:0] narrow_t;
  typedef logic [TKV_WORD_BITS_W-1:0] wbit_t;
  typedef logic [TKV_FREE_W-1:0] rest_t;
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

  // One-hot bit of a word, decoded from two octal digits
  function automatic word_t bit_mask(wbit_t position);
    logic  [7:0] low;
    logic  [7:0] high;
    word_t       mask;
    for (int i = 0; i < 8; i++) begin
      low[i]  = (position[2:0] == 3'(i));
      high[i] = (position[5:3] == 3'(i));
    end
    for (int i = 0; i < TKV_WORD_W; i++) begin
      mask[i] = high[i/8] && low[i%8];
    end
    return mask;
  endfunction

  function automatic word_t apply_op(word_t data, upd_e kind, block_t block);
    word_t mask;
    mask = bit_mask(bit_of(block));
    return (kind == UPD_INSERT) ? (data | mask) : (data & ~mask);
  endfunction

  // Lowest set bit by halving, six levels of a reduce and a select
  function automatic wbit_t first_set(word_t data);
    word_t rest;
    wbit_t position;
    rest = data;
    position = '0;
    for (int s = TKV_WORD_BITS_W - 1; s >= 0; s--) begin
      if ((rest & ((word_t'(1) << (1 << s)) - 1'b1)) == '0) begin
        position[s] = 1'b1;
        rest = rest >> (1 << s);
      end
    end
    return position;
  endfunction

  // Control state
  logic                  clear_r;
  logic                  clearing_r;
  logic                  clearing_nxt;
  logic                  busy_r;
  logic                  busy_nxt;
  rest_t                 rest_r;
  rest_t                 rest_nxt;

  logic                  loading_r;
  waddr_t                take_word_r;

  stage_e                stage_r;
  stage_e                stage_nxt;
  waddr_t                stage_word_r;
  waddr_t                stage_word_nxt;
  word_t                 stage_bits_r;
  word_t                 stage_bits_nxt;

  logic                  direct_valid_r;
  upd_e                  direct_kind_r;
  block_t                direct_block_r;
  word_t                 direct_data_r;
  word_t                 direct_data_nxt;

  logic                  probe_valid_r;
  logic                  cache_valid_r;

  // Leaf RAM
  logic                  leaf_busy;
  logic                  leaf_empty;
  logic                  leaf_rd_en;
  waddr_t                leaf_rd_addr;
  word_t                 leaf_rd_data;
  logic                  leaf_wr_en;
  waddr_t                leaf_wr_addr;
  word_t                 leaf_wr_data;
  logic                  leaf_change;
  logic                  leaf_nonzero;

  // Summary levels
  logic                  levels_busy;
  logic                  levels_pending;
  logic                  levels_set_pending;
  logic                  walk_rd_en;
  logic    [LEVEL_W-1:0] walk_rd_level;
  waddr_t                walk_rd_addr;
  logic                  walk_grant;
  word_t                 walk_rd_data;

  // Queue
  block_t  [ QDEPTH-1:0] queue_block;
  qcount_t               queue_count;
  logic                  queue_within;
  logic                  q_app_valid;
  narrow_t               q_app_block;
  logic                  refill_valid_r;
  narrow_t               refill_block_r;
  logic                  evict_valid;
  block_t                evict_block;

  // Pending bit operations
  logic                  pending_direct;
  logic                  exec_valid;
  upd_e                  exec_kind;
  block_t                exec_block;
  logic                  pending_probe_insert;
  logic                  pending_probe_remove;
  logic                  pending_insert;
  logic                  pending_empty;
  logic                  pending_high;
  logic                  pending_high_soon;
  logic    [        1:0] soon_adds;

  // The clear port goes straight into clear_r, and the map acts on the clear
  // one cycle later, so the port's input delay stays off every path through
  // quiet. tkv_top drives the port one cycle early to make up for it.
  logic                  quiet;
  assign quiet = !clear_r && !clearing_r;

  // Incoming blocks at the width of the order
  // Their upper bits are zero, and we drop them here so that every register
  // and compare behind them is as narrow as the order allows.
  block_t  probe_block;
  narrow_t tail_block;

  assign probe_block = block_t'(narrow_t'(i_probe_block));
  assign tail_block  = narrow_t'(i_tail_block);

  // Update of this cycle
  // The update works on the queue's view, the queue with the refill register
  // appended. A pop never meets an update on one map, so the view has room
  // for an insert exactly when it is not full.
  logic    upd_insert;
  logic    upd_remove;
  block_t  op_block;
  logic    queue_room;
  qcount_t view_count;
  logic    view_room;
  logic    refill_only;

  always_comb begin
    upd_insert  = i_upd.valid && (i_upd.kind == UPD_INSERT);
    upd_remove  = i_upd.valid && (i_upd.kind == UPD_REMOVE);
    op_block    = block_t'(narrow_t'(i_upd.block));
    queue_room  = (queue_count < qcount_t'(QDEPTH));
    view_count  = queue_count + qcount_t'(refill_valid_r);
    view_room   = (view_count < qcount_t'(QDEPTH));
    refill_only = (rest_r == rest_t'(refill_valid_r));
  end

  // A take read while the previous word loads is speculative. Its load only
  // happens if the previous word left nothing in staging, and otherwise the
  // leaf word stays untouched and the walker starts over.
  logic load_commit;
  assign load_commit = loading_r && (stage_r == S_EMPTY);

  // Staging as seen by this cycle's update
  logic   write_back;
  logic   stage_open;
  logic   stage_ordered;
  waddr_t stage_word;

  always_comb begin
    write_back = (stage_r == S_BACK) && !exec_valid && !direct_valid_r && !leaf_busy && quiet;
    stage_open = ((stage_r == S_DRAIN) || ((stage_r == S_BACK) && !write_back) || load_commit);
    stage_ordered = (stage_r == S_DRAIN) || load_commit;
    stage_word = load_commit ? take_word_r : stage_word_r;
  end

  // Placement
  // Every block outside the view is above its last entry, so an update block
  // at or below some entry of the view is queued when free and belongs there
  // when inserted.
  logic ins_queue;
  logic ins_stage;
  logic ins_map;
  logic rem_queue;
  logic rem_stage;
  logic rem_map;
  logic ev_stage;
  logic ev_map;

  always_comb begin
    ins_queue = upd_insert && (queue_within || (view_room && refill_only)
        || (stage_ordered && (word_of(op_block) < stage_word) && view_room));
    ins_stage = upd_insert && !ins_queue && stage_open && (word_of(op_block) == stage_word);
    ins_map = upd_insert && !ins_queue && !ins_stage;

    rem_queue = upd_remove && queue_within;
    rem_stage = upd_remove && !queue_within && stage_open && (word_of(op_block) == stage_word);
    rem_map = upd_remove && !queue_within && !rem_stage;

    ev_stage = evict_valid && stage_open && (word_of(evict_block) == stage_word);
    ev_map = evict_valid && !ev_stage;
  end

  // Bitmap operation of this cycle
  logic   map_valid;
  upd_e   map_kind;
  block_t map_block;
  logic   upd_cached;
  logic   evict_cached;

  always_comb begin
    map_valid = (ins_map || rem_map || ev_map) && quiet;
    map_kind  = rem_map ? UPD_REMOVE : UPD_INSERT;
    map_block = ev_map ? evict_block : op_block;
  end

  // Early reads
  // The map reads the probe word of every free that reaches it, and a probe
  // in X1 follows its early read two cycles later.
  logic   ahead_read;
  waddr_t ahead_word;

  assign ahead_read = !TOP_ORDER && quiet && i_ahead.valid && (i_ahead.order <= order_t'(ORDER));
  assign ahead_word = word_of(block_t'(i_ahead.page >> ORDER));

  // Leaf read port
  // The port is given out two cycles before the nominal cycle, to the early
  // read first, then a take, then a read-modify-write. A take or
  // read-modify-write needs no probe in its nominal cycle or two cycles
  // before, which the early read and the probe of this cycle tell. We use the
  // probe itself rather than the early read two cycles ago, so a read whose
  // free never fires blocks only its own port cycle. The rest of the rules is
  // checked again in the nominal cycle, because updates and pending entries
  // may arrive in between. A read-modify-write below the top order also waits
  // for a nominal cycle without an update.
  logic   propose_ok;
  logic   rmw_confirm_ok;
  logic   take_start;
  waddr_t candidate;
  logic   rmw_propose;
  block_t rmw_block;
  logic   walk_idle;
  logic   walk_start_ok;
  logic   walk_take_ok;
  logic   walk_drop;

  assign propose_ok = quiet && !leaf_busy && !ahead_read && !i_probe_valid;
  assign rmw_confirm_ok = quiet && !i_probe_valid && !cache_valid_r && !leaf_busy
      && (TOP_ORDER || !i_upd.valid);

  always_comb begin
    leaf_rd_en   = ahead_read || take_start || rmw_propose;
    leaf_rd_addr = ahead_word;
    if (!ahead_read && take_start) begin
      leaf_rd_addr = candidate;
    end else if (!ahead_read && rmw_propose) begin
      leaf_rd_addr = word_of(rmw_block);
    end
  end

  // Leaf write port
  // At most one write per cycle. A write-back waits for a cycle without a
  // read-modify-write or direct write, and a direct write never meets a
  // read-modify-write because none starts while the probe cache is live.
  word_t  leaf_old;
  word_t  modify_base;
  upd_e   modify_kind;
  block_t modify_block;
  word_t  modified;

  always_comb begin
    modify_base  = exec_valid ? leaf_rd_data : direct_data_r;
    modify_kind  = exec_valid ? exec_kind : direct_kind_r;
    modify_block = exec_valid ? exec_block : direct_block_r;
    modified     = apply_op(modify_base, modify_kind, modify_block);

    leaf_wr_en   = 1'b0;
    leaf_wr_addr = stage_word_r;
    leaf_wr_data = stage_bits_r;
    leaf_old     = '0;
    if (quiet) begin
      if (load_commit) begin
        leaf_wr_en   = 1'b1;
        leaf_wr_addr = take_word_r;
        leaf_wr_data = '0;
        leaf_old     = leaf_rd_data;
      end else if (exec_valid || direct_valid_r) begin
        leaf_wr_en   = 1'b1;
        leaf_wr_addr = word_of(modify_block);
        leaf_wr_data = modified;
        leaf_old     = modify_base;
      end else if (write_back && (stage_bits_r != '0)) begin
        leaf_wr_en = 1'b1;
      end
    end
    leaf_change  = leaf_wr_en && ((|leaf_old) != (|leaf_wr_data));
    leaf_nonzero = |leaf_wr_data;
  end

  tkv_bank_ram #(
      .DEPTH   (LEAF_WORDS),
      .WR_PORTS(1),
      .LEAD    (2)
  ) u_leaf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (clear_r),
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
      .i_clear         (clear_r),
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
  narrow_t propose_narrow;
  narrow_t exec_narrow;

  assign rmw_block  = block_t'(propose_narrow);
  assign exec_block = block_t'(exec_narrow);

  tkv_free_pending #(
      .BLOCK_W      (BLOCK_W),
      .DEPTH        (PB_DEPTH),
      .HEADROOM     (PB_HEADROOM),
      .EXEC_WITH_OPS(TOP_ORDER)
  ) u_pending (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_quiet         (quiet),
      .i_op_insert     (ins_map && quiet),
      .i_op_remove     (rem_map && quiet),
      .i_op_evict      (ev_map && quiet),
      .i_upd_block     (narrow_t'(op_block)),
      .i_upd_cached    (upd_cached),
      .i_evict_block   (narrow_t'(evict_block)),
      .i_evict_cached  (evict_cached),
      .o_direct        (pending_direct),
      .i_propose_ok    (propose_ok && !take_start),
      .o_propose       (rmw_propose),
      .o_propose_block (propose_narrow),
      .i_confirm_ok    (rmw_confirm_ok),
      .o_exec_valid    (exec_valid),
      .o_exec_kind     (exec_kind),
      .o_exec_block    (exec_narrow),
      .i_probe_block   (narrow_t'(probe_block)),
      .o_probe_insert  (pending_probe_insert),
      .o_probe_remove  (pending_probe_remove),
      .o_insert_pending(pending_insert),
      .o_empty         (pending_empty),
      .o_high          (pending_high),
      .i_soon_adds     (soon_adds),
      .o_high_soon     (pending_high_soon)
  );

  // Refill walker
  // A take is proposed in p and confirmed in its nominal cycle T = p+2 under
  // the rules of T, and a bitmap insert below its word in p to T cancels it,
  // because the walker saw none of those. A cancelled take drops the walker
  // and the younger take in flight, and the walker starts again from the top.
  logic         take_kill_any;
  logic   [1:0] take_flight_r;
  logic   [1:0] take_flight_nxt;
  logic   [1:0] take_killed_r;
  logic   [1:0] take_killed_nxt;
  waddr_t [1:0] take_flight_word_r;
  logic   [2:0] take_kill;
  logic         take_confirm;
  logic         take_fail;

  always_comb begin
    walk_start_ok = (stage_r == S_EMPTY) && !loading_r && view_room && !refill_only
        && !pending_insert && !(direct_valid_r && (direct_kind_r == UPD_INSERT))
        && !levels_set_pending;
    walk_take_ok = propose_ok && (stage_r == S_EMPTY) && pending_empty;
    walk_drop = !view_room || (stage_r == S_BACK) || refill_only || (loading_r && !load_commit);
  end

  always_comb begin
    // Inserts of this cycle below the words in flight, kept off the placement
    take_kill_any = upd_insert;
    take_kill[0] = take_kill_any && (word_of(op_block) < candidate);
    take_kill[1] = take_kill_any && (word_of(op_block) < take_flight_word_r[0]);
    take_kill[2] = take_kill_any && (word_of(op_block) < take_flight_word_r[1]);

    take_confirm = take_flight_r[1] && !take_killed_r[1] && !take_kill[2] && !walk_drop && quiet
        && !leaf_busy && !i_probe_valid && !cache_valid_r && (stage_r == S_EMPTY)
        && pending_empty && !i_upd.valid;
    take_fail = take_flight_r[1] && !take_confirm;
  end

  always_comb begin
    take_flight_nxt = {take_flight_r[0], take_start};
    take_killed_nxt = {take_killed_r[0] || take_kill[1], take_kill[0]};
    if (walk_drop || take_fail || !quiet) begin
      take_flight_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_flight_r <= '0;
    end else begin
      take_flight_r <= take_flight_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    take_killed_r <= take_killed_nxt;
    take_flight_word_r <= {take_flight_word_r[0], candidate};
  end

  // Bitmap inserts reach the walker one cycle late. No take starts in the
  // cycle of an update, so the walker still checks every insert before its
  // next take, and the read address no longer waits for the placement.
  logic   walk_insert_r;
  waddr_t walk_insert_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_insert_r <= 1'b0;
    end else begin
      walk_insert_r <= map_valid && (map_kind == UPD_INSERT);
    end
  end

  always_ff @(posedge i_clk) begin
    walk_insert_word_r <= word_of(map_block);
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
      .i_drop        (walk_drop || take_fail),
      .i_insert_valid(walk_insert_r),
      .i_insert_word (walk_insert_word_r),
      .o_rd_en       (walk_rd_en),
      .o_rd_level    (walk_rd_level),
      .o_rd_addr     (walk_rd_addr),
      .i_rd_grant    (walk_grant),
      .i_rd_data     (walk_rd_data),
      .o_take        (take_start),
      .o_take_word   (candidate),
      .o_idle        (walk_idle)
  );

  // Staging and refill register
  // The lowest staged block goes into the refill register and is appended to
  // the back of the queue in the next cycle, so the leaf search ends in a
  // flop. Nothing can hold the register, so it is loaded only when the queue
  // keeps room for it after this cycle's changes.
  logic    drain;
  word_t   stage_base;
  block_t  stage_op_block;
  word_t   stage_op_mask;
  word_t   stage_bits_op;
  narrow_t drain_block;
  qcount_t queue_after;
  logic    room_after;

  assign q_app_valid = refill_valid_r && quiet;
  assign q_app_block = refill_block_r;

  always_comb begin
    stage_base = load_commit ? leaf_rd_data : stage_bits_r;
    stage_op_block = ev_stage ? evict_block : op_block;
    stage_op_mask = bit_mask(bit_of(stage_op_block));
    stage_bits_op = stage_base;
    if (ins_stage || ev_stage) begin
      stage_bits_op = stage_bits_op | stage_op_mask;
    end
    if (rem_stage) begin
      stage_bits_op = stage_bits_op & ~stage_op_mask;
    end

    // Room in the view after an insert, a remove or a pop of this cycle. An
    // insert into a full view evicts, so it leaves the count as it is.
    room_after = (view_count < qcount_t'(QDEPTH - 1))
        || ((view_count == qcount_t'(QDEPTH - 1)) && !ins_queue)
        || rem_queue || (!i_upd.valid && (i_pop_n != '0));

    // A loaded word hands its first block to the refill register in the load
    // cycle
    drain = (load_commit || (stage_r == S_DRAIN)) && (stage_base != '0) && !ins_stage
        && !rem_stage && !ev_stage && room_after && !i_tail_valid && quiet;
    drain_block = narrow_t'(block_at(stage_word, first_set(stage_base)));

    stage_bits_nxt = drain ? (stage_base & (stage_base - 1'b1)) : stage_bits_op;
    stage_word_nxt = stage_word;

    queue_after = queue_count - qcount_t'(i_upd.valid ? '0 : i_pop_n) + qcount_t'(q_app_valid)
        + qcount_t'(i_tail_valid)
        + qcount_t'(ins_queue && !evict_valid) - qcount_t'(rem_queue);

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

  narrow_t [QDEPTH-1:0] queue_narrow;
  narrow_t              evict_narrow;

  always_comb begin
    for (int i = 0; i < QDEPTH; i++) begin
      queue_block[i] = block_t'(queue_narrow[i]);
    end
    evict_block = block_t'(evict_narrow);
  end

  tkv_free_queue #(
      .BLOCK_W(BLOCK_W)
  ) u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear_r),
      .i_pop_n      (i_upd.valid ? '0 : i_pop_n),
      .i_ins_valid  (ins_queue && quiet),
      .i_rem_valid  (rem_queue && quiet),
      .i_op_block   (narrow_t'(op_block)),
      .o_op_within  (queue_within),
      .i_app_valid  (q_app_valid),
      .i_app_block  (q_app_block),
      .i_tail_valid (i_tail_valid && quiet),
      .i_tail_block (tail_block),
      .o_block      (queue_narrow),
      .o_count      (queue_count),
      .o_evict_valid(evict_valid),
      .o_evict_block(evict_narrow)
  );

  // Blocks outside the queue
  // The refill register counts here until its append. One block can enter and
  // up to two can leave in a cycle (a remove from the bitmap next to an
  // append), so the change is a small signed step added once.
  logic [2:0] rest_step;

  always_comb begin
    rest_step = 3'(ins_stage || ins_map || ev_stage || ev_map) - 3'(rem_stage || rem_map)
        - 3'(q_app_valid);
    rest_nxt = clear_r ? '0 : rest_r + {{(TKV_FREE_W - 3) {rest_step[2]}}, rest_step};
  end

  // Probe answer
  tkv_free_probe #(
      .BLOCK_W(BLOCK_W),
      .LEAF_AW(LEAF_AW)
  ) u_probe (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_quiet         (quiet),
      .i_probe_valid   (i_probe_valid),
      .i_probe_block   (probe_block),
      .i_queue_block   (queue_block),
      .i_queue_count   (queue_count),
      .i_refill_valid  (refill_valid_r),
      .i_refill_block  (refill_block_r),
      .i_stage_live    (stage_r != S_EMPTY),
      .i_stage_word    (stage_word_r),
      .i_stage_bits    (stage_bits_r),
      .i_load_commit   (load_commit),
      .i_take_word     (take_word_r),
      .i_leaf_rd_data  (leaf_rd_data),
      .i_pending_insert(pending_probe_insert),
      .i_pending_remove(pending_probe_remove),
      .i_direct_valid  (direct_valid_r),
      .i_direct_kind   (direct_kind_r),
      .i_direct_block  (direct_block_r),
      .i_upd_valid     (i_upd.valid),
      .i_upd_kind      (i_upd.kind),
      .i_upd_block     (op_block),
      .i_leaf_wr_en    (leaf_wr_en),
      .i_leaf_wr_addr  (leaf_wr_addr),
      .i_leaf_wr_data  (leaf_wr_data),
      .o_probe_free    (o_probe_free),
      .o_probe_valid   (probe_valid_r),
      .o_cache_valid   (cache_valid_r),
      .i_evict_block   (evict_block),
      .o_upd_cached    (upd_cached),
      .o_evict_cached  (evict_cached),
      .o_direct_data   (direct_data_nxt)
  );

  // Busy and idle
  always_comb begin
    clearing_nxt = clear_r || (clearing_r && (leaf_busy || levels_busy));
    busy_nxt = clearing_nxt || pending_high;
  end

  // Busy two cycles ahead
  // Below the top order every update follows a probe of its word two cycles
  // earlier, so the probes of this cycle and the one before bound the
  // operations that can still enter the pending buffer before the cycle after
  // next. The top order is never probed and counts both.
  logic busy_soon_r;
  logic busy_soon_nxt;

  always_comb begin
    soon_adds = TOP_ORDER ? 2'd2 : 2'(probe_valid_r) + 2'(i_probe_valid);
    busy_soon_nxt = clearing_nxt || pending_high_soon;
  end

  // The leaf and summary RAMs are busy only while clearing_r is set, so busy_r
  // covers them. The idle flag lags the map by one cycle.
  logic idle_r;
  logic idle_now;

  assign idle_now = quiet && leaf_empty && walk_idle && (stage_r == S_EMPTY) && pending_empty
      && !direct_valid_r && (take_flight_r == '0) && !loading_r
      && !levels_pending && !refill_valid_r && (!queue_room || (rest_r == '0));

  assign o_busy = busy_r;
  assign o_busy_soon = busy_soon_r;
  assign o_refill = refill_valid_r;
  assign o_idle = idle_r;

  assign o_queue_block = queue_block;
  assign o_queue_count = queue_count;

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b0;
      clearing_r <= 1'b0;
      busy_r <= 1'b0;
      busy_soon_r <= 1'b1;
      idle_r <= 1'b0;
      rest_r <= '0;
      loading_r <= 1'b0;
      stage_r <= S_EMPTY;
      direct_valid_r <= 1'b0;
      refill_valid_r <= 1'b0;
    end else begin
      clear_r <= i_clear;
      clearing_r <= clearing_nxt;
      busy_r <= busy_nxt;
      busy_soon_r <= busy_soon_nxt;
      idle_r <= idle_now;
      rest_r <= rest_nxt;
      loading_r <= take_confirm;
      stage_r <= stage_nxt;
      direct_valid_r <= pending_direct && quiet;
      refill_valid_r <= drain;
    end
  end

  always_ff @(posedge i_clk) begin
    take_word_r <= take_flight_word_r[1];
    stage_word_r <= stage_word_nxt;
    stage_bits_r <= stage_bits_nxt;
    direct_kind_r <= map_kind;
    direct_block_r <= map_block;
    direct_data_r <= direct_data_nxt;
    refill_block_r <= drain_block;
  end

`ifndef SYNTHESIS
  if (ORDER >= MAX_ORDER) begin : g_bad_order
    $error("ORDER must be below MAX_ORDER");
  end
  if (PAGE_BITS < 2 * TKV_WORD_BITS_W) begin : g_bad_pages
    $error("NUM_PAGES must be at least 4096");
  end

  // Micro-op rules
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

  a_tail_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tail_valid |-> ((qcount_t'(i_pop_n) == queue_count) && queue_room && (rest_r == '0)))
  else $error("split tail into a map that its pop does not empty");

  // The upper block bits are dropped at the ports, so they must be zero
  a_block_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_upd.valid || (32'(i_upd.block) < NUM_BLOCKS))
      && (!i_probe_valid || (32'(i_probe_block) < NUM_BLOCKS))
      && (!i_tail_valid || (32'(i_tail_block) < NUM_BLOCKS))
      && (!i_ahead.valid || (32'(i_ahead.page) < NUM_PAGES)))
  else $error("update, probe, tail or early read beyond the map");

  a_no_op_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clear || clear_r || clearing_r) |-> !(i_upd.valid || i_probe_valid || i_tail_valid
          || (i_pop_n != '0)))
  else $error("micro-op during a clear");

  a_no_ahead_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clear || clear_r || clearing_r) |-> !i_ahead.valid)
  else $error("early read during a clear");

  // Every probe follows the early read of its free two cycles before
  logic   [1:0] ahead_valid_r;
  block_t [1:0] ahead_block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_valid_r <= '0;
    end else begin
      ahead_valid_r <= {ahead_valid_r[0], i_ahead.valid && (i_ahead.order <= order_t'(ORDER))};
    end
    ahead_block_r <= {ahead_block_r[0], block_t'(i_ahead.page >> ORDER)};
  end

  a_probe_after_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_probe_valid |-> (ahead_valid_r[1] && ((ahead_block_r[1] ^ block_t'(1)) == i_probe_block)))
  else $error("probe of block %0d without the early read of its free", i_probe_block);

  if (TOP_ORDER) begin : g_top_checks
    a_top_not_probed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_probe_valid)
    else $error("probe of the top order, which reads no early word");
  end

  // Busy two cycles ahead
  // The promise holds for every cycle whose next two cycles bring no clear and,
  // below the top order, no update without a probe of the map two cycles
  // before it. The initializer's inserts break that rule, but they never fill
  // the pending buffer past two entries.
  logic [1:0] probe_hist_r;
  logic [1:0] soon_hist_r;
  logic [1:0] kept_hist_r;
  logic       busy_last_r;
  logic [1:0] settled_r;
  logic       rules_kept;

  assign rules_kept = !clear_r && (TOP_ORDER || !i_upd.valid || probe_hist_r[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else if (settled_r != '1) begin
      settled_r <= settled_r + 1'b1;
    end
    probe_hist_r <= {probe_hist_r[0], i_probe_valid};
    soon_hist_r  <= {soon_hist_r[0], o_busy_soon};
    kept_hist_r  <= {kept_hist_r[0], rules_kept};
    busy_last_r  <= o_busy;
  end

  a_busy_soon_promise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((settled_r == '1) && !soon_hist_r[1] && (kept_hist_r == '1)) |-> (!busy_last_r && !o_busy))
  else $error("busy-soon low, but o_busy rose in one of the next two cycles");

  // Below the top order the chain build's free bound needs the flag exact in a
  // drain with no probes
  if (!TOP_ORDER) begin : g_busy_soon_exact
    logic       probe_third_r;
    logic [2:0] ahead_hist_r;
    logic       clearing_last_r;

    always_ff @(posedge i_clk) begin
      probe_third_r <= probe_hist_r[1];
      ahead_hist_r <= {ahead_hist_r[1:0], i_ahead.valid && (i_ahead.order <= order_t'(ORDER))};
      clearing_last_r <= clearing_r;
    end

    a_busy_soon_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((settled_r == '1) && !probe_hist_r[1] && !probe_third_r && !ahead_hist_r[2]
            && kept_hist_r[0] && !clearing_last_r) |-> (soon_hist_r[0] == o_busy))
    else $error("busy-soon differs from the next o_busy in a drain without probes");
  end

  a_ram_busy_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (leaf_busy || levels_busy) |-> clearing_r)
  else $error("leaf or summary RAM busy outside a clear");

  a_one_leaf_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {exec_valid, load_commit, direct_valid_r}
  ))
  else $error("two leaf writes in one cycle");

  // Reference set of free blocks
  // We keep one bit per block from the micro-ops alone and check the map's
  // places against it. The bitmap itself is only seen through probe reads.
  localparam int unsigned BLOCK_AW = (NUM_BLOCKS > 1) ? $clog2(NUM_BLOCKS) : 1;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BLOCK_AW-1:0] index_of(block_t block);
    return BLOCK_AW'(block);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic shadow_r[NUM_BLOCKS];
  rest_t shadow_count_r;
  logic place_hit_r;

  always_ff @(posedge i_clk) begin
    place_hit_r <= u_probe.probe_queue || u_probe.probe_refill
        || (u_probe.probe_stage && !write_back) || u_probe.probe_take;
  end

  logic shadow_valid_r;
  logic expect_free_r;
  logic expect_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= 1'b0;
      expect_valid_r <= 1'b0;
    end else begin
      expect_valid_r <= i_probe_valid && quiet && shadow_valid_r;
      if (i_probe_valid) begin
        expect_free_r <= (i_upd.valid && (i_upd.block == i_probe_block)) ? upd_insert
            : shadow_r[index_of(i_probe_block)];
      end
      if (clear_r) begin
        shadow_valid_r <= 1'b1;
        shadow_count_r <= '0;
        for (int b = 0; b < NUM_BLOCKS; b++) begin
          shadow_r[b] <= 1'b0;
        end
      end else if (shadow_valid_r) begin
        if (i_upd.valid) begin
          shadow_r[index_of(op_block)] <= upd_insert;
          shadow_count_r <= upd_insert ? shadow_count_r + 1'b1 : shadow_count_r - 1'b1;
        end else begin
          for (int i = 0; i < QDEPTH; i++) begin
            if (qcount_t'(i) < qcount_t'(i_pop_n)) begin
              shadow_r[index_of(queue_block[i])] <= 1'b0;
            end
          end
          if (i_tail_valid) begin
            shadow_r[index_of(i_tail_block)] <= 1'b1;
          end
          shadow_count_r <= shadow_count_r - rest_t'(i_pop_n) + rest_t'(i_tail_valid);
        end
      end
    end
  end

  logic queue_all_free;
  logic queue_not_staged;
  logic stage_above;
  logic pending_above;
  logic pending_off_stage;

  always_comb begin
    queue_all_free   = 1'b1;
    queue_not_staged = 1'b1;
    for (int i = 0; i < QDEPTH; i++) begin
      if (qcount_t'(i) < queue_count) begin
        if (!shadow_r[index_of(queue_block[i])]) begin
          queue_all_free = 1'b0;
        end
        if ((stage_r != S_EMPTY) && (word_of(
                queue_block[i]
            ) == stage_word_r) && stage_bits_r[bit_of(
                queue_block[i]
            )]) begin
          queue_not_staged = 1'b0;
        end
      end
    end

    stage_above = (stage_r == S_EMPTY) || (stage_bits_r == '0) || (queue_count == '0)
        || (queue_block[qindex_t'(queue_count-1'b1)]
            < block_at(stage_word_r, first_set(stage_bits_r)));

    pending_above = 1'b1;
    pending_off_stage = 1'b1;
    for (int i = 0; i < PB_DEPTH; i++) begin
      if (u_pending.valid_r[i] && (u_pending.kind_r[i] == UPD_INSERT) && (queue_count != '0)
          && !(queue_block[qindex_t'(queue_count-1'b1)] < block_t'(u_pending.block_r[i]))) begin
        pending_above = 1'b0;
      end
      if (u_pending.valid_r[i] && (stage_r != S_EMPTY) && (word_of(
              block_t'(u_pending.block_r[i])
          ) == stage_word_r)) begin
        pending_off_stage = 1'b0;
      end
    end
    if ((queue_count != '0) && exec_valid && (exec_kind == UPD_INSERT)
        && !(queue_block[qindex_t'(queue_count-1'b1)] < exec_block)) begin
      pending_above = 1'b0;
    end
    if ((queue_count != '0) && direct_valid_r && (direct_kind_r == UPD_INSERT)
        && !(queue_block[qindex_t'(queue_count-1'b1)] < direct_block_r)) begin
      pending_above = 1'b0;
    end
  end

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shadow_valid_r |-> (shadow_count_r == rest_t'(queue_count) + rest_r))
  else $error("map holds %0d blocks, queue %0d plus rest %0d", shadow_count_r, queue_count, rest_r);

  a_probe_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expect_valid_r |-> (o_probe_free
      == expect_free_r))
  else $error("probe answered %0d, the map's own free set says %0d", o_probe_free, expect_free_r);

  a_queue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_valid_r |-> queue_all_free)
  else $error("queue entry that is not free");

  a_refill_not_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (refill_valid_r && (stage_r != S_EMPTY) && (stage_word_r == word_of(
      block_t'(refill_block_r)
  ))) |-> !stage_bits_r[bit_of(
      block_t'(refill_block_r)
  )])
  else $error("refill block %0d is also staged", refill_block_r);

  a_queue_not_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_not_staged)
  else $error("block both queued and staged");

  a_pending_off_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_off_stage)
  else $error("pending bit operation on the staged word");

  a_probe_one_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (probe_valid_r && !u_probe.probe_upd_r) |-> !(leaf_rd_data[u_probe.probe_bit_r]
          && place_hit_r && !u_probe.probe_removed_r))
  else $error("probed block both in the bitmap and queued, staged or pending");

  // The bitmap is seen only through probe reads, so we check it there
  logic   probe_last_valid_r;
  block_t probe_last_r;
  block_t probe_block_r;

  always_ff @(posedge i_clk) begin
    probe_last_valid_r <= (queue_count != '0);
    probe_last_r <= queue_block[qindex_t'(queue_count-1'b1)];
    probe_block_r <= i_probe_block;
  end

  a_probe_bitmap_above :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (probe_valid_r && !u_probe.probe_upd_r && leaf_rd_data[u_probe.probe_bit_r]
          && !u_probe.probe_removed_r
          && probe_last_valid_r) |-> (probe_last_r < probe_block_r))
  else $error("bitmap block %0d at or below the last queue entry", probe_block_r);

  a_pending_above_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_above)
  else $error("pending bitmap insert below the queue");

  a_stage_above_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_above)
  else $error("staged block below the queue");

  a_rest_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rest_r == '0) |-> (((stage_bits_r == '0) || (stage_r == S_EMPTY)) && !refill_valid_r))
  else $error("staged or refill blocks with an empty rest count");

  // Refill register
  // The register sits between the queue and everything else outside it, and
  // it never waits, so its block is appended or removed in the next cycle.
  logic refill_below_pending;

  always_comb begin
    refill_below_pending = 1'b1;
    for (int i = 0; i < PB_DEPTH; i++) begin
      if (u_pending.valid_r[i] && (u_pending.kind_r[i] == UPD_INSERT)
          && !(refill_block_r < u_pending.block_r[i])) begin
        refill_below_pending = 1'b0;
      end
    end
    if (exec_valid && (exec_kind == UPD_INSERT) && !(block_t'(refill_block_r) < exec_block)) begin
      refill_below_pending = 1'b0;
    end
    if (direct_valid_r && (direct_kind_r == UPD_INSERT)
        && !(block_t'(refill_block_r) < direct_block_r)) begin
      refill_below_pending = 1'b0;
    end
  end

  a_refill_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (shadow_valid_r && refill_valid_r) |-> shadow_r[index_of(
      block_t'(refill_block_r)
  )])
  else $error("refill block %0d is not free", refill_block_r);

  a_refill_above_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (refill_valid_r && (queue_count != '0))
          |-> (queue_block[qindex_t'(queue_count-1'b1)] < block_t'(refill_block_r)))
  else $error("refill block %0d at or below the last queue entry", refill_block_r);

  a_refill_below_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (refill_valid_r && (stage_r != S_EMPTY) && (stage_bits_r != '0))
          |-> (block_t'(refill_block_r) < block_at(
      stage_word_r, first_set(stage_bits_r)
  )))
  else $error("refill block %0d at or above a staged block", refill_block_r);

  a_refill_below_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refill_valid_r |-> refill_below_pending)
  else $error("refill block %0d at or above a pending insert", refill_block_r);

  a_refill_not_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refill_valid_r |-> (stage_r != S_BACK))
  else $error("refill register loaded while the staging goes back");

  a_refill_appended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (refill_valid_r && quiet) |-> (q_app_valid && queue_room && !i_tail_valid))
  else $error("refill register not appended in the cycle after its load");

  a_remove_from_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rem_stage |-> stage_base[bit_of(
      op_block
  )])
  else $error("remove of block %0d that is not staged", op_block);
`endif

endmodule
