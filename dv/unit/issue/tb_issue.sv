// Unit testbench top: the issue unit behind a short issue queue
module tb_issue
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 4096,
    parameter int unsigned MAX_ORDER = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request pushed into the issue queue
    input  logic         i_push,
    input  logic   [1:0] i_push_code,
    input  order_t       i_push_order,
    input  count_t       i_push_count,
    input  page_t        i_push_page,
    output logic   [2:0] o_queue_used,

    // Engine state
    input qcount_t [MAX_ORDER-1:0] i_queue_count,
    input logic    [MAX_ORDER-1:0] i_map_busy,
    input logic    [MAX_ORDER-1:0] i_short,
    input logic    [MAX_ORDER-1:0] i_busy_soon,

    // Early read and fires
    output logic   o_ahead_valid,
    output order_t o_ahead_order,
    output page_t  o_ahead_page,
    output logic   o_alloc_fire,
    output logic   o_free_fire,
    output order_t o_fire_order,
    output page_t  o_fire_page,
    output logic   o_idle
);

  localparam int unsigned QUEUE_DEPTH = 4;

  op_t                         push_op;
  logic                        op_valid;
  op_t                         op_head;
  logic                        op_next_valid;
  op_t                         op_next;
  logic                        op_pop;
  op_t                         fire_op;
  plan_t                       fire_plan;
  ahead_t      [MAX_ORDER-1:0] ahead_map;
  ahead_t                      ahead_table;
  qcount_t     [MAX_ORDER-1:0] room;
  logic        [MAX_ORDER-1:0] stocked;
  free_count_t [MAX_ORDER-1:0] free_count;

  always_comb begin
    push_op       = '0;
    push_op.op    = op_e'(i_push_code);
    push_op.order = i_push_order;
    push_op.count = i_push_count;
    push_op.page  = i_push_page;
  end

  // Issue queue
  //
  // A shift queue with the head, the entry behind it and the FREE pushed in
  // this cycle, as the front end presents them. A push into a full queue is
  // dropped, so the test pushes only while o_queue_used is below the depth.
  op_t  [QUEUE_DEPTH-1:0] queue_r;
  logic [            2:0] used_r;
  logic                   push_ok;

  assign push_ok = i_push && (used_r != 3'(QUEUE_DEPTH));
  assign op_valid = (used_r != '0);
  assign op_head = queue_r[0];
  assign op_next_valid = (used_r >= 3'd2);
  assign op_next = queue_r[1];
  assign o_queue_used = used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_r + 3'(push_ok) - 3'(op_pop);
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      logic [2:0] place;
      place = op_pop ? 3'(e + 1) : 3'(e);
      if (push_ok && (place == used_r)) begin
        queue_r[e] <= push_op;
      end else if (op_pop && (e < QUEUE_DEPTH - 1)) begin
        queue_r[e] <= queue_r[e+1];
      end
    end
  end

  // Every free's check fails, so no merge and no count change reaches the unit
  tkv_issue #(
      .NUM_PAGES(NUM_PAGES),
      .MAX_ORDER(MAX_ORDER)
  ) u_issue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (1'b0),
      .i_op_valid     (op_valid),
      .i_op           (op_head),
      .o_op_pop       (op_pop),
      .i_op_next_valid(op_next_valid),
      .i_op_next      (op_next),
      .i_push_free    (push_ok && (push_op.op == OP_FREE)),
      .i_push_op      (push_op),
      .i_queue_count  (i_queue_count),
      .i_map_busy     (i_map_busy),
      .i_short        (i_short),
      .i_busy_soon    (i_busy_soon),
      .i_refill       ('0),
      .i_init_blk     ('0),
      .i_merge        ('0),
      .o_alloc_fire   (o_alloc_fire),
      .o_free_fire    (o_free_fire),
      .o_fire_op      (fire_op),
      .o_fire_plan    (fire_plan),
      .o_ahead_map    (ahead_map),
      .o_ahead_table  (ahead_table),
      .o_room         (room),
      .o_stocked      (stocked),
      .o_free_count   (free_count),
      .o_idle         (o_idle)
  );

  assign o_ahead_valid = ahead_table.valid;
  assign o_ahead_order = ahead_table.order;
  assign o_ahead_page  = ahead_table.page;
  assign o_fire_order  = fire_op.order;
  assign o_fire_page   = fire_op.page;

endmodule
