// Response entries of the translation unit
//
// Every port owns RSP_DEPTH entries. A lookup takes one at its pick, resolve,
// the R beat broadcast and the unissued take move it on until it is DONE, and
// it is freed at its response handshake. Each port keeps an age order of its
// entries, and its output register loads the DONE entry of the oldest pick
// whenever the register is empty or being taken.
module tkv_xlate_rsp
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned NUM_PORTS = TKV_XL_NUM_PORTS_DEFAULT,
    parameter int unsigned TAG_W = TKV_XL_TAG_W_DEFAULT,
    parameter int unsigned NUM_MSHR = TKV_XL_NUM_MSHR_DEFAULT,
    parameter int unsigned RSP_DEPTH = TKV_XL_RSP_DEPTH_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry writers of this cycle. Only the fields and widths of this build
    // are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input xl_take_t                                   i_take,
    input xl_resolve_t                                i_resolve,
    input xl_bcast_t                                  i_bcast,
    input logic        [NUM_PORTS-1:0][RSP_DEPTH-1:0] i_attach,
    input xl_mshr_t                                   i_attach_mshr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Response channels
    output logic [NUM_PORTS-1:0]                      o_lr_valid,
    input  logic [NUM_PORTS-1:0]                      i_lr_ready,
    output logic [NUM_PORTS-1:0][          TAG_W-1:0] o_lr_tag,
    output logic [NUM_PORTS-1:0][TKV_XL_STATUS_W-1:0] o_lr_status,
    output logic [NUM_PORTS-1:0][  TKV_XL_PAGE_W-1:0] o_lr_page,

    // Entry credit for the pick, handshakes for the epoch counts
    output logic [NUM_PORTS-1:0][RSP_DEPTH-1:0] o_entry_free,
    output logic [NUM_PORTS-1:0]                o_hs,
    output logic [NUM_PORTS-1:0]                o_hs_epoch,
    output logic                                o_pending
);

  localparam int unsigned MSHR_IDX_W = $clog2(NUM_MSHR);
  localparam int unsigned AGE_W = RSP_DEPTH * (RSP_DEPTH - 1) / 2;

  typedef logic [MSHR_IDX_W-1:0] mshr_idx_t;
  typedef logic [TKV_XL_STATUS_W-1:0] status_t;
  typedef logic [NUM_PORTS-1:0][RSP_DEPTH-1:0] entry_mask_t;

  // Age order
  //
  // We keep one bit per pair of entries, the lower triangle of the age
  // matrix. Bit (i, j) with i > j is set when entry j was picked before
  // entry i. A take rewrites every pair of its entry, so no bit of a free
  // entry is ever read before it has been rewritten.
  function automatic int unsigned age_bit(input int unsigned i, input int unsigned j);
    return i * (i - 1) / 2 + j;
  endfunction

  // Entry state and flags
  xl_rsp_state_e [NUM_PORTS-1:0][RSP_DEPTH-1:0] state_r;
  xl_rsp_state_e [NUM_PORTS-1:0][RSP_DEPTH-1:0] state_nxt;
  entry_mask_t                                  free_r;
  entry_mask_t                                  free_nxt;
  logic                                         pending_r;
  logic                                         pending_nxt;
  logic          [NUM_PORTS-1:0][    AGE_W-1:0] age_r;
  logic          [NUM_PORTS-1:0][    AGE_W-1:0] age_nxt;

  // Entry payload, not reset
  logic          [    TAG_W-1:0]                tag_r         [NUM_PORTS] [RSP_DEPTH];
  logic                                         half_r        [NUM_PORTS] [RSP_DEPTH];
  logic                                         epoch_r       [NUM_PORTS] [RSP_DEPTH];
  mshr_idx_t                                    mshr_r        [NUM_PORTS] [RSP_DEPTH];
  status_t                                      status_r      [NUM_PORTS] [RSP_DEPTH];
  xl_page_t                                     page_r        [NUM_PORTS] [RSP_DEPTH];

  // Output registers
  logic          [NUM_PORTS-1:0]                out_valid_r;
  logic          [NUM_PORTS-1:0]                out_valid_nxt;
  entry_mask_t                                  shown_r;
  entry_mask_t                                  shown_nxt;
  logic          [    TAG_W-1:0]                out_tag_r     [NUM_PORTS];
  status_t                                      out_status_r  [NUM_PORTS];
  xl_page_t                                     out_page_r    [NUM_PORTS];
  logic          [NUM_PORTS-1:0]                out_epoch_r;

  // Writer decode
  entry_mask_t                                  take_hit;
  entry_mask_t                                  resolve_hit;
  entry_mask_t                                  bcast_hit;
  entry_mask_t                                  release_hit;
  xl_rsp_state_e                                resolve_state;
  mshr_idx_t                                    resolve_mshr;
  mshr_idx_t                                    attach_mshr;
  mshr_idx_t                                    bcast_mshr;
  status_t                                      even_status;
  status_t                                      odd_status;
  logic          [NUM_PORTS-1:0]                hs;

  // Output select
  entry_mask_t                                  waiting;
  entry_mask_t                                  oldest;
  logic          [NUM_PORTS-1:0]                load;
  logic          [    TAG_W-1:0]                oldest_tag    [NUM_PORTS];
  status_t                                      oldest_status [NUM_PORTS];
  xl_page_t                                     oldest_page   [NUM_PORTS];
  logic          [NUM_PORTS-1:0]                oldest_epoch;

  assign hs = out_valid_r & i_lr_ready;

  assign resolve_mshr = i_resolve.mshr[MSHR_IDX_W-1:0];
  assign attach_mshr = i_attach_mshr[MSHR_IDX_W-1:0];
  assign bcast_mshr = i_bcast.mshr[MSHR_IDX_W-1:0];

  always_comb begin
    case (i_resolve.kind)
      XL_RES_WAIT:     resolve_state = XL_RSP_WAIT;
      XL_RES_UNISSUED: resolve_state = XL_RSP_UNISSUED;
      default:         resolve_state = XL_RSP_DONE;
    endcase
  end

  // Beat status of each half
  always_comb begin
    if (i_bcast.error) begin
      even_status = XL_ST_BUS_ERROR;
      odd_status  = XL_ST_BUS_ERROR;
    end else begin
      even_status = i_bcast.data.even.mapped ? XL_ST_OK : XL_ST_NOT_MAPPED;
      odd_status  = i_bcast.data.odd.mapped ? XL_ST_OK : XL_ST_NOT_MAPPED;
    end
  end

  // Entries hit by each writer
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int e = 0; e < RSP_DEPTH; e++) begin
        take_hit[p][e] = i_take.valid && (i_take.port == xl_port_t'(p)) &&
            (i_take.entry == xl_rsp_idx_t'(e));
        resolve_hit[p][e] = i_resolve.valid && (i_resolve.port == xl_port_t'(p)) &&
            (i_resolve.entry == xl_rsp_idx_t'(e));
        bcast_hit[p][e] = i_bcast.valid && (state_r[p][e] == XL_RSP_WAIT) &&
            (mshr_r[p][e] == bcast_mshr);
        release_hit[p][e] = shown_r[p][e] && hs[p];
      end
    end
  end

  // Entry state
  always_comb begin
    state_nxt   = state_r;
    free_nxt    = free_r;
    pending_nxt = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int e = 0; e < RSP_DEPTH; e++) begin
        if (take_hit[p][e]) begin
          state_nxt[p][e] = XL_RSP_PIPE;
          free_nxt[p][e]  = 1'b0;
        end
        if (resolve_hit[p][e]) begin
          state_nxt[p][e] = resolve_state;
        end
        if (bcast_hit[p][e]) begin
          state_nxt[p][e] = XL_RSP_DONE;
        end
        if (i_attach[p][e]) begin
          state_nxt[p][e] = XL_RSP_WAIT;
        end
        if (release_hit[p][e]) begin
          state_nxt[p][e] = XL_RSP_FREE;
          free_nxt[p][e]  = 1'b1;
        end

        if ((state_nxt[p][e] == XL_RSP_PIPE) || (state_nxt[p][e] == XL_RSP_WAIT) ||
            (state_nxt[p][e] == XL_RSP_UNISSUED)) begin
          pending_nxt = 1'b1;
        end
      end
    end
  end

  // A take makes its entry younger than every other entry of its port
  always_comb begin
    age_nxt = age_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 1; i < RSP_DEPTH; i++) begin
        for (int j = 0; j < i; j++) begin
          if (take_hit[p][i]) begin
            age_nxt[p][age_bit(i, j)] = 1'b1;
          end
          if (take_hit[p][j]) begin
            age_nxt[p][age_bit(i, j)] = 1'b0;
          end
        end
      end
    end
  end

  // Oldest DONE entry not yet shown
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int e = 0; e < RSP_DEPTH; e++) begin
        waiting[p][e] = (state_r[p][e] == XL_RSP_DONE) && !shown_r[p][e];
      end

      for (int i = 0; i < RSP_DEPTH; i++) begin
        logic blocked;
        blocked = 1'b0;
        for (int j = 0; j < RSP_DEPTH; j++) begin
          if (j < i) begin
            blocked = blocked || (waiting[p][j] && age_r[p][age_bit(i, j)]);
          end else if (j > i) begin
            blocked = blocked || (waiting[p][j] && !age_r[p][age_bit(j, i)]);
          end
        end
        oldest[p][i] = waiting[p][i] && !blocked;
      end

      oldest_tag[p]    = '0;
      oldest_status[p] = '0;
      oldest_page[p]   = '0;
      oldest_epoch[p]  = 1'b0;
      for (int e = 0; e < RSP_DEPTH; e++) begin
        if (oldest[p][e]) begin
          oldest_tag[p]    = oldest_tag[p] | tag_r[p][e];
          oldest_status[p] = oldest_status[p] | status_r[p][e];
          oldest_page[p]   = oldest_page[p] | page_r[p][e];
          oldest_epoch[p]  = oldest_epoch[p] | epoch_r[p][e];
        end
      end
    end
  end

  // Output register load
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      load[p] = (|oldest[p]) && (!out_valid_r[p] || hs[p]);
      if (load[p]) begin
        out_valid_nxt[p] = 1'b1;
        shown_nxt[p]     = oldest[p];
      end else if (hs[p]) begin
        out_valid_nxt[p] = 1'b0;
        shown_nxt[p]     = '0;
      end else begin
        out_valid_nxt[p] = out_valid_r[p];
        shown_nxt[p]     = shown_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int e = 0; e < RSP_DEPTH; e++) begin
          state_r[p][e] <= XL_RSP_FREE;
        end
      end
      free_r      <= '1;
      pending_r   <= 1'b0;
      age_r       <= '0;
      out_valid_r <= '0;
      shown_r     <= '0;
    end else begin
      state_r     <= state_nxt;
      free_r      <= free_nxt;
      pending_r   <= pending_nxt;
      age_r       <= age_nxt;
      out_valid_r <= out_valid_nxt;
      shown_r     <= shown_nxt;
    end
  end

  // Payload writes
  //
  // Resolve writes the MSHR, status and page of its entry whatever the kind,
  // because a WAIT or UNISSUED entry is written again before it is DONE.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int e = 0; e < RSP_DEPTH; e++) begin
        if (take_hit[p][e]) begin
          tag_r[p][e]   <= i_take.tag[TAG_W-1:0];
          half_r[p][e]  <= i_take.half;
          epoch_r[p][e] <= i_take.epoch;
        end

        if (i_attach[p][e]) begin
          mshr_r[p][e] <= attach_mshr;
        end else if (resolve_hit[p][e]) begin
          mshr_r[p][e] <= resolve_mshr;
        end

        if (bcast_hit[p][e]) begin
          status_r[p][e] <= half_r[p][e] ? odd_status : even_status;
          page_r[p][e]   <= half_r[p][e] ? i_bcast.data.odd.page : i_bcast.data.even.page;
        end else if (resolve_hit[p][e]) begin
          status_r[p][e] <= i_resolve.status;
          page_r[p][e]   <= i_resolve.page;
        end
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (load[p]) begin
        out_tag_r[p]    <= oldest_tag[p];
        out_status_r[p] <= oldest_status[p];
        out_page_r[p]   <= (oldest_status[p] == XL_ST_OK) ? oldest_page[p] : '0;
        out_epoch_r[p]  <= oldest_epoch[p];
      end
    end
  end

  // Outputs
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_lr_tag[p]    = out_tag_r[p];
      o_lr_status[p] = out_status_r[p];
      o_lr_page[p]   = out_page_r[p];
    end
  end

  assign o_lr_valid   = out_valid_r;
  assign o_hs         = hs;
  assign o_hs_epoch   = out_epoch_r;
  assign o_entry_free = free_r;
  assign o_pending    = pending_r;

`ifndef SYNTHESIS
  // Writers meet only entries in their own state
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check_port
    for (genvar e = 0; e < RSP_DEPTH; e++) begin : g_check_entry
      a_take_free :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       take_hit[p][e] |-> state_r[p][e] == XL_RSP_FREE)
      else $error("take of an entry in use");

      a_resolve_pipe :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       resolve_hit[p][e] |-> state_r[p][e] == XL_RSP_PIPE)
      else $error("resolve of an entry not in the pipeline");

      a_attach_unissued :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       i_attach[p][e] |-> state_r[p][e] == XL_RSP_UNISSUED)
      else $error("attach of an entry that is not unissued");

      a_shown_done :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       shown_r[p][e] |-> state_r[p][e] == XL_RSP_DONE)
      else $error("output register shows an entry that is not DONE");

      a_free_flag :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       free_r[p][e] == (state_r[p][e] == XL_RSP_FREE))
      else $error("free flag out of step with the entry state");
    end

    a_one_shown :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        shown_r[p]
    ) && (out_valid_r[p] == (|shown_r[p])))
    else $error("output register out of step with its entry");

    // A cycle in the age order would select two entries or none
    a_one_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        oldest[p]
    ) && ((|waiting[p]) == (|oldest[p])))
    else $error("age order of a port is not total");

    a_rsp_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_lr_valid[p] && !i_lr_ready[p] |=>
                     o_lr_valid[p] && $stable(
        o_lr_tag[p]
    ) && $stable(
        o_lr_status[p]
    ) && $stable(
        o_lr_page[p]
    ) && $stable(
        o_hs_epoch[p]
    ))
    else $error("response changed before its handshake");
  end

  // Pending entries read back from the states, for the checks only
  logic pending_now;

  always_comb begin
    pending_now = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int e = 0; e < RSP_DEPTH; e++) begin
        pending_now = pending_now || (state_r[p][e] inside {XL_RSP_PIPE, XL_RSP_WAIT,
                                                            XL_RSP_UNISSUED});
      end
    end
  end

  a_pending_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r == pending_now)
  else $error("pending flag out of step with the entry states");

  a_resolve_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_resolve.valid |-> (i_resolve.kind inside {XL_RES_DONE, XL_RES_WAIT,
                                                               XL_RES_UNISSUED}))
  else $error("resolve with an unknown kind");

  a_resolve_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_resolve.valid && (i_resolve.kind == XL_RES_DONE) |->
                   (i_resolve.status inside {XL_ST_OK, XL_ST_NOT_MAPPED, XL_ST_RANGE,
                                             XL_ST_SEQ_OFF, XL_ST_BUS_ERROR}))
  else $error("resolve with an unknown status");

  if (NUM_PORTS < (1 << TKV_XL_PORT_W)) begin : g_check_port_range
    a_take_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_take.valid |-> i_take.port < xl_port_t'(NUM_PORTS))
    else $error("take on a port beyond NUM_PORTS");

    a_resolve_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_resolve.valid |-> i_resolve.port < xl_port_t'(NUM_PORTS))
    else $error("resolve on a port beyond NUM_PORTS");
  end

  if (RSP_DEPTH < (1 << TKV_XL_RSP_IDX_W)) begin : g_check_entry_range
    a_take_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_take.valid |-> i_take.entry < xl_rsp_idx_t'(RSP_DEPTH))
    else $error("take of an entry beyond RSP_DEPTH");

    a_resolve_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_resolve.valid |-> i_resolve.entry < xl_rsp_idx_t'(RSP_DEPTH))
    else $error("resolve of an entry beyond RSP_DEPTH");
  end

  if (NUM_MSHR < (1 << TKV_XL_MSHR_W)) begin : g_check_mshr_range
    a_resolve_mshr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_resolve.valid && (i_resolve.kind == XL_RES_WAIT) |->
                     i_resolve.mshr < xl_mshr_t'(NUM_MSHR))
    else $error("resolve waits on an MSHR beyond NUM_MSHR");

    a_attach_mshr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (|i_attach) |-> i_attach_mshr < xl_mshr_t'(NUM_MSHR))
    else $error("attach to an MSHR beyond NUM_MSHR");

    a_bcast_mshr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_bcast.valid |-> i_bcast.mshr < xl_mshr_t'(NUM_MSHR))
    else $error("broadcast of an MSHR beyond NUM_MSHR");
  end
`endif

endmodule
