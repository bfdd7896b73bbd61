// Issue slot progress once the units that it waits for are clear
module tkv_issue_fv
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 4096,
    parameter int unsigned MAX_ORDER = 4
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_clear,
    input logic                      i_push,
    input op_t                       i_push_op,
    input qcount_t   [MAX_ORDER-1:0] i_queue_count,
    input logic      [MAX_ORDER-1:0] i_map_busy,
    input logic      [MAX_ORDER-1:0] i_short,
    input logic      [MAX_ORDER-1:0] i_busy_soon,
    input logic      [MAX_ORDER-1:0] i_refill,
    input init_blk_t                 i_init_blk,
    input logic                      i_merge_pass,
    input order_t                    i_merge_depth
);

  localparam int unsigned TOP_ORDER = MAX_ORDER - 1;
  localparam int unsigned FREE_STAGES = 3;
  localparam int unsigned BUBBLE_CYCLES = 3;
  localparam int unsigned QUEUE_DEPTH = 3;

  // Waits that end on their own: frees ahead of an allocation leave X3 after
  // FREE_STAGES cycles, and a walker bubble holds the early read of a free
  // for BUBBLE_CYCLES decisions. The read that starts a bubble can be the
  // free's own, lost to a busy flag that rises in the cycle of its fire, and
  // the decision then waits out the whole bubble once the flag falls. That
  // costs one cycle more than a bubble that starts while the free is behind.
  localparam int unsigned ALLOC_BOUND = FREE_STAGES;
  localparam int unsigned FREE_BOUND = BUBBLE_CYCLES + 1;

  logic                        op_valid;
  op_t                         op_head;
  logic                        op_next_valid;
  op_t                         op_next;
  logic                        push_free;
  logic                        op_pop;
  logic                        alloc_fire;
  logic                        free_fire;
  op_t                         fire_op;
  plan_t                       fire_plan;
  ahead_t      [MAX_ORDER-1:0] ahead_map;
  ahead_t                      ahead;
  qcount_t     [MAX_ORDER-1:0] room;
  logic        [MAX_ORDER-1:0] stocked;
  free_count_t [MAX_ORDER-1:0] free_count;
  logic                        idle;
  merge_t                      merge;

  tkv_issue #(
      .NUM_PAGES(NUM_PAGES),
      .MAX_ORDER(MAX_ORDER)
  ) u_issue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_op_valid     (op_valid),
      .i_op           (op_head),
      .o_op_pop       (op_pop),
      .i_op_next_valid(op_next_valid),
      .i_op_next      (op_next),
      .i_push_free    (push_free),
      .i_push_op      (i_push_op),
      .i_queue_count  (i_queue_count),
      .i_map_busy     (i_map_busy),
      .i_short        (i_short),
      .i_busy_soon    (i_busy_soon),
      .i_refill       (i_refill),
      .i_init_blk     (i_init_blk),
      .i_merge        (merge),
      .o_alloc_fire   (alloc_fire),
      .o_free_fire    (free_fire),
      .o_fire_op      (fire_op),
      .o_fire_plan    (fire_plan),
      .o_ahead_map    (ahead_map),
      .o_ahead_table  (ahead),
      .o_room         (room),
      .o_stocked      (stocked),
      .o_free_count   (free_count),
      .o_idle         (idle)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Issue queue
  //
  // A short shift queue stands for the front end's FIFO. It gives the head,
  // the entry behind it and the FREE pushed in this cycle, as the front end
  // does.
  op_t  [QUEUE_DEPTH-1:0] queue_r;
  logic [            1:0] queue_count_r;

  assign op_valid = (queue_count_r != '0);
  assign op_head = queue_r[0];
  assign op_next_valid = (queue_count_r >= 2'd2);
  assign op_next = queue_r[1];
  assign push_free = i_push && (i_push_op.op == OP_FREE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_r + 2'(i_push) - 2'(op_pop);
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      logic [1:0] slot;
      slot = op_pop ? 2'(e + 1) : 2'(e);
      if (i_push && (slot == queue_count_r)) begin
        queue_r[e] <= i_push_op;
      end else if (op_pop && (e < QUEUE_DEPTH - 1)) begin
        queue_r[e] <= queue_r[e+1];
      end
    end
  end

  // Frees in X1 to X3, as the coalescing engine sees them
  logic   [FREE_STAGES-1:0] free_stage_r;
  order_t [FREE_STAGES-1:0] free_order_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_stage_r <= '0;
    end else begin
      free_stage_r <= {free_stage_r[FREE_STAGES-2:0], free_fire};
    end
    free_order_r <= {free_order_r[FREE_STAGES-2:0], fire_op.order};
  end

  // The merge of the free in X3 comes from the engine, with masks decoded
  // from its order and depth
  always_comb begin
    merge       = '0;
    merge.valid = i_merge_pass && free_stage_r[FREE_STAGES-1];
    merge.order = free_order_r[FREE_STAGES-1];
    merge.depth = i_merge_depth;
    for (int m = 0; m < MAX_ORDER; m++) begin
      merge.removed[m] = merge.valid && (order_t'(m) >= merge.order) && (order_t'(m) < merge.depth);
      merge.inserted[m] = merge.valid && (order_t'(m) == merge.depth);
    end
  end

  // A map promises with a low busy-soon flag that its busy flag stays low in
  // the next two cycles
  logic [MAX_ORDER-1:0] soon_1_r;
  logic [MAX_ORDER-1:0] soon_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soon_1_r <= '0;
      soon_2_r <= '0;
    end else begin
      soon_1_r <= ~i_busy_soon;
      soon_2_r <= soon_1_r;
    end
  end

  // The front end pushes only what its decoder passes, never into a full
  // queue, and nothing while the initializer runs or clears
  always_comb begin
    if (i_rst_n) begin
      if (queue_count_r == 2'(QUEUE_DEPTH)) assume (!i_push);
      if (i_push) begin
        assume (i_push_op.op != OP_RSVD);
        assume (i_push_op.order <= order_t'(TOP_ORDER));
        if (i_push_op.op == OP_ALLOC) assume (i_push_op.count == count_t'(1));
        if (i_push_op.op == OP_BATCH)
          assume ((i_push_op.count != '0) && (i_push_op.count <= count_t'(TKV_BATCH_MAX)));
        if (i_push_op.op == OP_FREE) begin
          assume (32'(i_push_op.page) < NUM_PAGES);
          assume ((i_push_op.page & ((page_t'(1) << i_push_op.order) - page_t'(1))) == '0);
        end
      end
      if (i_merge_pass)
        assume ((i_merge_depth >= merge.order) && (i_merge_depth <= order_t'(TOP_ORDER)));
      if (i_clear || i_init_blk.valid)
        assume (!op_valid && !i_push && idle && !u_issue.slot_valid_r);
      if (i_init_blk.valid) begin
        assume (i_init_blk.order <= order_t'(TOP_ORDER));
        assume (32'(i_init_blk.block) < (NUM_PAGES >> i_init_blk.order));
      end
      for (int m = 0; m < MAX_ORDER; m++) begin
        assume (i_queue_count[m] <= qcount_t'(TKV_QUEUE_DEPTH));
        if (i_refill[m]) assume (i_queue_count[m] < qcount_t'(TKV_QUEUE_DEPTH));
        if (soon_1_r[m] || soon_2_r[m]) assume (!i_map_busy[m]);
      end
    end
  end

  // What the slot waits for outside the issue unit: the initializer, a busy
  // map and, for an allocation, a queue that the refill walker has not
  // filled far enough
  logic alloc_clear;
  logic free_clear;

  assign alloc_clear = u_issue.slot_alloc && u_issue.engine_open && !u_issue.queue_short
      && !u_issue.alloc_busy;
  assign free_clear = u_issue.slot_valid_r && u_issue.slot_free_r && u_issue.engine_open
      && !u_issue.slot_busy;

  // Cycles that the slot has waited while clear
  logic [2:0] alloc_wait_r;
  logic [2:0] free_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !alloc_clear || alloc_fire) begin
      alloc_wait_r <= '0;
    end else if (alloc_wait_r != '1) begin
      alloc_wait_r <= alloc_wait_r + 1'b1;
    end
    if (!i_rst_n || !free_clear || free_fire) begin
      free_wait_r <= '0;
    end else if (free_wait_r != '1) begin
      free_wait_r <= free_wait_r + 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (alloc_wait_r <= 3'(ALLOC_BOUND));
      assert (free_wait_r <= 3'(FREE_BOUND));
      if (alloc_clear && (alloc_wait_r == 3'(ALLOC_BOUND))) assert (alloc_fire);
      if (free_clear && (free_wait_r == 3'(FREE_BOUND))) assert (free_fire);
    end
  end

endmodule
