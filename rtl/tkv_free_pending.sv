// Pending bitmap operations of one free map
//
// A bit operation whose leaf word was not read by a probe two cycles earlier
// waits here for a read-modify-write slot on the leaf port. A remove that
// meets a pending insert of the same block cancels both, so an evicted block
// that has not reached the bitmap yet is still free state. The leaf reads two
// cycles ahead, so the lowest entry that is not in flight is proposed with its
// read address, and two cycles later its read-modify-write starts if the map
// confirms it, or the proposal is dropped. Up to two entries are in flight,
// and they stay in the buffer until they start. Unless EXEC_WITH_OPS is set,
// the confirmation never comes in a cycle with a new operation, so a start
// does not wait for the cancel compare. Blocks are BLOCK_W bits wide.
module tkv_free_pending
  import tkv_pkg::*;
#(
    parameter int unsigned BLOCK_W       = TKV_PAGE_W,
    parameter int unsigned DEPTH         = 8,
    parameter int unsigned HEADROOM      = 5,
    // A start may share its cycle with a new operation
    parameter bit          EXEC_WITH_OPS = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_quiet,
    input logic i_op_insert,
    input logic i_op_remove,
    input logic i_op_evict,
    input logic [BLOCK_W-1:0] i_upd_block,
    input logic i_upd_cached,
    input logic [BLOCK_W-1:0] i_evict_block,
    input logic i_evict_cached,
    output logic o_direct,
    input logic i_propose_ok,
    output logic o_propose,
    output logic [BLOCK_W-1:0] o_propose_block,
    input logic i_confirm_ok,
    output logic o_exec_valid,
    output upd_e o_exec_kind,
    output logic [BLOCK_W-1:0] o_exec_block,
    input logic [BLOCK_W-1:0] i_probe_block,
    output logic o_probe_insert,
    output logic o_probe_remove,
    output logic o_insert_pending,
    output logic o_empty,
    output logic o_high,
    input logic [1:0] i_soon_adds,
    output logic o_high_soon
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [BLOCK_W-1:0] pblock_t;

  typedef logic [COUNT_W-1:0] pb_count_t;

  logic    [DEPTH-1:0] valid_r;
  logic    [DEPTH-1:0] valid_nxt;
  upd_e    [DEPTH-1:0] kind_r;
  upd_e    [DEPTH-1:0] kind_nxt;
  pblock_t [DEPTH-1:0] block_r;
  pblock_t [DEPTH-1:0] block_nxt;

  logic                exec_valid_r;
  upd_e                exec_kind_r;
  upd_e                exec_kind_nxt;
  pblock_t             exec_block_r;
  pblock_t             exec_block_nxt;

  // Operation of this cycle
  logic                op_valid;
  upd_e                op_kind;
  pblock_t             op_block;

  always_comb begin
    op_valid = i_op_insert || i_op_remove || i_op_evict;
    op_kind  = i_op_remove ? UPD_REMOVE : UPD_INSERT;
    op_block = i_op_evict ? i_evict_block : i_upd_block;
  end

  // Cancels of each candidate
  // An insert or an eviction cancels a pending remove of its block, and a
  // remove a pending insert.
  logic [DEPTH-1:0] cancel_ins;
  logic [DEPTH-1:0] cancel_rem;
  logic [DEPTH-1:0] cancel_ev;
  logic [DEPTH-1:0] cancel_hit;
  logic [DEPTH-1:0] free_slot;
  logic             cancel;
  logic             enqueue;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      cancel_ins[i] = valid_r[i] && (block_r[i] == i_upd_block) && (kind_r[i] == UPD_REMOVE);
      cancel_rem[i] = valid_r[i] && (block_r[i] == i_upd_block) && (kind_r[i] == UPD_INSERT);
      cancel_ev[i] = valid_r[i] && (block_r[i] == i_evict_block) && (kind_r[i] == UPD_REMOVE);
      cancel_hit[i] = (i_op_insert && cancel_ins[i]) || (i_op_remove && cancel_rem[i])
          || (i_op_evict && cancel_ev[i]);
    end
    cancel = |cancel_hit;
    o_direct = (i_op_insert && !(|cancel_ins) && i_upd_cached)
        || (i_op_remove && !(|cancel_rem) && i_upd_cached)
        || (i_op_evict && !(|cancel_ev) && i_evict_cached);
    enqueue = op_valid && !cancel && !o_direct;

    free_slot = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (!valid_r[i]) begin
        free_slot = '0;
        free_slot[i] = 1'b1;
      end
    end
  end

  // Proposal
  // In-flight entries are marked one-hot. A cancel drops the mark of its
  // entry, so a slot that is freed and loaded again is never started from an
  // older proposal.
  logic [DEPTH-1:0] flight_r[2];
  logic [DEPTH-1:0] ready;
  logic [DEPTH-1:0] pick;

  always_comb begin
    ready = valid_r & ~cancel_hit & ~flight_r[0] & ~flight_r[1];
    pick  = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (ready[i]) begin
        pick = '0;
        pick[i] = 1'b1;
      end
    end
    o_propose = i_propose_ok && (|ready);
    o_propose_block = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (pick[i]) begin
        o_propose_block = block_r[i];
      end
    end
  end

  // Read-modify-write start
  logic [DEPTH-1:0] due;
  logic             exec_start;

  always_comb begin
    due = flight_r[1] & valid_r;
    if (EXEC_WITH_OPS) begin
      due = due & ~cancel_hit;
    end
    exec_start = i_confirm_ok && (|due);

    exec_block_nxt = exec_block_r;
    exec_kind_nxt = exec_kind_r;
    for (int i = 0; i < DEPTH; i++) begin
      if (due[i]) begin
        exec_block_nxt = block_r[i];
        exec_kind_nxt  = kind_r[i];
      end
    end
  end

  // Entries
  always_comb begin
    valid_nxt = valid_r & ~cancel_hit;
    if (exec_start) begin
      valid_nxt = valid_nxt & ~due;
    end
    kind_nxt  = kind_r;
    block_nxt = block_r;
    if (enqueue) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (free_slot[i]) begin
          valid_nxt[i] = 1'b1;
          kind_nxt[i]  = op_kind;
          block_nxt[i] = op_block;
        end
      end
    end
  end

  // Probe lookup
  always_comb begin
    o_probe_insert = exec_valid_r && (exec_block_r == i_probe_block) && (exec_kind_r == UPD_INSERT);
    o_probe_remove = exec_valid_r && (exec_block_r == i_probe_block) && (exec_kind_r == UPD_REMOVE);
    o_insert_pending = exec_valid_r && (exec_kind_r == UPD_INSERT);
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_r[i] && (block_r[i] == i_probe_block)) begin
        o_probe_insert = o_probe_insert || (kind_r[i] == UPD_INSERT);
        o_probe_remove = o_probe_remove || (kind_r[i] == UPD_REMOVE);
      end
      if (valid_r[i] && (kind_r[i] == UPD_INSERT)) begin
        o_insert_pending = 1'b1;
      end
    end
  end

  // Fill level
  // The map settles late in the cycle whether its update, its eviction or
  // neither is the operation. So we work out the level after this cycle for
  // each of them, from the registered entries one up for an enqueue, one down
  // for a cancel and one down for a start, and the operation selects at the
  // end. That keeps the placement out of the popcount and the compare.
  //
  // The level after the next cycle adds the operations that the caller says
  // may still arrive, less the entry proposed in the cycle before, which
  // starts in the next one unless a clear stops it, because its proposal
  // already saw the port free of probes. A cancel of that entry takes the
  // start away.
  localparam int unsigned LEVEL_W = COUNT_W + 2;
  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned CAND_NONE = 0;
  localparam int unsigned CAND_INS = 1;
  localparam int unsigned CAND_REM = 2;
  localparam int unsigned CAND_EV = 3;

  typedef logic signed [LEVEL_W-1:0] level_t;

  pb_count_t                  held;
  logic      [CANDIDATES-1:0] cand_cancel;
  logic      [CANDIDATES-1:0] cand_enqueue;
  logic      [CANDIDATES-1:0] cand_lose_start;
  logic      [CANDIDATES-1:0] cand_lose_exec;
  logic      [CANDIDATES-1:0] cand_high;
  logic      [CANDIDATES-1:0] cand_high_soon;
  level_t                     cand_after      [CANDIDATES];
  level_t                     cand_starting   [CANDIDATES];
  logic                       exec_due;
  logic                       flight_any;

  always_comb begin
    held = '0;
    for (int i = 0; i < DEPTH; i++) begin
      held = held + pb_count_t'(valid_r[i]);
    end
    exec_due = i_confirm_ok && (|(flight_r[1] & valid_r));
    flight_any = |flight_r[0];

    cand_cancel = {|cancel_ev, |cancel_rem, |cancel_ins, 1'b0};
    cand_enqueue[CAND_NONE] = 1'b0;
    cand_enqueue[CAND_INS] = !(|cancel_ins) && !i_upd_cached;
    cand_enqueue[CAND_REM] = !(|cancel_rem) && !i_upd_cached;
    cand_enqueue[CAND_EV] = !(|cancel_ev) && !i_evict_cached;
    cand_lose_start = {
      |(cancel_ev & flight_r[0]), |(cancel_rem & flight_r[0]), |(cancel_ins & flight_r[0]), 1'b0
    };
    cand_lose_exec = '0;
    if (EXEC_WITH_OPS) begin
      cand_lose_exec = {
        |(cancel_ev & flight_r[1]), |(cancel_rem & flight_r[1]), |(cancel_ins & flight_r[1]), 1'b0
      };
    end

    for (int c = 0; c < CANDIDATES; c++) begin
      cand_after[c] = level_t'(held) + level_t'(cand_enqueue[c]) - level_t'(cand_cancel[c])
          - level_t'(exec_due && !cand_lose_exec[c]);
      cand_starting[c] = level_t'(flight_any && !cand_lose_start[c]);
      cand_high[c] = (cand_after[c] > level_t'(DEPTH - HEADROOM));
      cand_high_soon[c] = (cand_after[c] + level_t'(i_soon_adds))
          > (level_t'(DEPTH - HEADROOM) + cand_starting[c]);
    end

    o_high = i_op_insert ? cand_high[CAND_INS] : i_op_remove ? cand_high[CAND_REM]
        : i_op_evict ? cand_high[CAND_EV] : cand_high[CAND_NONE];
    o_high_soon = i_op_insert ? cand_high_soon[CAND_INS] : i_op_remove ? cand_high_soon[CAND_REM]
        : i_op_evict ? cand_high_soon[CAND_EV] : cand_high_soon[CAND_NONE];
    o_empty = (valid_r == '0) && !exec_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      flight_r[0] <= '0;
      flight_r[1] <= '0;
      exec_valid_r <= 1'b0;
    end else begin
      valid_r <= i_quiet ? valid_nxt : '0;
      flight_r[0] <= (o_propose && i_quiet) ? pick : '0;
      flight_r[1] <= i_quiet ? (flight_r[0] & ~cancel_hit) : '0;
      exec_valid_r <= exec_start && i_quiet;
    end
  end

  always_ff @(posedge i_clk) begin
    kind_r <= kind_nxt;
    block_r <= block_nxt;
    exec_kind_r <= exec_kind_nxt;
    exec_block_r <= exec_block_nxt;
  end

  assign o_exec_valid = exec_valid_r;
  assign o_exec_kind  = exec_kind_r;
  assign o_exec_block = exec_block_r;

`ifndef SYNTHESIS
  if (HEADROOM > DEPTH) begin : g_bad_headroom
    $error("HEADROOM must not exceed DEPTH");
  end

  a_exec_not_cancelled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_start |-> !(|(due & cancel_hit)))
  else $error("read-modify-write started for a cancelled entry");

  a_one_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(flight_r[1]))
  else $error("two pending entries due in one cycle");

  a_flight_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (flight_r[0] & flight_r[1]) == '0)
  else $error("pending entry proposed twice while in flight");

  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enqueue |-> (free_slot != '0))
  else $error("pending buffer overflow");

  a_one_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cancel_hit))
  else $error("two pending entries cancelled by one operation");

  logic twin;

  always_comb begin
    twin = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (enqueue && valid_r[i] && (block_r[i] == op_block) && !cancel_hit[i]) begin
        twin = 1'b1;
      end
    end
  end

  a_no_twin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !twin)
  else $error("second pending operation of the same kind on block %0d", op_block);

  // The selected flags against the level counted from the next entries
  pb_count_t count_nxt;
  logic      start_next;

  always_comb begin
    count_nxt = '0;
    for (int i = 0; i < DEPTH; i++) begin
      count_nxt = count_nxt + pb_count_t'(valid_nxt[i]);
    end
    start_next = |(flight_r[0] & ~cancel_hit);
  end

  a_one_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_op_insert, i_op_remove, i_op_evict}
  ))
  else $error("two candidate operations in one cycle");

  a_high_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_high == (count_nxt > pb_count_t'(DEPTH - HEADROOM)))
  else $error("fill flag differs from the counted level %0d", count_nxt);

  a_high_soon_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_high_soon == ((count_nxt + pb_count_t'(i_soon_adds))
          > (pb_count_t'(DEPTH - HEADROOM) + pb_count_t'(start_next))))
  else $error("next-cycle fill flag differs from the counted level %0d", count_nxt);
`endif

endmodule
