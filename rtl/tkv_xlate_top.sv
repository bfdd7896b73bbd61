// Block-table translation unit top level
//
// Lookups run through one pipeline that the port front end picks into, ahead
// of which the invalidation control places its items. Misses wait in their
// response entries while the miss unit reads the pair, and the R beat
// completes every entry waiting on it. The top registers the reset once and
// gates the handshake outputs with it.
module tkv_xlate_top
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned NUM_PORTS = TKV_XL_NUM_PORTS_DEFAULT,
    parameter int unsigned TAG_W     = TKV_XL_TAG_W_DEFAULT,
    parameter int unsigned SEQ_W     = TKV_XL_SEQ_W_DEFAULT,
    parameter int unsigned BLOCK_W   = TKV_XL_BLOCK_W_DEFAULT,
    parameter int unsigned TLB_SETS  = TKV_XL_TLB_SETS_DEFAULT,
    parameter int unsigned TLB_WAYS  = TKV_XL_TLB_WAYS_DEFAULT,
    parameter int unsigned NUM_MSHR  = TKV_XL_NUM_MSHR_DEFAULT,
    parameter int unsigned RSP_DEPTH = TKV_XL_RSP_DEPTH_DEFAULT,
    parameter int unsigned ADDR_W    = TKV_XL_ADDR_W_DEFAULT,
    parameter int unsigned GEN_W     = TKV_XL_GEN_W_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookup channels
    input  logic [        NUM_PORTS-1:0] i_lk_valid,
    output logic [        NUM_PORTS-1:0] o_lk_ready,
    input  logic [  NUM_PORTS*TAG_W-1:0] i_lk_tag,
    input  logic [  NUM_PORTS*SEQ_W-1:0] i_lk_seq,
    input  logic [NUM_PORTS*BLOCK_W-1:0] i_lk_block,

    // Response channels
    output logic [                NUM_PORTS-1:0] o_lr_valid,
    input  logic [                NUM_PORTS-1:0] i_lr_ready,
    output logic [          NUM_PORTS*TAG_W-1:0] o_lr_tag,
    output logic [NUM_PORTS*TKV_XL_STATUS_W-1:0] o_lr_status,
    output logic [  NUM_PORTS*TKV_XL_PAGE_W-1:0] o_lr_page,

    // Invalidation channel
    input  logic                         i_inv_valid,
    output logic                         o_inv_ready,
    input  logic [TKV_XL_INV_KIND_W-1:0] i_inv_kind,
    input  logic [            SEQ_W-1:0] i_inv_seq,
    input  logic [          BLOCK_W-1:0] i_inv_block,
    output logic                         o_inv_done,

    // AXI4 read
    output logic                          o_axi_arvalid,
    input  logic                          i_axi_arready,
    output logic [   TKV_XL_AXI_ID_W-1:0] o_axi_arid,
    output logic [            ADDR_W-1:0] o_axi_araddr,
    output logic [  TKV_XL_AXI_LEN_W-1:0] o_axi_arlen,
    output logic [ TKV_XL_AXI_SIZE_W-1:0] o_axi_arsize,
    output logic [TKV_XL_AXI_BURST_W-1:0] o_axi_arburst,
    output logic                          o_axi_arlock,
    output logic [TKV_XL_AXI_CACHE_W-1:0] o_axi_arcache,
    output logic [ TKV_XL_AXI_PROT_W-1:0] o_axi_arprot,
    input  logic                          i_axi_rvalid,
    output logic                          o_axi_rready,
    input  logic [   TKV_XL_AXI_ID_W-1:0] i_axi_rid,
    input  logic [ TKV_XL_AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [ TKV_XL_AXI_RESP_W-1:0] i_axi_rresp,
    input  logic                          i_axi_rlast,

    // APB4
    input  logic                         i_psel,
    input  logic                         i_penable,
    input  logic                         i_pwrite,
    input  logic [TKV_XL_APB_ADDR_W-1:0] i_paddr,
    input  logic [TKV_XL_APB_DATA_W-1:0] i_pwdata,
    input  logic [TKV_XL_APB_STRB_W-1:0] i_pstrb,
    input  logic [                  2:0] i_pprot,
    output logic                         o_pready,
    output logic [TKV_XL_APB_DATA_W-1:0] o_prdata,
    output logic                         o_pslverr,

    output logic o_irq
);

  localparam int unsigned SLOTS = NUM_PORTS * RSP_DEPTH;

  // Parameter ranges
  if (NUM_PORTS < 1 || NUM_PORTS > TKV_XL_NUM_PORTS_MAX) begin : g_bad_num_ports
    $error("NUM_PORTS must be 1 to %0d", TKV_XL_NUM_PORTS_MAX);
  end
  if (TAG_W < 1 || TAG_W > TKV_XL_TAG_W_MAX) begin : g_bad_tag_w
    $error("TAG_W must be 1 to %0d", TKV_XL_TAG_W_MAX);
  end
  if (SEQ_W < TKV_XL_SEQ_W_MIN || SEQ_W > TKV_XL_SEQ_W_MAX) begin : g_bad_seq_w
    $error("SEQ_W must be %0d to %0d", TKV_XL_SEQ_W_MIN, TKV_XL_SEQ_W_MAX);
  end
  if (BLOCK_W < TKV_XL_BLOCK_W_MIN || BLOCK_W > TKV_XL_BLOCK_W_MAX) begin : g_bad_block_w
    $error("BLOCK_W must be %0d to %0d", TKV_XL_BLOCK_W_MIN, TKV_XL_BLOCK_W_MAX);
  end
  if (TLB_SETS < TKV_XL_TLB_SETS_MIN || TLB_SETS > TKV_XL_TLB_SETS_MAX ||
      (TLB_SETS & (TLB_SETS - 1)) != 0) begin : g_bad_tlb_sets
    $error(
        "TLB_SETS must be a power of two from %0d to %0d", TKV_XL_TLB_SETS_MIN, TKV_XL_TLB_SETS_MAX
    );
  end
  if (TLB_WAYS != 2 && TLB_WAYS != TKV_XL_TLB_WAYS_MAX) begin : g_bad_tlb_ways
    $error("TLB_WAYS must be 2 or %0d", TKV_XL_TLB_WAYS_MAX);
  end
  if (NUM_MSHR < TKV_XL_NUM_MSHR_MIN || NUM_MSHR > TKV_XL_NUM_MSHR_MAX) begin : g_bad_num_mshr
    $error("NUM_MSHR must be %0d to %0d", TKV_XL_NUM_MSHR_MIN, TKV_XL_NUM_MSHR_MAX);
  end
  if (RSP_DEPTH < TKV_XL_RSP_DEPTH_MIN || RSP_DEPTH > TKV_XL_RSP_DEPTH_MAX) begin : g_bad_rsp_depth
    $error("RSP_DEPTH must be %0d to %0d", TKV_XL_RSP_DEPTH_MIN, TKV_XL_RSP_DEPTH_MAX);
  end
  if (ADDR_W < TKV_XL_ADDR_W_MIN || ADDR_W > TKV_XL_ADDR_W_MAX) begin : g_bad_addr_w
    $error("ADDR_W must be %0d to %0d", TKV_XL_ADDR_W_MIN, TKV_XL_ADDR_W_MAX);
  end
  if (GEN_W < TKV_XL_GEN_W_MIN || GEN_W > TKV_XL_GEN_W_MAX) begin : g_bad_gen_w
    $error("GEN_W must be %0d to %0d", TKV_XL_GEN_W_MIN, TKV_XL_GEN_W_MAX);
  end

  // Reset register. Simulation starts it in reset, so that no check sees the
  // unknown state before the first edge that samples i_rst_n.
`ifndef SYNTHESIS
  /* verilator lint_off PROCASSINIT */
  logic rst_n_r = 1'b0;
  /* verilator lint_on PROCASSINIT */
`else
  logic rst_n_r;
`endif

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  // Buses between the units
  xl_inv_item_t                             item;
  xl_dir_write_t                            dir_write;
  xl_take_t                                 take;
  xl_pick_t                                 pick;
  xl_dir_read_t                             dir_read;
  logic                                     dir_read_done;
  logic                                     wrap;
  xl_seq_t                                  fill_seq;
  xl_gen_t                                  fill_gen;
  xl_resolve_t                              resolve;
  xl_taker_t                                taker;
  xl_bcast_t                                bcast;
  xl_fill_t                                 fill;
  logic          [               SLOTS-1:0] attach;
  logic          [               SLOTS-1:0] entry_free;
  logic          [            NUM_MSHR-1:0] mshr_busy;
  logic          [            NUM_MSHR-1:0] mshr_stale;
  xl_mshr_key_t  [            NUM_MSHR-1:0] mshr_key;
  logic          [            NUM_MSHR-1:0] mshr_free;
  logic                                     unissued;
  logic          [           NUM_PORTS-1:0] hs;
  logic          [           NUM_PORTS-1:0] hs_epoch;
  logic                                     epoch;
  logic                                     fifos_empty;
  logic                                     entries_pending;
  logic                                     miss_busy;
  logic                                     inv_busy;
  logic                                     cmd_done;
  logic                                     err_valid;
  xl_err_rec_t                              err_rec;
  logic          [         TKV_XL_SLOT_W:0] take_merges;
  logic          [TKV_XL_OUTSTANDING_W-1:0] outstanding;
  logic                                     ev_hit;
  logic                                     ev_miss;
  logic                                     ev_merge;
  xl_events_t                               events;
  xl_ctrl_reg_t                             ctrl;
  logic                                     cmd_setup;
  logic                                     cmd_valid;
  xl_cmd_op_e                               cmd_op;
  xl_inv_kind_e                             cmd_kind;
  xl_seq_t                                  cmd_seq;
  xl_block_t                                cmd_block;
  xl_dir_write_t                            cmd_write;
  logic                                     units_idle;

  // Ungated handshake outputs
  logic          [           NUM_PORTS-1:0] lk_ready;
  logic          [           NUM_PORTS-1:0] lr_valid;
  logic                                     inv_ready;
  logic                                     inv_done;
  logic                                     axi_arvalid;

  // Port front end
  tkv_xlate_front #(
      .NUM_PORTS(NUM_PORTS),
      .TAG_W    (TAG_W),
      .SEQ_W    (SEQ_W),
      .BLOCK_W  (BLOCK_W),
      .TLB_SETS (TLB_SETS),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_front (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n_r),
      .i_lk_valid  (i_lk_valid),
      .o_lk_ready  (lk_ready),
      .i_lk_tag    (i_lk_tag),
      .i_lk_seq    (i_lk_seq),
      .i_lk_block  (i_lk_block),
      .i_enable    (ctrl.enable),
      .i_item      (item),
      .i_epoch     (epoch),
      .i_entry_free(entry_free),
      .o_take      (take),
      .o_pick      (pick),
      .o_empty     (fifos_empty)
  );

  // Directory
  tkv_xlate_dir #(
      .SEQ_W  (SEQ_W),
      .BLOCK_W(BLOCK_W),
      .ADDR_W (ADDR_W),
      .GEN_W  (GEN_W)
  ) u_dir (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n_r),
      .i_pick     (pick),
      .i_item     (item),
      .i_write    (dir_write),
      .o_wrap     (wrap),
      .o_read     (dir_read),
      .o_read_done(dir_read_done),
      .i_fill_seq (fill_seq),
      .o_fill_gen (fill_gen)
  );

  // Lookup pipeline
  tkv_xlate_lookup #(
      .SEQ_W   (SEQ_W),
      .BLOCK_W (BLOCK_W),
      .TLB_SETS(TLB_SETS),
      .TLB_WAYS(TLB_WAYS),
      .NUM_MSHR(NUM_MSHR),
      .ADDR_W  (ADDR_W),
      .GEN_W   (GEN_W)
  ) u_lookup (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n_r),
      .i_pick      (pick),
      .i_dir       (dir_read),
      .i_item      (item),
      .i_wrap      (wrap),
      .i_mshr_busy (mshr_busy),
      .i_mshr_stale(mshr_stale),
      .i_mshr_key  (mshr_key),
      .i_mshr_free (mshr_free),
      .i_unissued  (unissued),
      .i_taker     (taker),
      .i_bcast     (bcast),
      .i_fill      (fill),
      .o_resolve   (resolve),
      .o_hit       (ev_hit),
      .o_miss      (ev_miss),
      .o_merge     (ev_merge)
  );

  // Miss unit
  tkv_xlate_miss #(
      .NUM_PORTS(NUM_PORTS),
      .SEQ_W    (SEQ_W),
      .BLOCK_W  (BLOCK_W),
      .NUM_MSHR (NUM_MSHR),
      .RSP_DEPTH(RSP_DEPTH),
      .ADDR_W   (ADDR_W),
      .GEN_W    (GEN_W)
  ) u_miss (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n_r),
      .i_resolve    (resolve),
      .i_item       (item),
      .i_wrap       (wrap),
      .i_ctrl       (ctrl),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arlock (o_axi_arlock),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .i_axi_rvalid (i_axi_rvalid),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .o_mshr_busy  (mshr_busy),
      .o_mshr_stale (mshr_stale),
      .o_mshr_key   (mshr_key),
      .o_mshr_free  (mshr_free),
      .o_unissued   (unissued),
      .o_taker      (taker),
      .o_attach     (attach),
      .o_bcast      (bcast),
      .o_fill       (fill),
      .o_fill_seq   (fill_seq),
      .i_fill_gen   (fill_gen),
      .o_err_valid  (err_valid),
      .o_err_rec    (err_rec),
      .o_take_merges(take_merges),
      .o_outstanding(outstanding),
      .o_busy       (miss_busy)
  );

  // Response buffers
  tkv_xlate_rsp #(
      .NUM_PORTS(NUM_PORTS),
      .TAG_W    (TAG_W),
      .NUM_MSHR (NUM_MSHR),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_rsp (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n_r),
      .i_take       (take),
      .i_resolve    (resolve),
      .i_bcast      (bcast),
      .i_attach     (attach),
      .i_attach_mshr(taker.mshr),
      .o_lr_valid   (lr_valid),
      .i_lr_ready   (i_lr_ready),
      .o_lr_tag     (o_lr_tag),
      .o_lr_status  (o_lr_status),
      .o_lr_page    (o_lr_page),
      .o_entry_free (entry_free),
      .o_hs         (hs),
      .o_hs_epoch   (hs_epoch),
      .o_pending    (entries_pending)
  );

  // Invalidation control
  tkv_xlate_inval #(
      .NUM_PORTS(NUM_PORTS),
      .SEQ_W    (SEQ_W),
      .BLOCK_W  (BLOCK_W),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_inval (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n_r),
      .i_inv_valid(i_inv_valid),
      .o_inv_ready(inv_ready),
      .i_inv_kind (i_inv_kind),
      .i_inv_seq  (i_inv_seq),
      .i_inv_block(i_inv_block),
      .o_inv_done (inv_done),
      .i_cmd_setup(cmd_setup),
      .i_cmd_valid(cmd_valid),
      .i_cmd_op   (cmd_op),
      .i_cmd_kind (cmd_kind),
      .i_cmd_seq  (cmd_seq),
      .i_cmd_block(cmd_block),
      .i_cmd_write(cmd_write),
      .i_take     (take),
      .i_hs       (hs),
      .i_hs_epoch (hs_epoch),
      .o_item     (item),
      .o_write    (dir_write),
      .o_epoch    (epoch),
      .o_busy     (inv_busy),
      .o_cmd_done (cmd_done)
  );

  // Register block
  always_comb begin
    events             = '0;
    events.lookup      = take.valid;
    events.hit         = ev_hit;
    events.miss        = ev_miss;
    events.merge       = ev_merge;
    events.take_merges = take_merges;
    events.bus_error   = err_valid;
  end

  assign units_idle = fifos_empty && !entries_pending && !miss_busy && !inv_busy;

  tkv_xlate_regs #(
      .NUM_PORTS(NUM_PORTS),
      .TAG_W    (TAG_W),
      .SEQ_W    (SEQ_W),
      .BLOCK_W  (BLOCK_W),
      .TLB_SETS (TLB_SETS),
      .TLB_WAYS (TLB_WAYS),
      .NUM_MSHR (NUM_MSHR),
      .RSP_DEPTH(RSP_DEPTH),
      .ADDR_W   (ADDR_W),
      .GEN_W    (GEN_W)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n_r),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_pready     (o_pready),
      .o_prdata     (o_prdata),
      .o_pslverr    (o_pslverr),
      .o_irq        (o_irq),
      .o_ctrl       (ctrl),
      .o_cmd_setup  (cmd_setup),
      .o_cmd_valid  (cmd_valid),
      .o_cmd_op     (cmd_op),
      .o_cmd_kind   (cmd_kind),
      .o_cmd_seq    (cmd_seq),
      .o_cmd_block  (cmd_block),
      .o_cmd_write  (cmd_write),
      .i_busy       (inv_busy),
      .i_cmd_done   (cmd_done),
      .i_read_done  (dir_read_done),
      .i_read       (dir_read),
      .i_events     (events),
      .i_err_valid  (err_valid),
      .i_err_rec    (err_rec),
      .i_outstanding(outstanding),
      .i_idle       (units_idle)
  );

  // Handshake outputs held low in reset
  assign o_lk_ready    = lk_ready & {NUM_PORTS{rst_n_r}};
  assign o_lr_valid    = lr_valid & {NUM_PORTS{rst_n_r}};
  assign o_inv_ready   = inv_ready && rst_n_r;
  assign o_inv_done    = inv_done && rst_n_r;
  assign o_axi_arvalid = axi_arvalid && rst_n_r;
  assign o_axi_rready  = 1'b1;

  // Assertions
`ifndef SYNTHESIS
  // Entries in use at the pick of an invalidation or a WRITE, until they are
  // free again. A READ waits for no lookup.
  logic [SLOTS-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      owed_r <= '0;
    end else if (item.valid && item.item != XL_ITEM_READ) begin
      owed_r <= ~entry_free;
    end else begin
      owed_r <= owed_r & ~entry_free;
    end
  end

  a_done_after_older_answers :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) (inv_done || cmd_done) |-> owed_r == '0)
  else $error("invalidation done before every lookup picked ahead of it was answered");
`endif

endmodule
