// Invalidation control of the translation unit
//
// We hold one invalidation or command at a time, from the channel or from a
// CMD write, and offer it to the pick in the cycle after its acceptance. The
// pick of an invalidation toggles the epoch bit, and two counters track the
// lookups in flight of each epoch, so the invalidation is done once the count
// of the old epoch drains to zero. A READ takes the pick slot too but is done
// a fixed two cycles later, when the register block has loaded its data.
module tkv_xlate_inval
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned NUM_PORTS = TKV_XL_NUM_PORTS_DEFAULT,
    parameter int unsigned SEQ_W = TKV_XL_SEQ_W_DEFAULT,
    parameter int unsigned BLOCK_W = TKV_XL_BLOCK_W_DEFAULT,
    parameter int unsigned RSP_DEPTH = TKV_XL_RSP_DEPTH_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Invalidation channel
    input  logic                         i_inv_valid,
    output logic                         o_inv_ready,
    input  logic [TKV_XL_INV_KIND_W-1:0] i_inv_kind,
    input  logic [            SEQ_W-1:0] i_inv_seq,
    input  logic [          BLOCK_W-1:0] i_inv_block,
    output logic                         o_inv_done,

    // Commands from the register block
    input logic          i_cmd_setup,
    input logic          i_cmd_valid,
    input xl_cmd_op_e    i_cmd_op,
    input xl_inv_kind_e  i_cmd_kind,
    input xl_seq_t       i_cmd_seq,
    input xl_block_t     i_cmd_block,
    input xl_dir_write_t i_cmd_write,

    // Lookups picked and answered
    // verilator lint_off UNUSEDSIGNAL
    // Only the valid and epoch bits of a take are counted here.
    input xl_take_t                 i_take,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [NUM_PORTS-1:0] i_hs,
    input logic     [NUM_PORTS-1:0] i_hs_epoch,

    output xl_inv_item_t  o_item,
    output xl_dir_write_t o_write,
    output logic          o_epoch,
    output logic          o_busy,
    output logic          o_cmd_done
);

  localparam int unsigned INFLIGHT_MAX = NUM_PORTS * RSP_DEPTH;
  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT_MAX + 1);
  localparam int unsigned EPOCHS = 2;

  typedef logic [INFLIGHT_W-1:0] inflight_t;

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_PICK  = 3'd1,
    ST_DRAIN = 3'd2,
    ST_READ  = 3'd3,
    ST_LOAD  = 3'd4
  } state_e;

  function automatic xl_item_e item_of_kind(xl_inv_kind_e kind);
    case (kind)
      XL_INV_PAIR: return XL_ITEM_PAIR;
      XL_INV_SEQ:  return XL_ITEM_SEQ;
      default:     return XL_ITEM_ALL;
    endcase
  endfunction

  function automatic xl_item_e item_of_cmd(xl_cmd_op_e op, xl_inv_kind_e kind);
    case (op)
      XL_CMD_WRITE: return XL_ITEM_WRITE;
      XL_CMD_READ:  return XL_ITEM_READ;
      default:      return item_of_kind(kind);
    endcase
  endfunction

  // Control
  state_e                        state_r;
  state_e                        state_nxt;
  logic                          accept_inv;
  logic                          accept;
  logic                          finish;
  logic                          from_cmd_r;
  logic                          ready_r;
  logic                          busy_r;
  logic                          done_r;
  logic                          epoch_r;

  // Held item
  logic                          item_valid_r;
  xl_item_e                      item_r;
  xl_seq_t                       item_seq_r;
  xl_block_t                     item_block_r;
  xl_dir_write_t                 write_r;

  // Epoch counts
  logic          [NUM_PORTS-1:0] hs_r;
  logic          [NUM_PORTS-1:0] hs_epoch_r;
  inflight_t     [   EPOCHS-1:0] inflight_r;
  inflight_t     [   EPOCHS-1:0] inflight_nxt;
  inflight_t     [   EPOCHS-1:0] answered;
  inflight_t                     old_inflight;

  assign accept_inv   = i_inv_valid && ready_r;
  assign accept       = accept_inv || i_cmd_valid;

  // Lookups of the old epoch, all of them picked before the held item
  assign old_inflight = inflight_r[!epoch_r];

  always_comb begin
    state_nxt = state_r;
    finish    = 1'b0;
    case (state_r)
      ST_IDLE: begin
        if (accept) begin
          state_nxt = ST_PICK;
        end
      end
      ST_PICK: begin
        state_nxt = (item_r == XL_ITEM_READ) ? ST_READ : ST_DRAIN;
      end
      ST_DRAIN: begin
        if (old_inflight == '0) begin
          state_nxt = ST_IDLE;
          finish    = 1'b1;
        end
      end
      ST_READ: begin
        state_nxt = ST_LOAD;
      end
      ST_LOAD: begin
        state_nxt = ST_IDLE;
        finish    = 1'b1;
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  // A CMD write in its setup cycle drops ready for its access cycle, so a
  // command and an invalidation are never accepted at the same edge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      item_valid_r <= 1'b0;
      from_cmd_r   <= 1'b0;
      ready_r      <= 1'b0;
      busy_r       <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      item_valid_r <= accept;
      ready_r      <= (state_nxt == ST_IDLE) && !i_cmd_setup;
      busy_r       <= (state_nxt != ST_IDLE);
      done_r       <= finish && !from_cmd_r;
      if (accept) begin
        from_cmd_r <= i_cmd_valid;
      end
    end
  end

  // A READ leaves the epoch alone. It is done without waiting for the
  // lookups in flight, so a toggle here would let the next invalidation
  // count lookups of two epochs as new.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= 1'b0;
    end else if ((state_r == ST_PICK) && (item_r != XL_ITEM_READ)) begin
      epoch_r <= !epoch_r;
    end
  end

  // Item and WRITE payload
  always_ff @(posedge i_clk) begin
    if (accept_inv) begin
      item_r       <= item_of_kind(xl_inv_kind_e'(i_inv_kind));
      item_seq_r   <= xl_seq_t'(i_inv_seq);
      item_block_r <= xl_block_t'(i_inv_block);
    end else if (i_cmd_valid) begin
      item_r       <= item_of_cmd(i_cmd_op, i_cmd_kind);
      item_seq_r   <= i_cmd_seq;
      item_block_r <= i_cmd_block;
    end
    if (i_cmd_valid && (i_cmd_op == XL_CMD_WRITE)) begin
      write_r <= i_cmd_write;
    end
  end

  // Handshakes are registered once, then counted off their epoch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hs_r <= '0;
    end else begin
      hs_r <= i_hs;
    end
  end

  always_ff @(posedge i_clk) begin
    hs_epoch_r <= i_hs_epoch;
  end

  always_comb begin
    for (int e = 0; e < EPOCHS; e++) begin
      answered[e] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (hs_r[p] && (hs_epoch_r[p] == e[0])) begin
          answered[e] = answered[e] + 1'b1;
        end
      end
      inflight_nxt[e] = inflight_r[e] - answered[e];
      if (i_take.valid && (i_take.epoch == e[0])) begin
        inflight_nxt[e] = inflight_nxt[e] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_nxt;
    end
  end

  assign o_inv_ready = ready_r;
  assign o_inv_done  = done_r;
  assign o_item      = '{valid: item_valid_r, item: item_r, seq: item_seq_r, block: item_block_r};
  assign o_write     = write_r;
  assign o_epoch     = epoch_r;
  assign o_busy      = busy_r;
  assign o_cmd_done  = finish && from_cmd_r;

`ifndef SYNTHESIS
  a_accept_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (state_r == ST_IDLE))
  else $error("item accepted while another is held");

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept_inv && i_cmd_valid))
  else $error("invalidation and command accepted at one edge");

  a_cmd_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> !busy_r)
  else $error("command started while BUSY is set");

  a_cmd_starts_something :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_cmd_valid |-> (i_cmd_op != XL_CMD_NONE))
  else $error("command valid with OP 0");

  a_cmd_kind_defined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_cmd_valid && (i_cmd_op == XL_CMD_INVALIDATE) |-> (i_cmd_kind != XL_INV_RSVD))
  else $error("INVALIDATE command with the reserved kind");

  a_item_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_item.valid |=> !o_item.valid)
  else $error("item offered to the pick for more than one cycle");

  a_item_follows_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |=> o_item.valid && o_busy)
  else $error("accepted item not offered in the next cycle");

  a_ready_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inv_ready |-> !o_busy)
  else $error("invalidation ready while one is in progress");

  a_no_take_at_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take.valid |-> !o_item.valid)
  else $error("lookup picked at the pick of an item");

  a_take_current_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take.valid |-> (i_take.epoch == epoch_r))
  else $error("lookup picked with a stale epoch bit");

  a_done_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inv_done |-> $past(o_busy) && !o_busy)
  else $error("done pulse without an invalidation in progress");

  a_done_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inv_done |=> !o_inv_done)
  else $error("done pulse longer than one cycle");

  a_old_epoch_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_DRAIN) |-> (inflight_nxt[!epoch_r] <= old_inflight))
  else $error("old epoch count grew while it drains");

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ({1'b0, inflight_r[0]} + {1'b0, inflight_r[1]}) <= (INFLIGHT_W + 1)'(INFLIGHT_MAX))
  else $error("more lookups in flight than response entries");

  for (genvar e = 0; e < EPOCHS; e++) begin : g_check_epoch
    a_answered_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) answered[e] <= inflight_r[e])
    else $error("response handshake of a lookup that was never counted");
  end
`endif

endmodule
