// Port front end of the translation unit
//
// Each port queues its lookups in a two-entry FIFO whose ready register only
// looks at the FIFO, so a port that is picked every cycle is also accepted
// every cycle. At each edge the pick takes the held invalidation or command
// if there is one, and otherwise, while CTRL.ENABLE is set, the round robin
// grants one port that has a lookup queued and a free response entry. The
// winner is written into the pick register, which feeds the read stage.
module tkv_xlate_front
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned NUM_PORTS = TKV_XL_NUM_PORTS_DEFAULT,
    parameter int unsigned TAG_W = TKV_XL_TAG_W_DEFAULT,
    parameter int unsigned SEQ_W = TKV_XL_SEQ_W_DEFAULT,
    parameter int unsigned BLOCK_W = TKV_XL_BLOCK_W_DEFAULT,
    parameter int unsigned TLB_SETS = TKV_XL_TLB_SETS_DEFAULT,
    parameter int unsigned RSP_DEPTH = TKV_XL_RSP_DEPTH_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookup channels
    input  logic [NUM_PORTS-1:0]              i_lk_valid,
    output logic [NUM_PORTS-1:0]              o_lk_ready,
    input  logic [NUM_PORTS-1:0][  TAG_W-1:0] i_lk_tag,
    input  logic [NUM_PORTS-1:0][  SEQ_W-1:0] i_lk_seq,
    input  logic [NUM_PORTS-1:0][BLOCK_W-1:0] i_lk_block,

    input logic                                        i_enable,
    input xl_inv_item_t                                i_item,
    input logic                                        i_epoch,
    input logic         [NUM_PORTS-1:0][RSP_DEPTH-1:0] i_entry_free,

    output xl_take_t o_take,
    output xl_pick_t o_pick,
    output logic     o_empty
);

  localparam int unsigned SET_W = $clog2(TLB_SETS);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned FILL_W = FIFO_COUNT_W + 1;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [SEQ_W-1:0]   seq;
    logic [BLOCK_W-1:0] block;
  } lookup_t;

  typedef logic [FIFO_COUNT_W-1:0] fifo_count_t;

  function automatic xl_set_t set_of(xl_seq_t seq, xl_block_t block);
    return xl_set_index(seq, xl_pair_index_t'(block >> 1), SEQ_W, SET_W);
  endfunction

  // Port FIFOs
  logic        [NUM_PORTS-1:0] push;
  logic        [NUM_PORTS-1:0] pop;
  logic        [NUM_PORTS-1:0] fifo_empty;
  logic        [NUM_PORTS-1:0] fifo_empty_nxt;
  // The ready register already follows the count, and the pick only reads
  // the head.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NUM_PORTS-1:0] fifo_full;
  logic        [NUM_PORTS-1:0] fifo_next_valid;
  lookup_t     [NUM_PORTS-1:0] fifo_next;
  /* verilator lint_on UNUSEDSIGNAL */
  fifo_count_t [NUM_PORTS-1:0] fifo_count;
  lookup_t     [NUM_PORTS-1:0] head;
  xl_set_t     [NUM_PORTS-1:0] head_set;
  logic        [NUM_PORTS-1:0] ready_r;
  logic        [NUM_PORTS-1:0] ready_nxt;
  logic                        empty_r;

  // Arbitration
  logic        [NUM_PORTS-1:0] eligible;
  logic        [NUM_PORTS-1:0] grant;
  logic                        lookup_go;
  xl_rsp_idx_t [NUM_PORTS-1:0] free_entry;

  // Granted lookup
  lookup_t                     sel_head;
  xl_set_t                     sel_set;
  xl_port_t                    sel_port;
  xl_rsp_idx_t                 sel_entry;

  // Pick register
  logic                        pick_valid_r;
  xl_item_e                    pick_item_r;
  xl_port_t                    pick_port_r;
  xl_rsp_idx_t                 pick_entry_r;
  xl_seq_t                     pick_seq_r;
  xl_block_t                   pick_block_r;
  xl_set_t                     pick_set_r;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    lookup_t              lookup_in;
    logic    [FILL_W-1:0] fill_nxt;

    assign lookup_in = '{tag: i_lk_tag[p], seq: i_lk_seq[p], block: i_lk_block[p]};
    assign push[p]   = i_lk_valid[p] && ready_r[p];

    tkv_fifo #(
        .WIDTH($bits(lookup_t)),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (push[p]),
        .i_data      (lookup_in),
        .o_full      (fifo_full[p]),
        .i_pop       (pop[p]),
        .o_data      (head[p]),
        .o_next_valid(fifo_next_valid[p]),
        .o_next_data (fifo_next[p]),
        .o_empty     (fifo_empty[p]),
        .o_empty_nxt (fifo_empty_nxt[p]),
        .o_count     (fifo_count[p])
    );

    // Ready for the next cycle when at most one lookup is left after this edge
    assign fill_nxt     = FILL_W'(fifo_count[p]) + FILL_W'(push[p]) - FILL_W'(pop[p]);
    assign ready_nxt[p] = (fill_nxt <= FILL_W'(1));

    assign eligible[p]  = !fifo_empty[p] && (i_entry_free[p] != '0);
    assign head_set[p]  = set_of(xl_seq_t'(head[p].seq), xl_block_t'(head[p].block));

    // Lowest free response entry
    always_comb begin
      free_entry[p] = '0;
      for (int e = RSP_DEPTH - 1; e >= 0; e--) begin
        if (i_entry_free[p][e]) begin
          free_entry[p] = xl_rsp_idx_t'(e);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
      empty_r <= 1'b1;
    end else begin
      ready_r <= ready_nxt;
      empty_r <= &fifo_empty_nxt;
    end
  end

  // Round robin
  assign lookup_go = i_enable && !i_item.valid && (eligible != '0);
  assign pop       = grant & {NUM_PORTS{lookup_go}};

  tkv_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (eligible),
      .i_advance(lookup_go),
      .i_restore(1'b0),
      .o_grant  (grant)
  );

  // Grant mux, one-hot
  always_comb begin
    sel_head  = '0;
    sel_set   = '0;
    sel_port  = '0;
    sel_entry = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (grant[p]) begin
        sel_head  = sel_head | head[p];
        sel_set   = sel_set | head_set[p];
        sel_port  = sel_port | xl_port_t'(p);
        sel_entry = sel_entry | free_entry[p];
      end
    end
  end

  assign o_take = '{
          valid: lookup_go,
          port: sel_port,
          entry: sel_entry,
          tag: xl_tag_t'(sel_head.tag),
          half: sel_head.block[0],
          epoch: i_epoch
      };

  // Pick register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= i_item.valid || lookup_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_item.valid) begin
      pick_item_r  <= i_item.item;
      pick_port_r  <= '0;
      pick_entry_r <= '0;
      pick_seq_r   <= i_item.seq;
      pick_block_r <= i_item.block;
      pick_set_r   <= set_of(i_item.seq, i_item.block);
    end else if (lookup_go) begin
      pick_item_r  <= XL_ITEM_LOOKUP;
      pick_port_r  <= sel_port;
      pick_entry_r <= sel_entry;
      pick_seq_r   <= xl_seq_t'(sel_head.seq);
      pick_block_r <= xl_block_t'(sel_head.block);
      pick_set_r   <= sel_set;
    end
  end

  assign o_pick = '{
          valid: pick_valid_r,
          item: pick_item_r,
          port: pick_port_r,
          entry: pick_entry_r,
          seq: pick_seq_r,
          block: pick_block_r,
          set: pick_set_r
      };

  assign o_lk_ready = ready_r;
  assign o_empty = empty_r;

`ifndef SYNTHESIS
  // Entry named by the take, and whether a lower one was free
  logic take_entry_free;
  logic take_lower_free;
  logic past_run;

  always_comb begin
    take_entry_free = 1'b0;
    take_lower_free = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int e = 0; e < RSP_DEPTH; e++) begin
        if (o_take.port == xl_port_t'(p)) begin
          if (o_take.entry == xl_rsp_idx_t'(e)) begin
            take_entry_free = i_entry_free[p][e];
          end else if (o_take.entry > xl_rsp_idx_t'(e)) begin
            take_lower_free = take_lower_free || i_entry_free[p][e];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    past_run <= i_rst_n;
  end

  a_take_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take.valid |-> take_entry_free)
  else $error("take names an entry in use");

  a_take_lowest_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take.valid |-> !take_lower_free)
  else $error("take skips a lower free entry");

  if (NUM_PORTS < (1 << TKV_XL_PORT_W)) begin : g_check_port_range
    a_take_port_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_take.valid |-> o_take.port < xl_port_t'(NUM_PORTS))
    else $error("take names a port beyond NUM_PORTS");
  end

  a_take_only_when_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_take.valid |-> i_enable && !i_item.valid)
  else $error("lookup taken beside an item or while disabled");

  a_item_always_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_item.valid |=> o_pick.valid)
  else $error("item lost at the pick");

  a_empty_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty == (&fifo_empty))
  else $error("empty register disagrees with the FIFOs");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check_port
    localparam int unsigned PASS_W = $clog2(NUM_PORTS + 1);

    logic [PASS_W-1:0] passed_r;

    a_ready_has_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_lk_ready[p] |-> fifo_count[p] <= fifo_count_t'(1))
    else $error("ready with no room for a lookup");

    a_ready_not_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     past_run && (fifo_count[p] <= fifo_count_t'(1)) |-> o_lk_ready[p])
    else $error("ready low with room for a lookup");

    // Lookups granted to other ports while this one stays eligible
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !eligible[p] || pop[p]) begin
        passed_r <= '0;
      end else if (lookup_go && (passed_r != '1)) begin
        passed_r <= passed_r + 1'b1;
      end
    end

    a_round_robin_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r <= PASS_W'(NUM_PORTS - 1))
    else $error("eligible port passed over more than NUM_PORTS - 1 times");
  end
`endif

endmodule
