// Sorted queue of the lowest free blocks of one order
//
// The queue shifts out a pop from the front, then takes one sorted insert or
// one remove, then one append at the back, all in one cycle. The caller picks
// the operations so that the queue stays sorted and never overflows, except
// that an insert into a full queue pushes the last entry out on o_evict_block.
module tkv_free_queue
  import tkv_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  count_t                        i_pop_n,
    input  logic                          i_ins_valid,
    input  block_t                        i_ins_block,
    input  logic                          i_rem_valid,
    input  block_t                        i_rem_block,
    input  logic                          i_app_valid,
    input  block_t                        i_app_block,
    output block_t  [TKV_QUEUE_DEPTH-1:0] o_block,
    output qcount_t                       o_count,
    output logic                          o_evict_valid,
    output block_t                        o_evict_block
);

  localparam int unsigned DEPTH = TKV_QUEUE_DEPTH;

  block_t  [DEPTH-1:0] entry_r;
  block_t  [DEPTH-1:0] entry_nxt;
  qcount_t             count_r;
  qcount_t             count_nxt;

  // Pop
  block_t  [DEPTH-1:0] popped;
  qcount_t             popped_count;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      popped[i] = entry_r[i];
      for (int n = 1; n <= DEPTH; n++) begin
        if (i_pop_n == count_t'(n)) begin
          popped[i] = (i + n < DEPTH) ? entry_r[(i+n)%DEPTH] : entry_r[i];
        end
      end
    end
    popped_count = count_r - qcount_t'(i_pop_n);
  end

  // Insert or remove
  block_t  [DEPTH-1:0] shifted;
  qcount_t             shifted_count;
  logic    [DEPTH-1:0] below;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      below[i] = (qcount_t'(i) < popped_count)
          && (popped[i] < (i_ins_valid ? i_ins_block : i_rem_block));
    end

    shifted = popped;
    shifted_count = popped_count;
    o_evict_valid = 1'b0;
    o_evict_block = popped[DEPTH-1];

    if (i_ins_valid) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (!below[i]) begin
          shifted[i] = ((i == 0) || below[(i+DEPTH-1)%DEPTH]) ? i_ins_block
              : popped[(i+DEPTH-1)%DEPTH];
        end
      end
      if (popped_count == qcount_t'(DEPTH)) begin
        o_evict_valid = 1'b1;
      end else begin
        shifted_count = popped_count + 1'b1;
      end
    end else if (i_rem_valid) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (!below[i]) begin
          shifted[i] = (i + 1 < DEPTH) ? popped[(i+1)%DEPTH] : popped[i];
        end
      end
      shifted_count = popped_count - 1'b1;
    end
  end

  // Append
  always_comb begin
    entry_nxt = shifted;
    count_nxt = shifted_count;
    if (i_app_valid) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (shifted_count == qcount_t'(i)) begin
          entry_nxt[i] = i_app_block;
        end
      end
      count_nxt = shifted_count + 1'b1;
    end
    if (i_clear) begin
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  assign o_block = entry_r;
  assign o_count = count_r;

`ifndef SYNTHESIS
  logic sorted;

  always_comb begin
    sorted = 1'b1;
    for (int i = 0; i + 1 < DEPTH; i++) begin
      if ((qcount_t'(i + 1) < count_r) && !(entry_r[i] < entry_r[i+1])) begin
        sorted = 1'b0;
      end
    end
  end

  a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sorted)
  else $error("free queue out of order");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= qcount_t'(DEPTH))
  else $error("free queue count above its depth");

  a_pop_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qcount_t'(i_pop_n) <= count_r)
  else $error("pop of more entries than the queue holds");

  a_one_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ins_valid && i_rem_valid))
  else $error("insert and remove in one cycle");

  a_append_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_app_valid |-> (shifted_count < qcount_t'(DEPTH)))
  else $error("append to a full queue");

  a_append_above :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_app_valid && (shifted_count != '0)) |-> (shifted[shifted_count-1] < i_app_block))
  else $error("append below the last entry");
`endif

endmodule
