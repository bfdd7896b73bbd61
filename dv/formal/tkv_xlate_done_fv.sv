// Invalidation done rule and response entries of the translation unit
module tkv_xlate_done_fv
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 2,
    parameter int unsigned TAG_W = 3,
    parameter int unsigned SEQ_W = 4,
    parameter int unsigned BLOCK_W = 8,
    parameter int unsigned TLB_SETS = 16,
    parameter int unsigned NUM_MSHR = 2,
    parameter int unsigned RSP_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookup and response channels
    input logic [NUM_PORTS-1:0]              i_lk_valid,
    input logic [NUM_PORTS-1:0][  TAG_W-1:0] i_lk_tag,
    input logic [NUM_PORTS-1:0][  SEQ_W-1:0] i_lk_seq,
    input logic [NUM_PORTS-1:0][BLOCK_W-1:0] i_lk_block,
    input logic [NUM_PORTS-1:0]              i_lr_ready,

    // Invalidation channel
    input logic                         i_inv_valid,
    input logic [TKV_XL_INV_KIND_W-1:0] i_inv_kind,
    input logic [            SEQ_W-1:0] i_inv_seq,
    input logic [          BLOCK_W-1:0] i_inv_block,

    // Register block
    input logic          i_enable,
    input logic          i_cmd_setup,
    input logic          i_cmd_valid,
    input xl_cmd_op_e    i_cmd_op,
    input xl_inv_kind_e  i_cmd_kind,
    input xl_seq_t       i_cmd_seq,
    input xl_block_t     i_cmd_block,
    input xl_dir_write_t i_cmd_write,

    // Lookup pipeline and miss unit
    input xl_resolve_t                                i_resolve,
    input xl_bcast_t                                  i_bcast,
    input logic        [NUM_PORTS-1:0][RSP_DEPTH-1:0] i_attach,
    input xl_mshr_t                                   i_attach_mshr
);

  localparam int unsigned MSHR_IDX_W = $clog2(NUM_MSHR);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned LOOKUP_W = TAG_W + SEQ_W + BLOCK_W;

  // Every page bit takes the same path, so two data bits per page are enough
  localparam int unsigned PAGE_DATA_W = 2;

  // Edges counted from an acceptance or an older handshake, saturating
  localparam int unsigned SINCE_W = 3;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [PAGE_DATA_W-1:0] page_data_t;
  typedef logic [MSHR_IDX_W-1:0] mshr_idx_t;
  typedef logic [TKV_XL_STATUS_W-1:0] status_t;
  typedef logic [SINCE_W-1:0] since_t;
  typedef logic [1:0] fifo_count_t;

  // States of the invalidation control
  localparam logic [2:0] INV_IDLE = 3'd0;
  localparam logic [2:0] INV_PICK = 3'd1;
  localparam logic [2:0] INV_DRAIN = 3'd2;
  localparam logic [2:0] INV_READ = 3'd3;
  localparam logic [2:0] INV_LOAD = 3'd4;

  // Units under test, wired as in the top
  logic          [NUM_PORTS-1:0]                      lk_ready;
  logic          [NUM_PORTS-1:0]                      lr_valid;
  logic          [NUM_PORTS-1:0][          TAG_W-1:0] lr_tag;
  logic          [NUM_PORTS-1:0][TKV_XL_STATUS_W-1:0] lr_status;
  logic          [NUM_PORTS-1:0][  TKV_XL_PAGE_W-1:0] lr_page;
  logic          [NUM_PORTS-1:0][      RSP_DEPTH-1:0] entry_free;
  logic          [NUM_PORTS-1:0]                      hs;
  logic          [NUM_PORTS-1:0]                      hs_epoch;
  logic                                               pending;
  xl_take_t                                           take;
  xl_pick_t                                           pick;
  logic                                               fifos_empty;
  xl_inv_item_t                                       item;
  xl_dir_write_t                                      dir_write;
  logic                                               epoch;
  logic                                               inv_ready;
  logic                                               inv_done;
  logic                                               busy;
  logic                                               cmd_done;

  tkv_xlate_front #(
      .NUM_PORTS(NUM_PORTS),
      .TAG_W    (TAG_W),
      .SEQ_W    (SEQ_W),
      .BLOCK_W  (BLOCK_W),
      .TLB_SETS (TLB_SETS),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_front (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lk_valid  (i_lk_valid),
      .o_lk_ready  (lk_ready),
      .i_lk_tag    (i_lk_tag),
      .i_lk_seq    (i_lk_seq),
      .i_lk_block  (i_lk_block),
      .i_enable    (i_enable),
      .i_item      (item),
      .i_epoch     (epoch),
      .i_entry_free(entry_free),
      .o_take      (take),
      .o_pick      (pick),
      .o_empty     (fifos_empty)
  );

  tkv_xlate_rsp #(
      .NUM_PORTS(NUM_PORTS),
      .TAG_W    (TAG_W),
      .NUM_MSHR (NUM_MSHR),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_rsp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_take       (take),
      .i_resolve    (i_resolve),
      .i_bcast      (i_bcast),
      .i_attach     (i_attach),
      .i_attach_mshr(i_attach_mshr),
      .o_lr_valid   (lr_valid),
      .i_lr_ready   (i_lr_ready),
      .o_lr_tag     (lr_tag),
      .o_lr_status  (lr_status),
      .o_lr_page    (lr_page),
      .o_entry_free (entry_free),
      .o_hs         (hs),
      .o_hs_epoch   (hs_epoch),
      .o_pending    (pending)
  );

  tkv_xlate_inval #(
      .NUM_PORTS(NUM_PORTS),
      .SEQ_W    (SEQ_W),
      .BLOCK_W  (BLOCK_W),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_inval (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_inv_valid(i_inv_valid),
      .o_inv_ready(inv_ready),
      .i_inv_kind (i_inv_kind),
      .i_inv_seq  (i_inv_seq),
      .i_inv_block(i_inv_block),
      .o_inv_done (inv_done),
      .i_cmd_setup(i_cmd_setup),
      .i_cmd_valid(i_cmd_valid),
      .i_cmd_op   (i_cmd_op),
      .i_cmd_kind (i_cmd_kind),
      .i_cmd_seq  (i_cmd_seq),
      .i_cmd_block(i_cmd_block),
      .i_cmd_write(i_cmd_write),
      .i_take     (take),
      .i_hs       (hs),
      .i_hs_epoch (hs_epoch),
      .o_item     (item),
      .o_write    (dir_write),
      .o_epoch    (epoch),
      .o_busy     (busy),
      .o_cmd_done (cmd_done)
  );

  // Reset in the first cycle, and at any later cycle
  logic started_r = 1'b0;
  logic checking;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign checking = started_r && i_rst_n;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Record of the port FIFOs, head first
  fifo_count_t   [NUM_PORTS-1:0]                 fifo_count_r;
  tag_t          [NUM_PORTS-1:0][FIFO_DEPTH-1:0] fifo_tag_r;
  logic          [NUM_PORTS-1:0][FIFO_DEPTH-1:0] fifo_half_r;

  // Record of the response entries, by the port and entry that the take names
  xl_rsp_state_e [NUM_PORTS-1:0][ RSP_DEPTH-1:0] state_r;
  xl_rsp_state_e [NUM_PORTS-1:0][ RSP_DEPTH-1:0] state_nxt;
  tag_t          [NUM_PORTS-1:0][ RSP_DEPTH-1:0] tag_r;
  logic          [NUM_PORTS-1:0][ RSP_DEPTH-1:0] half_r;
  logic          [NUM_PORTS-1:0][ RSP_DEPTH-1:0] epoch_r;
  mshr_idx_t     [NUM_PORTS-1:0][ RSP_DEPTH-1:0] mshr_r;
  status_t       [NUM_PORTS-1:0][ RSP_DEPTH-1:0] status_r;
  page_data_t    [NUM_PORTS-1:0][ RSP_DEPTH-1:0] page_r;
  logic          [NUM_PORTS-1:0][ RSP_DEPTH-1:0] shown_r;

  // Entries in use at the pick of the invalidation in progress
  logic          [NUM_PORTS-1:0][ RSP_DEPTH-1:0] owed_r;

  // Invalidation or command in progress
  logic                                          open_r;
  logic                                          open_chan_r;
  logic                                          open_read_r;
  logic                                          pick_due_r;
  since_t                                        since_r;
  logic                                          setup_r;
  logic                                          setup_ready_r;
  logic          [NUM_PORTS-1:0]                 hs_r;
  logic          [NUM_PORTS-1:0]                 hs_epoch_r;

  // Events of this cycle
  logic          [NUM_PORTS-1:0]                 accept;
  logic                                          accept_inv;
  logic                                          accept_any;
  logic          [NUM_PORTS-1:0][ RSP_DEPTH-1:0] take_hit;
  logic          [NUM_PORTS-1:0][ RSP_DEPTH-1:0] resolve_hit;
  logic          [NUM_PORTS-1:0][ RSP_DEPTH-1:0] bcast_hit;
  logic          [NUM_PORTS-1:0][ RSP_DEPTH-1:0] show_match;
  logic          [NUM_PORTS-1:0][ RSP_DEPTH-1:0] shown_now;
  logic          [NUM_PORTS-1:0][ RSP_DEPTH-1:0] release_hit;
  logic          [NUM_PORTS-1:0]                 show_active;
  logic          [NUM_PORTS-1:0]                 new_show;
  logic          [NUM_PORTS-1:0]                 shown_ok;
  logic                                          old_answered;
  logic                                          closing;
  status_t                                       even_status;
  status_t                                       odd_status;

  assign accept     = i_lk_valid & lk_ready;
  assign accept_inv = i_inv_valid && inv_ready;
  assign accept_any = accept_inv || i_cmd_valid;

  always_comb begin
    if (i_bcast.error) begin
      even_status = XL_ST_BUS_ERROR;
      odd_status  = XL_ST_BUS_ERROR;
    end else begin
      even_status = i_bcast.data.even.mapped ? XL_ST_OK : XL_ST_NOT_MAPPED;
      odd_status  = i_bcast.data.odd.mapped ? XL_ST_OK : XL_ST_NOT_MAPPED;
    end
  end

  // Writers and the response of this cycle
  always_comb begin
    old_answered = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      show_active[p] = |shown_r[p];
      new_show[p]    = lr_valid[p] && !show_active[p];
      shown_ok[p]    = 1'b0;
      for (int e = 0; e < RSP_DEPTH; e++) begin
        take_hit[p][e] = take.valid && (take.port == xl_port_t'(p)) &&
            (take.entry == xl_rsp_idx_t'(e));
        resolve_hit[p][e] = i_resolve.valid && (i_resolve.port == xl_port_t'(p)) &&
            (i_resolve.entry == xl_rsp_idx_t'(e));
        bcast_hit[p][e] = i_bcast.valid && (state_r[p][e] == XL_RSP_WAIT) &&
            (mshr_r[p][e] == i_bcast.mshr[MSHR_IDX_W-1:0]);
        show_match[p][e] = (state_r[p][e] == XL_RSP_DONE) && (tag_r[p][e] == lr_tag[p]) &&
            (status_r[p][e] == lr_status[p]) &&
            ((status_r[p][e] != XL_ST_OK) || (lr_page[p] == xl_page_t'(page_r[p][e])));
        shown_now[p][e] = shown_r[p][e] || (new_show[p] && show_match[p][e] && !shown_r[p][e]);
        release_hit[p][e] = hs[p] && shown_now[p][e];
        if (shown_now[p][e] && show_match[p][e]) shown_ok[p] = 1'b1;
        if (release_hit[p][e] && (owed_r[p][e] || (pick_due_r && !open_read_r)))
          old_answered = 1'b1;
      end
    end
  end

  always_comb begin
    state_nxt = state_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int e = 0; e < RSP_DEPTH; e++) begin
        if (take_hit[p][e]) state_nxt[p][e] = XL_RSP_PIPE;
        if (resolve_hit[p][e]) begin
          case (i_resolve.kind)
            XL_RES_WAIT:     state_nxt[p][e] = XL_RSP_WAIT;
            XL_RES_UNISSUED: state_nxt[p][e] = XL_RSP_UNISSUED;
            default:         state_nxt[p][e] = XL_RSP_DONE;
          endcase
        end
        if (bcast_hit[p][e]) state_nxt[p][e] = XL_RSP_DONE;
        if (i_attach[p][e]) state_nxt[p][e] = XL_RSP_WAIT;
        if (release_hit[p][e]) state_nxt[p][e] = XL_RSP_FREE;
      end
    end
  end

  assign closing = open_r && (open_chan_r ? inv_done : !busy);

  // Neighbour rules
  //
  // A requester keeps its tags unique among its lookups not yet answered.
  // The register block starts a command only in the access cycle after a CMD
  // setup cycle and only while BUSY is clear. Resolve names a PIPE entry, an
  // attach only UNISSUED entries, and table pages keep their low bits.
  always_comb begin
    if (checking) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (accept[p]) begin
          for (int i = 0; i < FIFO_DEPTH; i++) begin
            if (i < int'(fifo_count_r[p])) assume (fifo_tag_r[p][i] != tag_t'(i_lk_tag[p]));
          end
          for (int e = 0; e < RSP_DEPTH; e++) begin
            if ((state_r[p][e] != XL_RSP_FREE) && !release_hit[p][e])
              assume (tag_r[p][e] != tag_t'(i_lk_tag[p]));
          end
        end
        for (int e = 0; e < RSP_DEPTH; e++) begin
          if (resolve_hit[p][e]) assume (state_r[p][e] == XL_RSP_PIPE);
          if (i_attach[p][e]) assume (state_r[p][e] == XL_RSP_UNISSUED);
        end
      end

      if (setup_r) assume (!i_cmd_setup);
      if (i_cmd_valid) begin
        assume (setup_r && !busy);
        assume (i_cmd_op != XL_CMD_NONE);
        if (i_cmd_op == XL_CMD_INVALIDATE) assume (i_cmd_kind != XL_INV_RSVD);
      end

      if (i_resolve.valid) begin
        assume (i_resolve.port < xl_port_t'(NUM_PORTS));
        assume (i_resolve.entry < xl_rsp_idx_t'(RSP_DEPTH));
        assume (i_resolve.kind inside {XL_RES_DONE, XL_RES_WAIT, XL_RES_UNISSUED});
        assume (i_resolve.mshr < xl_mshr_t'(NUM_MSHR));
        assume (i_resolve.status inside {XL_ST_OK, XL_ST_NOT_MAPPED, XL_ST_RANGE, XL_ST_SEQ_OFF,
                                         XL_ST_BUS_ERROR});
        assume (i_resolve.page[TKV_XL_PAGE_W-1:PAGE_DATA_W] == '0);
      end
      if (i_bcast.valid) begin
        assume (i_bcast.mshr < xl_mshr_t'(NUM_MSHR));
        assume (i_bcast.data.even.page[TKV_XL_PAGE_W-1:PAGE_DATA_W] == '0);
        assume (i_bcast.data.odd.page[TKV_XL_PAGE_W-1:PAGE_DATA_W] == '0);
      end
      if (i_attach != '0) assume (i_attach_mshr < xl_mshr_t'(NUM_MSHR));
    end
  end

  // Record updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_count_r <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int e = 0; e < RSP_DEPTH; e++) begin
          state_r[p][e] <= XL_RSP_FREE;
        end
      end
      shown_r       <= '0;
      owed_r        <= '0;
      open_r        <= 1'b0;
      open_chan_r   <= 1'b0;
      open_read_r   <= 1'b0;
      pick_due_r    <= 1'b0;
      since_r       <= '0;
      setup_r       <= 1'b0;
      setup_ready_r <= 1'b1;
      hs_r          <= '0;
    end else begin
      // Port FIFOs
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic pop;
        pop = take.valid && (take.port == xl_port_t'(p));
        if (pop) begin
          fifo_tag_r[p][0]  <= fifo_tag_r[p][1];
          fifo_half_r[p][0] <= fifo_half_r[p][1];
        end
        if (accept[p]) begin
          if (fifo_count_r[p] == fifo_count_t'(pop ? 1 : 0)) begin
            fifo_tag_r[p][0]  <= tag_t'(i_lk_tag[p]);
            fifo_half_r[p][0] <= i_lk_block[p][0];
          end else begin
            fifo_tag_r[p][1]  <= tag_t'(i_lk_tag[p]);
            fifo_half_r[p][1] <= i_lk_block[p][0];
          end
        end
        fifo_count_r[p] <= fifo_count_r[p] + fifo_count_t'(accept[p]) - fifo_count_t'(pop);
      end

      // Response entries
      state_r <= state_nxt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int e = 0; e < RSP_DEPTH; e++) begin
          if (take_hit[p][e]) begin
            tag_r[p][e]   <= take.tag[TAG_W-1:0];
            half_r[p][e]  <= take.half;
            epoch_r[p][e] <= take.epoch;
          end
          if (resolve_hit[p][e] && (i_resolve.kind == XL_RES_WAIT)) begin
            mshr_r[p][e] <= i_resolve.mshr[MSHR_IDX_W-1:0];
          end
          if (i_attach[p][e]) begin
            mshr_r[p][e] <= i_attach_mshr[MSHR_IDX_W-1:0];
          end
          if (resolve_hit[p][e] && (i_resolve.kind == XL_RES_DONE)) begin
            status_r[p][e] <= i_resolve.status;
            page_r[p][e]   <= i_resolve.page[PAGE_DATA_W-1:0];
          end
          if (bcast_hit[p][e]) begin
            status_r[p][e] <= half_r[p][e] ? odd_status : even_status;
            page_r[p][e] <= half_r[p][e] ? i_bcast.data.odd.page[PAGE_DATA_W-1:0] :
                i_bcast.data.even.page[PAGE_DATA_W-1:0];
          end
          shown_r[p][e] <= shown_now[p][e] && !release_hit[p][e];
          if (pick_due_r && !open_read_r) begin
            owed_r[p][e] <= state_nxt[p][e] != XL_RSP_FREE;
          end else if (release_hit[p][e]) begin
            owed_r[p][e] <= 1'b0;
          end
        end
      end

      // Invalidation or command
      if (accept_any) begin
        open_r      <= 1'b1;
        open_chan_r <= accept_inv;
        open_read_r <= i_cmd_valid && (i_cmd_op == XL_CMD_READ);
      end else if (closing) begin
        open_r      <= 1'b0;
        open_chan_r <= 1'b0;
        open_read_r <= 1'b0;
      end
      pick_due_r <= accept_any;
      if (accept_any || old_answered) begin
        since_r <= '0;
      end else if (since_r != '1) begin
        since_r <= since_r + 1'b1;
      end

      setup_r       <= i_cmd_setup;
      setup_ready_r <= i_cmd_setup;
      hs_r          <= hs;
      hs_epoch_r    <= hs_epoch;
    end
  end

  // Links between the record and the unit registers, asserted with the
  // properties so that the induction starts only from states they allow
  typedef logic [LOOKUP_W-1:0] lookup_bits_t;

  logic [NUM_PORTS-1:0] fifo_links;
  logic                 entry_links;
  logic                 inval_links;
  logic                 record_sound;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_fifo_links
    lookup_bits_t head_bits;
    lookup_bits_t next_bits;

    assign head_bits = u_front.g_port[p].u_fifo.mem_r[u_front.g_port[p].u_fifo.rd_ptr_r];
    assign next_bits = u_front.g_port[p].u_fifo.mem_r[!u_front.g_port[p].u_fifo.rd_ptr_r];

    always_comb begin
      fifo_links[p] = (u_front.g_port[p].u_fifo.count_r == fifo_count_r[p]) &&
          (fifo_count_r[p] <= fifo_count_t'(FIFO_DEPTH)) &&
          (u_front.g_port[p].u_fifo.wr_ptr_r ==
           (u_front.g_port[p].u_fifo.rd_ptr_r ^ fifo_count_r[p][0]));
      if (u_front.ready_r[p] && (fifo_count_r[p] > fifo_count_t'(1))) fifo_links[p] = 1'b0;
      if (fifo_count_r[p] >= fifo_count_t'(1)) begin
        if (head_bits[LOOKUP_W-1-:TAG_W] != fifo_tag_r[p][0]) fifo_links[p] = 1'b0;
        if (head_bits[0] != fifo_half_r[p][0]) fifo_links[p] = 1'b0;
      end
      if (fifo_count_r[p] == fifo_count_t'(2)) begin
        if (next_bits[LOOKUP_W-1-:TAG_W] != fifo_tag_r[p][1]) fifo_links[p] = 1'b0;
        if (next_bits[0] != fifo_half_r[p][1]) fifo_links[p] = 1'b0;
      end
    end
  end

  // Older of two entries of a port by the age bits
  function automatic logic older(input logic [RSP_DEPTH*(RSP_DEPTH-1)/2-1:0] age,
                                 input int unsigned a, input int unsigned b);
    if (a > b) return !age[a*(a-1)/2+b];
    return age[b*(b-1)/2+a];
  endfunction

  always_comb begin
    entry_links = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (u_rsp.out_valid_r[p] != (|shown_now[p])) entry_links = 1'b0;
      for (int e = 0; e < RSP_DEPTH; e++) begin
        if (u_rsp.state_r[p][e] != state_r[p][e]) entry_links = 1'b0;
        if (u_rsp.shown_r[p][e] != shown_now[p][e]) entry_links = 1'b0;
        if (state_r[p][e] != XL_RSP_FREE) begin
          if (u_rsp.tag_r[p][e] != tag_r[p][e]) entry_links = 1'b0;
          if (u_rsp.half_r[p][e] != half_r[p][e]) entry_links = 1'b0;
          if (u_rsp.epoch_r[p][e] != epoch_r[p][e]) entry_links = 1'b0;
        end
        if ((state_r[p][e] == XL_RSP_WAIT) && (u_rsp.mshr_r[p][e] != mshr_r[p][e]))
          entry_links = 1'b0;
        if (state_r[p][e] == XL_RSP_DONE) begin
          if (u_rsp.status_r[p][e] != status_r[p][e]) entry_links = 1'b0;
          if (u_rsp.page_r[p][e] != xl_page_t'(page_r[p][e])) entry_links = 1'b0;
        end
        if (shown_now[p][e]) begin
          if (u_rsp.out_tag_r[p] != tag_r[p][e]) entry_links = 1'b0;
          if (u_rsp.out_status_r[p] != status_r[p][e]) entry_links = 1'b0;
          if (u_rsp.out_page_r[p] != ((status_r[p][e] == XL_ST_OK) ? xl_page_t'(page_r[p][e]) : '0))
            entry_links = 1'b0;
          if (u_rsp.out_epoch_r[p] != epoch_r[p][e]) entry_links = 1'b0;
        end
        for (int f = 0; f < RSP_DEPTH; f++) begin
          for (int g = 0; g < RSP_DEPTH; g++) begin
            if ((e != f) && (f != g) && (e != g) && (state_r[p][e] != XL_RSP_FREE) &&
                (state_r[p][f] != XL_RSP_FREE) && (state_r[p][g] != XL_RSP_FREE) &&
                older(
                    u_rsp.age_r[p], e, f
                ) && older(
                    u_rsp.age_r[p], f, g
                ) && !older(
                    u_rsp.age_r[p], e, g
                ))
              entry_links = 1'b0;
          end
        end
      end
    end
  end

  // Old epoch count of the unit against the entries in use and the
  // handshakes still in its count pipeline
  logic [1:0][3:0] inflight_expect;

  always_comb begin
    inflight_expect = '0;
    for (int x = 0; x < 2; x++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (hs_r[p] && (hs_epoch_r[p] == x[0])) inflight_expect[x] = inflight_expect[x] + 1'b1;
        for (int e = 0; e < RSP_DEPTH; e++) begin
          if ((state_r[p][e] != XL_RSP_FREE) && (epoch_r[p][e] == x[0]))
            inflight_expect[x] = inflight_expect[x] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic draining;
    draining = (u_inval.state_r == INV_DRAIN);
    inval_links = (u_inval.busy_r == (u_inval.state_r != INV_IDLE)) &&
        (u_inval.item_valid_r == (u_inval.state_r == INV_PICK)) &&
        (u_inval.item_valid_r == pick_due_r) &&
        (u_inval.ready_r == ((u_inval.state_r == INV_IDLE) && !setup_ready_r)) &&
        (u_inval.hs_r == hs_r) && (((u_inval.hs_epoch_r ^ hs_epoch_r) & hs_r) == '0);
    for (int x = 0; x < 2; x++) begin
      if (32'(u_inval.inflight_r[x]) != 32'(inflight_expect[x])) inval_links = 1'b0;
    end
    if (!draining && (u_inval.inflight_r[!u_inval.epoch_r] != '0)) inval_links = 1'b0;
    if (pick_due_r && !(open_r && (since_r == '0))) inval_links = 1'b0;
    if (!open_r) begin
      if ((u_inval.state_r != INV_IDLE) || u_inval.done_r) inval_links = 1'b0;
    end else if (open_chan_r) begin
      if (u_inval.from_cmd_r) inval_links = 1'b0;
      if (!(u_inval.item_r inside {XL_ITEM_PAIR, XL_ITEM_SEQ, XL_ITEM_ALL})) inval_links = 1'b0;
      if (!(((u_inval.state_r inside {INV_PICK, INV_DRAIN}) && !u_inval.done_r) ||
            ((u_inval.state_r == INV_IDLE) && u_inval.done_r)))
        inval_links = 1'b0;
    end else if (open_read_r) begin
      if (!u_inval.from_cmd_r || u_inval.done_r) inval_links = 1'b0;
      if (u_inval.item_r != XL_ITEM_READ) inval_links = 1'b0;
      case (since_r)
        3'd0: if (u_inval.state_r != INV_PICK) inval_links = 1'b0;
        3'd1: if (u_inval.state_r != INV_READ) inval_links = 1'b0;
        3'd2: if (u_inval.state_r != INV_LOAD) inval_links = 1'b0;
        3'd3: if (u_inval.state_r != INV_IDLE) inval_links = 1'b0;
        default: inval_links = 1'b0;
      endcase
    end else begin
      if (!u_inval.from_cmd_r || u_inval.done_r) inval_links = 1'b0;
      if (u_inval.item_r == XL_ITEM_READ) inval_links = 1'b0;
      if (!(u_inval.state_r inside {INV_IDLE, INV_PICK, INV_DRAIN})) inval_links = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int e = 0; e < RSP_DEPTH; e++) begin
        if (owed_r[p][e] != (draining && (state_r[p][e] != XL_RSP_FREE) &&
                             (epoch_r[p][e] != u_inval.epoch_r)))
          inval_links = 1'b0;
      end
    end
  end

  // The record itself: tags unique per port, one shown DONE entry a port,
  // owed entries in use
  always_comb begin
    record_sound = !(open_chan_r && open_read_r) && (open_r || !(open_chan_r || open_read_r));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ((shown_r[p] & (shown_r[p] - 1'b1)) != '0) record_sound = 1'b0;
      if ((fifo_count_r[p] == fifo_count_t'(2)) && (fifo_tag_r[p][0] == fifo_tag_r[p][1]))
        record_sound = 1'b0;
      for (int e = 0; e < RSP_DEPTH; e++) begin
        if (shown_r[p][e] && (state_r[p][e] != XL_RSP_DONE)) record_sound = 1'b0;
        if (owed_r[p][e] && (state_r[p][e] == XL_RSP_FREE)) record_sound = 1'b0;
        if (!(state_r[p][e] inside {XL_RSP_FREE, XL_RSP_PIPE, XL_RSP_WAIT, XL_RSP_UNISSUED,
                                    XL_RSP_DONE}))
          record_sound = 1'b0;
        if (state_r[p][e] != XL_RSP_FREE) begin
          for (int i = 0; i < FIFO_DEPTH; i++) begin
            if ((i < int'(fifo_count_r[p])) && (fifo_tag_r[p][i] == tag_r[p][e]))
              record_sound = 1'b0;
          end
          for (int f = 0; f < e; f++) begin
            if ((state_r[p][f] != XL_RSP_FREE) && (tag_r[p][f] == tag_r[p][e])) record_sound = 1'b0;
          end
        end
      end
    end
  end

  // Properties
  logic take_ok;

  always_comb begin
    take_ok = 1'b1;
    if (take.valid) begin
      take_ok = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int e = 0; e < RSP_DEPTH; e++) begin
          if (take_hit[p][e] && (state_r[p][e] == XL_RSP_FREE) &&
              (fifo_count_r[p] != '0) && (take.tag[TAG_W-1:0] == fifo_tag_r[p][0]) &&
              (take.half == fifo_half_r[p][0]))
            take_ok = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (checking) begin
      assert (fifo_links == '1);
      assert (entry_links);
      assert (inval_links);
      assert (record_sound);

      // Done only after every lookup picked before the invalidation has had
      // its response handshake, for the channel and for a command other
      // than READ, and no lookup picked at the invalidation's own pick
      if (inv_done) assert (owed_r == '0);
      if (open_r && !open_chan_r && !open_read_r && !busy) assert (owed_r == '0);
      assert (item.valid == pick_due_r);
      if (pick_due_r) assert (!take.valid);

      // One item at a time, each done once and within the bound of 4 edges
      // from the later of its acceptance and the last older handshake
      if (accept_any) assert (!open_r || closing);
      if (inv_ready) assert (!open_r || closing);
      if (inv_done) assert (open_r && open_chan_r);
      if (busy) assert (open_r);
      if (open_chan_r && (owed_r == '0)) assert (since_r < since_t'(4));
      if (open_r && !open_chan_r && !open_read_r && (owed_r == '0) && (since_r >= since_t'(4)))
        assert (!busy);
      if (open_read_r) assert (busy == (since_r < since_t'(3)));

      // Every take fills a free entry with the head of its port's FIFO, every
      // response shown is a DONE entry with what was written into it, it
      // stays until its handshake, and the entry is free from then on
      assert (take_ok);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (lr_valid[p]) assert (shown_ok[p]);
        if (show_active[p]) assert (lr_valid[p]);
        for (int e = 0; e < RSP_DEPTH; e++) begin
          assert (entry_free[p][e] == (state_r[p][e] == XL_RSP_FREE));
          if (release_hit[p][e]) assert (hs_epoch[p] == epoch_r[p][e]);
        end
      end
    end
  end

`ifdef COVER
  // Reachability of the drain: invalidations done after older lookups, and
  // a second one that waits for lookups picked while the first was open
  logic                                had_owed_r;
  logic                                crossed_r;
  logic [NUM_PORTS-1:0][RSP_DEPTH-1:0] taken_open_r;
  logic [          1:0]                drained_r;
  logic                                drain_close;

  assign drain_close = closing && !open_read_r && had_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      had_owed_r   <= 1'b0;
      crossed_r    <= 1'b0;
      taken_open_r <= '0;
      drained_r    <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int e = 0; e < RSP_DEPTH; e++) begin
          if (take_hit[p][e]) taken_open_r[p][e] <= open_r && !closing;
        end
      end
      if (pick_due_r && !open_read_r) begin
        had_owed_r <= (state_nxt != '0);
        crossed_r  <= 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int e = 0; e < RSP_DEPTH; e++) begin
            if ((state_nxt[p][e] != XL_RSP_FREE) && taken_open_r[p][e]) crossed_r <= 1'b1;
          end
        end
      end
      if (drain_close && (drained_r != '1)) drained_r <= drained_r + 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      cover (inv_done && had_owed_r);
      cover (drain_close && !open_chan_r);
      cover (open_read_r && !busy && (state_r != '0));
      cover (drain_close && crossed_r && (drained_r == 2'd1));
    end
  end
`endif

endmodule
