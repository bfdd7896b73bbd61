// Miss unit of the translation unit: MSHRs, AR issue and R beat decode
//
// An MSHR is allocated by the miss in resolve or by the unissued taker, never
// both in one cycle, and its read joins the AR queue in allocation order. The R
// channel is registered at the pins, and the registered beat is decoded in the
// next cycle, which broadcasts it to the waiting entries, frees its MSHR and
// decides the fill against the invalidation picked at the same edge.
module tkv_xlate_miss
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned NUM_PORTS = TKV_XL_NUM_PORTS_DEFAULT,
    parameter int unsigned SEQ_W     = TKV_XL_SEQ_W_DEFAULT,
    parameter int unsigned BLOCK_W   = TKV_XL_BLOCK_W_DEFAULT,
    parameter int unsigned NUM_MSHR  = TKV_XL_NUM_MSHR_DEFAULT,
    parameter int unsigned RSP_DEPTH = TKV_XL_RSP_DEPTH_DEFAULT,
    parameter int unsigned ADDR_W    = TKV_XL_ADDR_W_DEFAULT,
    parameter int unsigned GEN_W     = TKV_XL_GEN_W_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Resolve, the item of this cycle and CTRL
    // Fields sized for the largest build
    /* verilator lint_off UNUSEDSIGNAL */
    input xl_resolve_t  i_resolve,
    input xl_inv_item_t i_item,
    input logic         i_wrap,
    input xl_ctrl_reg_t i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4 AR channel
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

    // AXI4 R channel
    input logic                         i_axi_rvalid,
    input logic [  TKV_XL_AXI_ID_W-1:0] i_axi_rid,
    input logic [TKV_XL_AXI_DATA_W-1:0] i_axi_rdata,
    input logic [TKV_XL_AXI_RESP_W-1:0] i_axi_rresp,
    input logic                         i_axi_rlast,

    // MSHRs as the lookup pipeline sees them
    output logic         [NUM_MSHR-1:0] o_mshr_busy,
    output logic         [NUM_MSHR-1:0] o_mshr_stale,
    output xl_mshr_key_t [NUM_MSHR-1:0] o_mshr_key,
    output logic         [NUM_MSHR-1:0] o_mshr_free,

    // Unissued misses
    output logic                                       o_unissued,
    output xl_taker_t                                  o_taker,
    output logic      [  NUM_PORTS-1:0][RSP_DEPTH-1:0] o_attach,
    output logic      [TKV_XL_SLOT_W:0]                o_take_merges,

    // Beat of this cycle
    output xl_bcast_t   o_bcast,
    output xl_fill_t    o_fill,
    output xl_seq_t     o_fill_seq,
    /* verilator lint_off UNUSEDSIGNAL */
    input  xl_gen_t     i_fill_gen,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_err_valid,
    output xl_err_rec_t o_err_rec,

    // Status
    output logic [TKV_XL_OUTSTANDING_W-1:0] o_outstanding,
    output logic                            o_busy
);

  localparam int unsigned PAIR_W = BLOCK_W - 1;
  localparam int unsigned PAIR_ADDR_W = ADDR_W - TKV_XL_PAIR_BYTES_W;
  localparam int unsigned ID_COUNT = 1 << TKV_XL_AXI_ID_W;

  typedef logic [NUM_MSHR-1:0] mshr_mask_t;
  typedef logic [PAIR_ADDR_W-1:0] pair_addr_t;
  typedef logic [TKV_XL_OUTSTANDING_W-1:0] count_t;

  function automatic xl_mshr_key_t trim_key(xl_mshr_key_t key);
    xl_mshr_key_t trimmed;
    trimmed = '0;
    trimmed.seq[SEQ_W-1:0] = key.seq[SEQ_W-1:0];
    trimmed.pair[PAIR_W-1:0] = key.pair[PAIR_W-1:0];
    trimmed.gen[GEN_W-1:0] = key.gen[GEN_W-1:0];
    return trimmed;
  endfunction

  // MSHRs
  mshr_mask_t                            busy_r;
  mshr_mask_t                            issued_r;
  mshr_mask_t                            outstanding_r;
  mshr_mask_t                            stale_r;
  xl_mshr_key_t [          NUM_MSHR-1:0] key_r;
  pair_addr_t   [          NUM_MSHR-1:0] addr_r;
  logic         [          NUM_MSHR-1:0] hint_valid_r;
  xl_way_t      [          NUM_MSHR-1:0] hint_r;

  // R register
  logic                                  beat_valid_r;
  xl_mshr_t                              beat_id_r;
  xl_pair_t                              beat_data_r;
  logic         [ TKV_XL_AXI_RESP_W-1:0] beat_resp_r;
  logic                                  beat_last_r;

  // AR register
  logic                                  ar_valid_r;
  xl_mshr_t                              ar_id_r;
  pair_addr_t                            ar_addr_r;
  logic         [TKV_XL_AXI_CACHE_W-1:0] ar_cache_r;
  logic         [ TKV_XL_AXI_PROT_W-1:0] ar_prot_r;
  logic                                  ar_handshake_r;
  count_t                                outstanding_count_r;

  // Beat decode
  logic         [          ID_COUNT-1:0] id_outstanding;
  logic                                  beat_known;
  xl_mshr_key_t                          beat_key;
  logic                                  beat_hint_valid;
  xl_way_t                               beat_hint;
  logic                                  beat_stale;
  xl_err_kind_e                          beat_kind;
  mshr_mask_t                            beat_free;

  assign id_outstanding = ID_COUNT'(outstanding_r);
  assign beat_known = beat_valid_r && id_outstanding[beat_id_r];

  always_comb begin
    beat_key        = '0;
    beat_hint_valid = 1'b0;
    beat_hint       = '0;
    beat_stale      = 1'b0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (beat_id_r == xl_mshr_t'(m)) begin
        beat_key        = key_r[m];
        beat_hint_valid = hint_valid_r[m];
        beat_hint       = hint_r[m];
        beat_stale      = stale_r[m];
      end
    end
  end

  always_comb begin
    if (!beat_known) begin
      beat_kind = XL_ERR_BAD_ID;
    end else if (!beat_last_r) begin
      beat_kind = XL_ERR_NO_LAST;
    end else if (beat_resp_r == XL_RESP_SLVERR) begin
      beat_kind = XL_ERR_SLVERR;
    end else if (beat_resp_r == XL_RESP_DECERR) begin
      beat_kind = XL_ERR_DECERR;
    end else if (beat_resp_r == XL_RESP_EXOKAY) begin
      beat_kind = XL_ERR_EXOKAY;
    end else begin
      beat_kind = XL_ERR_NONE;
    end
  end

  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      beat_free[m] = beat_known && (beat_id_r == xl_mshr_t'(m));
    end
  end

  assign o_mshr_free = ~busy_r | beat_free;

  // Broadcast and error record
  always_comb begin
    o_bcast       = '0;
    o_bcast.valid = beat_known;
    o_bcast.mshr  = beat_id_r;
    o_bcast.error = (beat_kind != XL_ERR_NONE);
    o_bcast.data  = beat_data_r;
  end

  assign o_err_valid = beat_valid_r && (beat_kind != XL_ERR_NONE);

  always_comb begin
    o_err_rec      = '0;
    o_err_rec.kind = beat_kind;
    o_err_rec.id   = beat_id_r;
    if (beat_known) begin
      o_err_rec.seq   = beat_key.seq;
      o_err_rec.block = {beat_key.pair, 1'b0};
    end
  end

  // Fill decision
  // The item picked at this edge is applied as if it had already happened,
  // so that a fill never survives an ALL, a wrap, a SEQ or WRITE of its
  // sequence or a PAIR of its pair taking effect at the same edge.
  logic item_all;
  logic item_seq;
  logic item_pair;
  logic item_kills_fill;
  logic fill_mapped;

  assign item_all = i_item.valid && ((i_item.item == XL_ITEM_ALL)
      || (((i_item.item == XL_ITEM_SEQ) || (i_item.item == XL_ITEM_WRITE)) && i_wrap));
  assign item_seq = i_item.valid && ((i_item.item == XL_ITEM_SEQ) || (i_item.item == XL_ITEM_WRITE));
  assign item_pair = i_item.valid && (i_item.item == XL_ITEM_PAIR);

  assign item_kills_fill = item_all
      || (item_seq && (i_item.seq[SEQ_W-1:0] == beat_key.seq[SEQ_W-1:0]))
      || (item_pair && (i_item.seq[SEQ_W-1:0] == beat_key.seq[SEQ_W-1:0])
          && (i_item.block[BLOCK_W-1:1] == beat_key.pair[PAIR_W-1:0]));

  assign fill_mapped = beat_data_r.even.mapped || beat_data_r.odd.mapped;
  assign o_fill_seq = beat_key.seq;

  always_comb begin
    o_fill = '0;
    o_fill.valid      = beat_known && (beat_kind == XL_ERR_NONE) && fill_mapped && !beat_stale
        && (beat_key.gen[GEN_W-1:0] == i_fill_gen[GEN_W-1:0]) && !item_kills_fill;
    o_fill.key = beat_key;
    o_fill.hint_valid = beat_hint_valid;
    o_fill.hint = beat_hint;
    o_fill.data = beat_data_r;
  end

  // Unissued queue and its taker
  logic          taker_take;
  xl_mshr_key_t  taker_key;
  /* verilator lint_off UNUSEDSIGNAL */
  xl_pair_addr_t taker_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          taker_hint_valid;
  xl_way_t       taker_hint;
  xl_mshr_t      lowest_free;
  logic          mshr_ready;

  assign mshr_ready = (o_mshr_free != '0);

  always_comb begin
    lowest_free = '0;
    for (int m = NUM_MSHR - 1; m >= 0; m--) begin
      if (o_mshr_free[m]) begin
        lowest_free = xl_mshr_t'(m);
      end
    end
  end

  tkv_xlate_unissued #(
      .NUM_PORTS(NUM_PORTS),
      .SEQ_W    (SEQ_W),
      .BLOCK_W  (BLOCK_W),
      .RSP_DEPTH(RSP_DEPTH),
      .ADDR_W   (ADDR_W),
      .GEN_W    (GEN_W)
  ) u_unissued (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_resolve    (i_resolve),
      .i_mshr_ready (mshr_ready),
      .o_valid      (o_unissued),
      .o_take       (taker_take),
      .o_key        (taker_key),
      .o_addr       (taker_addr),
      .o_hint_valid (taker_hint_valid),
      .o_hint       (taker_hint),
      .o_attach     (o_attach),
      .o_take_merges(o_take_merges)
  );

  always_comb begin
    o_taker       = '0;
    o_taker.valid = taker_take;
    o_taker.key   = taker_key;
    o_taker.mshr  = lowest_free;
  end

  // Allocation
  logic         resolve_alloc;
  logic         alloc;
  xl_mshr_t     alloc_mshr;
  xl_mshr_key_t alloc_key;
  pair_addr_t   alloc_addr;
  logic         alloc_hint_valid;
  xl_way_t      alloc_hint;
  mshr_mask_t   alloc_hit;

  assign resolve_alloc = i_resolve.valid && i_resolve.alloc;
  assign alloc = resolve_alloc || taker_take;

  always_comb begin
    if (taker_take) begin
      alloc_mshr       = lowest_free;
      alloc_key        = taker_key;
      alloc_addr       = taker_addr[PAIR_ADDR_W-1:0];
      alloc_hint_valid = taker_hint_valid;
      alloc_hint       = taker_hint;
    end else begin
      alloc_mshr       = i_resolve.mshr;
      alloc_key        = trim_key(i_resolve.key);
      alloc_addr       = i_resolve.addr[PAIR_ADDR_W-1:0];
      alloc_hint_valid = i_resolve.hint_valid;
      alloc_hint       = i_resolve.hint;
    end
  end

  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      alloc_hit[m] = alloc && (alloc_mshr == xl_mshr_t'(m));
    end
  end

  // Stale marking at the item's pick edge
  mshr_mask_t stale_hit;

  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      stale_hit[m] = busy_r[m] && (item_all || (item_pair
          && (i_item.seq[SEQ_W-1:0] == key_r[m].seq[SEQ_W-1:0])
          && (i_item.block[BLOCK_W-1:1] == key_r[m].pair[PAIR_W-1:0])));
    end
  end

  // AR queue, in allocation order
  logic                                ar_take;
  logic                                ar_open;
  logic                                queue_push;
  logic                                queue_pop;
  logic                                queue_empty;
  xl_mshr_t                            queue_head;
  logic                                ar_direct;
  logic                                ar_load;
  xl_mshr_t                            ar_load_id;
  pair_addr_t                          ar_load_addr;
  pair_addr_t                          queue_head_addr;
  mshr_mask_t                          ar_load_hit;
  mshr_mask_t                          ar_handshake_hit;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                                queue_full;
  logic                                queue_next_valid;
  xl_mshr_t                            queue_next;
  logic                                queue_empty_nxt;
  logic       [$clog2(NUM_MSHR+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ar_take = ar_valid_r && i_axi_arready;
  assign ar_open = !ar_valid_r || ar_take;
  assign ar_direct = ar_open && queue_empty && alloc;
  assign queue_pop = ar_open && !queue_empty;
  assign queue_push = alloc && !ar_direct;
  assign ar_load = ar_direct || queue_pop;

  tkv_fifo #(
      .WIDTH($bits(xl_mshr_t)),
      .DEPTH(NUM_MSHR)
  ) u_ar_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (queue_push),
      .i_data      (alloc_mshr),
      .o_full      (queue_full),
      .i_pop       (queue_pop),
      .o_data      (queue_head),
      .o_next_valid(queue_next_valid),
      .o_next_data (queue_next),
      .o_empty     (queue_empty),
      .o_empty_nxt (queue_empty_nxt),
      .o_count     (queue_count)
  );

  always_comb begin
    queue_head_addr = '0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (queue_head == xl_mshr_t'(m)) begin
        queue_head_addr = addr_r[m];
      end
    end
  end

  assign ar_load_id   = queue_pop ? queue_head : alloc_mshr;
  assign ar_load_addr = queue_pop ? queue_head_addr : alloc_addr;

  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      ar_load_hit[m]      = ar_load && (ar_load_id == xl_mshr_t'(m));
      ar_handshake_hit[m] = ar_take && (ar_id_r == xl_mshr_t'(m));
    end
  end

  // AR register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r     <= 1'b0;
      ar_handshake_r <= 1'b0;
    end else begin
      ar_handshake_r <= ar_take;
      if (ar_open) begin
        ar_valid_r <= ar_load;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_id_r    <= ar_load_id;
      ar_addr_r  <= ar_load_addr;
      ar_cache_r <= i_ctrl.arcache;
      ar_prot_r  <= i_ctrl.arprot;
    end
  end

  assign o_axi_arvalid = ar_valid_r;
  assign o_axi_arid    = ar_id_r;
  assign o_axi_araddr  = {ar_addr_r, {TKV_XL_PAIR_BYTES_W{1'b0}}};
  assign o_axi_arlen   = TKV_XL_AXI_LEN_ONE;
  assign o_axi_arsize  = TKV_XL_AXI_SIZE_8B;
  assign o_axi_arburst = TKV_XL_AXI_BURST_INCR;
  assign o_axi_arlock  = TKV_XL_AXI_LOCK_NORMAL;
  assign o_axi_arcache = ar_cache_r;
  assign o_axi_arprot  = ar_prot_r;

  // R register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_axi_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid) begin
      beat_id_r   <= i_axi_rid;
      beat_data_r <= i_axi_rdata;
      beat_resp_r <= i_axi_rresp;
      beat_last_r <= i_axi_rlast;
    end
  end

  // MSHR flags
  // An MSHR freed by this cycle's beat can be allocated again at the same
  // edge, so the allocation is applied after the free.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= '0;
      issued_r      <= '0;
      outstanding_r <= '0;
      stale_r       <= '0;
    end else begin
      busy_r        <= (busy_r & ~beat_free) | alloc_hit;
      issued_r      <= (issued_r & ~alloc_hit) | ar_load_hit;
      outstanding_r <= (outstanding_r & ~beat_free) | ar_handshake_hit;
      stale_r       <= (stale_r | stale_hit) & ~alloc_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (alloc_hit[m]) begin
        key_r[m]        <= alloc_key;
        addr_r[m]       <= alloc_addr;
        hint_valid_r[m] <= alloc_hint_valid;
        hint_r[m]       <= alloc_hint;
      end
    end
  end

  assign o_mshr_busy  = busy_r;
  assign o_mshr_stale = stale_r;
  assign o_mshr_key   = key_r;

  // Reads outstanding, one cycle behind the handshakes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_count_r <= '0;
    end else begin
      outstanding_count_r <= outstanding_count_r + count_t'(ar_handshake_r) - count_t'(beat_known);
    end
  end

  assign o_outstanding = outstanding_count_r;
  assign o_busy        = (busy_r != '0) || o_unissued;

`ifndef SYNTHESIS
  mshr_mask_t resolve_hit;
  mshr_mask_t ar_id_hit;

  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      resolve_hit[m] = (i_resolve.mshr == xl_mshr_t'(m));
      ar_id_hit[m]   = (ar_id_r == xl_mshr_t'(m));
    end
  end

  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(resolve_alloc && taker_take))
  else $error("resolve and the unissued taker allocate in the same cycle");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc_hit & ~o_mshr_free) == '0)
  else $error("MSHR allocated while it holds a read");

  a_resolve_alloc_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resolve_alloc |-> !o_unissued)
  else $error("resolve allocates while an older miss is unissued");

  a_resolve_alloc_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resolve_alloc |-> (i_resolve.kind == XL_RES_WAIT))
  else $error("resolve allocates an MSHR for a lookup that does not wait");

  a_unissued_only_when_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_resolve.valid && (i_resolve.kind == XL_RES_UNISSUED)) |-> (o_unissued || (o_mshr_free == '0)))
  else $error("miss left unissued beside a free MSHR");

  a_wait_on_live_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_resolve.valid && (i_resolve.kind == XL_RES_WAIT) && !resolve_alloc) |->
      ((taker_take && (i_resolve.mshr == lowest_free))
       || ((resolve_hit & busy_r & ~beat_free) != '0)))
  else $error("lookup waits on an MSHR with no read to answer it");

  a_no_unissued_beside_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_unissued |-> (busy_r == '1))
  else $error("unissued miss left beside a free MSHR");

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ar_valid_r && !i_axi_arready) |=>
      (ar_valid_r && $stable(
      ar_id_r
  ) && $stable(
      ar_addr_r
  ) && $stable(
      ar_cache_r
  ) && $stable(
      ar_prot_r
  )))
  else $error("AR payload changed while ARVALID waited for ARREADY");

  a_ar_holds_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_valid_r |-> ((ar_id_hit & busy_r & issued_r & ~outstanding_r) != '0))
  else $error("AR register holds an MSHR that is not waiting for its handshake");

  a_outstanding_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (outstanding_r & ~(busy_r & issued_r)) == '0)
  else $error("outstanding MSHR that is not busy and issued");

  a_handshake_not_at_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ar_handshake_hit & beat_free) == '0)
  else $error("AR handshake of an MSHR whose beat is decoded in the same cycle");

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |=> (outstanding_count_r == count_t'($past(
      $countones(outstanding_r)
  ) - $past(
      beat_known
  ))))
  else $error("outstanding count out of step with the MSHR flags");

  // At most one MSHR per key that can still be attached to
  for (genvar first = 0; first < NUM_MSHR; first++) begin : g_unique_first
    for (genvar second = first + 1; second < NUM_MSHR; second++) begin : g_unique_second
      a_one_live_mshr_per_key :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (busy_r[first] && busy_r[second] && !stale_r[first] && !stale_r[second])
          |-> (key_r[first] != key_r[second]))
      else $error("two MSHRs that are not stale hold one key");
    end
  end
`endif

endmodule
