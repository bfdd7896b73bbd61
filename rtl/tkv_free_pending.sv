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
    input logic i_op_valid,
    input upd_e i_op_kind,
    input logic [BLOCK_W-1:0] i_op_block,
    input logic i_op_cached,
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

  // Cancel, direct or enqueue
  logic    [DEPTH-1:0] cancel_hit;
  logic    [DEPTH-1:0] free_slot;
  logic                cancel;
  logic                enqueue;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      cancel_hit[i] = i_op_valid && valid_r[i] && (block_r[i] == i_op_block)
          && (kind_r[i] != i_op_kind);
    end
    cancel = |cancel_hit;
    o_direct = i_op_valid && !cancel && i_op_cached;
    enqueue = i_op_valid && !cancel && !i_op_cached;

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
          kind_nxt[i]  = i_op_kind;
          block_nxt[i] = i_op_block;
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
  pb_count_t count_nxt;

  always_comb begin
    count_nxt = '0;
    for (int i = 0; i < DEPTH; i++) begin
      count_nxt = count_nxt + pb_count_t'(valid_nxt[i]);
    end
    o_high  = (count_nxt > pb_count_t'(DEPTH - HEADROOM));
    o_empty = (valid_r == '0) && !exec_valid_r;
  end

  // Fill level after the next cycle
  // The caller counts the operations that may still arrive, and the entry
  // proposed in the cycle before starts in the next one unless a clear stops
  // it, because its proposal already saw the port free of probes.
  logic start_next;

  always_comb begin
    start_next = |(flight_r[0] & ~cancel_hit);
    o_high_soon = (count_nxt + pb_count_t'(i_soon_adds))
        > (pb_count_t'(DEPTH - HEADROOM) + pb_count_t'(start_next));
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
      if (enqueue && valid_r[i] && (block_r[i] == i_op_block) && !cancel_hit[i]) begin
        twin = 1'b1;
      end
    end
  end

  a_no_twin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !twin)
  else $error("second pending operation of the same kind on block %0d", i_op_block);
`endif

endmodule
