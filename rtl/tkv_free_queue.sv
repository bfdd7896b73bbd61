// Sorted queue of the lowest free blocks of one order
//
// In one cycle the queue either pops up to 16 entries from the front or takes
// one sorted insert or remove, never both, because a pop and an update never
// meet on one map. The refill append goes to the back first, in any cycle
// without a tail, and the insert, the remove, the pop and the eviction all
// work on the queue with the appended block as its last entry (the view). A
// split tail comes with a pop that empties the queue, so it is written
// straight into the first entry. An insert into a full view pushes its last
// entry out on o_evict_block, which may be the appended block. Blocks are
// BLOCK_W bits wide, the block number width of the map's own order.
module tkv_free_queue
  import tkv_pkg::*;
#(
    parameter int unsigned BLOCK_W = TKV_PAGE_W
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_clear,
    input  count_t                                     i_pop_n,
    input  logic                                       i_ins_valid,
    input  logic                                       i_rem_valid,
    input  logic    [        BLOCK_W-1:0]              i_op_block,
    output logic                                       o_op_within,
    input  logic                                       i_app_valid,
    input  logic    [        BLOCK_W-1:0]              i_app_block,
    input  logic                                       i_tail_valid,
    input  logic    [        BLOCK_W-1:0]              i_tail_block,
    output logic    [TKV_QUEUE_DEPTH-1:0][BLOCK_W-1:0] o_block,
    output qcount_t                                    o_count,
    output logic                                       o_evict_valid,
    output logic    [        BLOCK_W-1:0]              o_evict_block
);

  localparam int unsigned DEPTH = TKV_QUEUE_DEPTH;
  localparam int unsigned SHIFT_STEPS = $clog2(DEPTH);

  typedef logic [BLOCK_W-1:0] qblock_t;
  typedef qblock_t [DEPTH-1:0] entries_t;

  entries_t             entry_r;
  entries_t             entry_nxt;
  qcount_t              count_r;
  qcount_t              count_nxt;

  // Valid entries as a thermometer, registered with the count
  logic     [DEPTH-1:0] valid;
  logic     [DEPTH-1:0] valid_nxt;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      valid_nxt[i] = qcount_t'(i) < count_nxt;
    end
  end

  // View with the append
  // The append only selects between registers at one index, so the update
  // block meets the view through the same compares as the queue itself.
  entries_t             view;
  logic     [DEPTH-1:0] view_valid;
  logic     [DEPTH-1:0] append_at;
  logic                 full;
  logic                 view_full;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      append_at[i]  = i_app_valid && (count_r == qcount_t'(i));
      view[i]       = append_at[i] ? i_app_block : entry_r[i];
      view_valid[i] = valid[i] || append_at[i];
    end
    full      = (count_r == qcount_t'(DEPTH));
    view_full = full || (i_app_valid && (count_r == qcount_t'(DEPTH - 1)));
  end

  // Entries below the update block
  logic [DEPTH-1:0] below;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      below[i] = view_valid[i] && (view[i] < i_op_block);
    end
    o_op_within = |(view_valid & ~below);
  end

  // Sorted insert
  // Entries below the new block keep their place, and the shifter passes
  // them through unchanged in an insert cycle, so only the moved part is
  // selected here.
  entries_t inserted;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if ((i == 0) || below[(i+DEPTH-1)%DEPTH]) begin
        inserted[i] = i_op_block;
      end else begin
        inserted[i] = view[(i+DEPTH-1)%DEPTH];
      end
    end
  end

  // Shift down
  // A pop runs through a log shifter, and a remove moves the entries from its
  // own position by one in the shifter's first step. The fifth bit of the pop
  // count only occurs with a full pop, which leaves no valid entry, so the
  // shifter ignores it.
  function automatic entries_t shift_down(entries_t data, logic [DEPTH-1:0] first_step,
                                          count_t pop_n);
    entries_t shifted;
    shifted = data;
    for (int i = 0; i + 1 < DEPTH; i++) begin
      if (first_step[i]) begin
        shifted[i] = shifted[i+1];
      end
    end
    for (int s = 1; s < SHIFT_STEPS; s++) begin
      for (int i = 0; i + (1 << s) < DEPTH; i++) begin
        if (pop_n[s]) begin
          shifted[i] = shifted[i+(1<<s)];
        end
      end
    end
    return shifted;
  endfunction

  logic     [DEPTH-1:0] first_step;
  entries_t             shifted;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      first_step[i] = i_pop_n[0] || (i_rem_valid && !below[i]);
    end
    shifted = shift_down(view, first_step, i_pop_n);
  end

  // Next state
  assign o_evict_valid = i_ins_valid && view_full;
  assign o_evict_block = view[DEPTH-1];

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_nxt[i] = (i_ins_valid && !below[i]) ? inserted[i] : shifted[i];
    end
    if (i_tail_valid) begin
      entry_nxt[0] = i_tail_block;
    end
    if (i_tail_valid) begin
      count_nxt = qcount_t'(1);
    end else begin
      count_nxt = count_r + qcount_t'(i_app_valid) + qcount_t'(i_ins_valid && !view_full)
          - qcount_t'(i_rem_valid) - qcount_t'(i_pop_n);
    end
    if (i_clear) begin
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      valid   <= '0;
    end else begin
      count_r <= count_nxt;
      valid   <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  assign o_block = entry_r;
  assign o_count = count_r;

`ifndef SYNTHESIS
  logic sorted;
  logic rem_found;

  always_comb begin
    sorted = 1'b1;
    rem_found = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if ((i + 1 < DEPTH) && valid[(i+1)%DEPTH] && !(entry_r[i] < entry_r[(i+1)%DEPTH])) begin
        sorted = 1'b0;
      end
      if (view_valid[i] && (view[i] == i_op_block)) begin
        rem_found = 1'b1;
      end
    end
  end

  a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sorted)
  else $error("free queue out of order");

  a_valid_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (DEPTH + 1)'(valid) == ((DEPTH + 1)'(1) << count_r) - 1'b1)
  else $error("valid mask does not match the count");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= qcount_t'(DEPTH))
  else $error("free queue count above its depth");

  a_pop_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qcount_t'(i_pop_n) <= count_r)
  else $error("pop of more entries than the queue holds");

  a_one_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ins_valid && i_rem_valid))
  else $error("insert and remove in one cycle");

  a_no_pop_with_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ins_valid || i_rem_valid) |-> ((i_pop_n == '0) && !i_tail_valid))
  else $error("pop or tail together with an insert or remove");

  a_insert_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_valid |-> !rem_found)
  else $error("insert of block %0d that is already queued", i_op_block);

  a_insert_full_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ins_valid && view_full) |-> o_op_within)
  else $error("insert into a full queue above its last entry");

  a_remove_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rem_valid |-> rem_found)
  else $error("remove of block %0d that is not queued", i_op_block);

  a_tail_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tail_valid |-> ((qcount_t'(i_pop_n) == count_r) && !i_app_valid && !i_ins_valid
          && !i_rem_valid))
  else $error("split tail into a queue that its pop does not empty");

  a_append_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_app_valid |-> !full)
  else $error("append to a full queue");

  a_append_above :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_app_valid && (count_r != qcount_t'(i_pop_n))) |-> (entry_r[count_r-1] < i_app_block))
  else $error("append below the last entry");

  // Block conservation
  // Every old entry that no remove, eviction or pop takes out must still be
  // queued a cycle later, together with the appended block unless it was
  // removed or evicted at once and the block that an insert or tail adds, and
  // the count must follow. With the order check above this leaves no room
  // for a lost, created or doubled block.
  entries_t             keep_block_r;
  logic     [DEPTH-1:0] keep_valid_r;
  qblock_t              added_block_r;
  logic                 added_valid_r;
  qblock_t              app_block_r;
  logic                 app_kept_r;
  qcount_t              count_expect_r;
  logic                 conserve_r;
  logic                 keep_all;
  logic                 added_found;
  logic                 app_found;

  always_ff @(posedge i_clk) begin
    conserve_r <= i_rst_n && !i_clear;
    count_expect_r <= count_r + qcount_t'(i_ins_valid) - qcount_t'(o_evict_valid)
        - qcount_t'(i_rem_valid) - qcount_t'(i_pop_n) + qcount_t'(i_app_valid)
        + qcount_t'(i_tail_valid);
    keep_block_r <= entry_r;
    for (int i = 0; i < DEPTH; i++) begin
      keep_valid_r[i] <= valid[i] && (count_t'(i) >= i_pop_n)
          && !(i_rem_valid && (entry_r[i] == i_op_block))
          && !(o_evict_valid && full && (i == DEPTH - 1));
    end
    added_valid_r <= i_ins_valid || i_tail_valid;
    added_block_r <= i_tail_valid ? i_tail_block : i_op_block;
    app_kept_r <= i_app_valid && !(i_rem_valid && (i_app_block == i_op_block))
        && !(o_evict_valid && !full);
    app_block_r <= i_app_block;
  end

  always_comb begin
    keep_all = 1'b1;
    added_found = 1'b0;
    app_found = 1'b0;
    for (int k = 0; k < DEPTH; k++) begin
      logic found;
      found = 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        if (valid[i] && (entry_r[i] == keep_block_r[k])) found = 1'b1;
      end
      if (keep_valid_r[k] && !found) keep_all = 1'b0;
      if (valid[k] && (entry_r[k] == added_block_r)) added_found = 1'b1;
      if (valid[k] && (entry_r[k] == app_block_r)) app_found = 1'b1;
    end
  end

  a_count_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) conserve_r |-> count_r == count_expect_r)
  else $error("free queue count does not follow its changes");

  a_entries_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) conserve_r |-> keep_all)
  else $error("free queue lost an entry");

  a_added_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      conserve_r && added_valid_r |-> added_found)
  else $error("free queue dropped block %0d on its way in", added_block_r);

  a_append_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) conserve_r && app_kept_r |-> app_found)
  else $error("free queue dropped appended block %0d", app_block_r);
`endif

endmodule
