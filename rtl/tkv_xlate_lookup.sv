// Lookup pipeline of the translation unit, from the pick register to resolve
//
// The read stage addresses every TLB way with the set of the pick. Compare
// checks tag, generation, valid bit and mapped half per way, the directory's
// enable and capacity, and matches a miss against every live MSHR and the one
// allocated in the same cycle. Resolve then answers the lookup, attaches it to
// an MSHR, allocates one or leaves it unissued, and a PAIR invalidation clears
// its way at the end of its own resolve.
module tkv_xlate_lookup
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned SEQ_W    = TKV_XL_SEQ_W_DEFAULT,
    parameter int unsigned BLOCK_W  = TKV_XL_BLOCK_W_DEFAULT,
    parameter int unsigned TLB_SETS = TKV_XL_TLB_SETS_DEFAULT,
    parameter int unsigned TLB_WAYS = TKV_XL_TLB_WAYS_DEFAULT,
    parameter int unsigned NUM_MSHR = TKV_XL_NUM_MSHR_DEFAULT,
    parameter int unsigned ADDR_W   = TKV_XL_ADDR_W_DEFAULT,
    parameter int unsigned GEN_W    = TKV_XL_GEN_W_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stages, invalidations and the directory
    // Fields sized for the largest build
    /* verilator lint_off UNUSEDSIGNAL */
    input xl_pick_t     i_pick,
    input xl_dir_read_t i_dir,
    input xl_inv_item_t i_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_wrap,

    // Miss unit
    input logic         [NUM_MSHR-1:0] i_mshr_busy,
    input logic         [NUM_MSHR-1:0] i_mshr_stale,
    /* verilator lint_off UNUSEDSIGNAL */
    input xl_mshr_key_t [NUM_MSHR-1:0] i_mshr_key,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [NUM_MSHR-1:0] i_mshr_free,
    input logic                        i_unissued,
    /* verilator lint_off UNUSEDSIGNAL */
    input xl_taker_t                   i_taker,
    input xl_bcast_t                   i_bcast,
    /* verilator lint_on UNUSEDSIGNAL */
    input xl_fill_t                    i_fill,

    // Lookup leaving resolve, and its counter events
    output xl_resolve_t o_resolve,
    output logic        o_hit,
    output logic        o_miss,
    output logic        o_merge
);

  localparam int unsigned SET_W = $clog2(TLB_SETS);
  localparam int unsigned PAIR_W = BLOCK_W - 1;
  localparam int unsigned WAY_W = $clog2(TLB_WAYS);
  localparam int unsigned CAPACITY_W = BLOCK_W + 1;
  localparam int unsigned BASE_W = ADDR_W - TKV_XL_BASE_ALIGN_W;
  localparam int unsigned PAIR_ADDR_W = ADDR_W - TKV_XL_PAIR_BYTES_W;
  localparam int unsigned BASE_SHIFT = TKV_XL_BASE_ALIGN_W - TKV_XL_PAIR_BYTES_W;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [BASE_W-1:0] base_t;
  typedef logic [PAIR_ADDR_W-1:0] pair_addr_t;

  // What compare leaves for resolve
  typedef enum logic [1:0] {
    OUT_ANSWER = 2'd0,
    OUT_ATTACH = 2'd1,
    OUT_MISS   = 2'd2
  } outcome_e;

  typedef struct packed {
    xl_status_e status;
    xl_page_t   page;
  } answer_t;

  function automatic logic same_key(xl_mshr_key_t a, xl_mshr_key_t b);
    return (a.seq[SEQ_W-1:0] == b.seq[SEQ_W-1:0]) && (a.pair[PAIR_W-1:0] == b.pair[PAIR_W-1:0])
        && (a.gen[GEN_W-1:0] == b.gen[GEN_W-1:0]);
  endfunction

  // Only the error flag and the data of the beat are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic answer_t beat_answer(xl_bcast_t beat, logic half);
    xl_entry_t entry;
    answer_t   answer;
    entry = half ? beat.data.odd : beat.data.even;
    if (beat.error) begin
      answer = '{status: XL_ST_BUS_ERROR, page: '0};
    end else if (entry.mapped) begin
      answer = '{status: XL_ST_OK, page: entry.page};
    end else begin
      answer = '{status: XL_ST_NOT_MAPPED, page: '0};
    end
    return answer;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic xl_mshr_key_t key_of(seq_t seq, pair_t pair, gen_t gen);
    xl_mshr_key_t key;
    key      = '0;
    key.seq  = xl_seq_t'(seq);
    key.pair = xl_pair_index_t'(pair);
    key.gen  = xl_gen_t'(gen);
    return key;
  endfunction

  // Compare stage registers
  logic                        cmp_valid_r;
  xl_item_e                    cmp_item_r;
  xl_port_t                    cmp_port_r;
  xl_rsp_idx_t                 cmp_entry_r;
  seq_t                        cmp_seq_r;
  pair_t                       cmp_pair_r;
  logic                        cmp_half_r;
  set_t                        cmp_set_r;

  // Resolve stage registers
  logic                        res_valid_r;
  xl_item_e                    res_item_r;
  xl_port_t                    res_port_r;
  xl_rsp_idx_t                 res_entry_r;
  seq_t                        res_seq_r;
  pair_t                       res_pair_r;
  gen_t                        res_gen_r;
  logic                        res_half_r;
  set_t                        res_set_r;
  base_t                       res_base_r;
  outcome_e                    res_outcome_r;
  answer_t                     res_answer_r;
  logic                        res_hit_r;
  logic                        res_beat_r;
  xl_mshr_t                    res_mshr_r;
  logic                        res_hint_valid_r;
  way_t                        res_hint_r;
  way_t                        res_hit_way_r;
  logic         [TLB_WAYS-1:0] res_clear_r;

  // Resolve decisions, which compare also reads
  logic                        res_lookup;
  xl_mshr_key_t                res_key;
  logic                        res_alloc;
  xl_mshr_t                    free_mshr;

  // Read stage
  logic                        read_tlb;

  assign read_tlb = i_pick.valid && (i_pick.item == XL_ITEM_LOOKUP || i_pick.item == XL_ITEM_PAIR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= i_pick.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pick.valid) begin
      cmp_item_r  <= i_pick.item;
      cmp_port_r  <= i_pick.port;
      cmp_entry_r <= i_pick.entry;
      cmp_seq_r   <= i_pick.seq[SEQ_W-1:0];
      cmp_pair_r  <= i_pick.block[BLOCK_W-1:1];
      cmp_half_r  <= i_pick.block[0];
      cmp_set_r   <= i_pick.set[SET_W-1:0];
    end
  end

  // TLB ways
  logic     [TLB_WAYS-1:0] way_match;
  logic     [TLB_WAYS-1:0] way_current;
  xl_half_t [TLB_WAYS-1:0] way_half;
  logic                    clear_all;
  logic                    pair_clear;
  logic                    touch;

  assign clear_all = i_item.valid && ((i_item.item == XL_ITEM_ALL)
      || ((i_item.item == XL_ITEM_SEQ || i_item.item == XL_ITEM_WRITE) && i_wrap));
  assign pair_clear = res_valid_r && (res_item_r == XL_ITEM_PAIR);

  tkv_xlate_ways #(
      .SEQ_W   (SEQ_W),
      .BLOCK_W (BLOCK_W),
      .TLB_SETS(TLB_SETS),
      .TLB_WAYS(TLB_WAYS),
      .GEN_W   (GEN_W)
  ) u_ways (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_en     (read_tlb),
      .i_rd_set    (i_pick.set[SET_W-1:0]),
      .i_cmp_set   (cmp_set_r),
      .i_cmp_seq   (cmp_seq_r),
      .i_cmp_pair  (cmp_pair_r),
      .i_cmp_gen   (i_dir.gen[GEN_W-1:0]),
      .i_cmp_half  (cmp_half_r),
      .o_match     (way_match),
      .o_current   (way_current),
      .o_half      (way_half),
      .i_clear_all (clear_all),
      .i_clear     (pair_clear),
      .i_clear_set (res_set_r),
      .i_clear_ways(res_clear_r),
      .i_touch     (touch),
      .i_touch_set (res_set_r),
      .i_touch_way (res_hit_way_r),
      .i_fill      (i_fill)
  );

  // Compare: ways
  // A lookup of the pair of a PAIR in resolve must not hit, because the PAIR
  // clears its way only at the end of this cycle.
  logic                cmp_lookup;
  logic                pair_guard;
  logic [TLB_WAYS-1:0] hit_ways;
  logic                cmp_hit;
  way_t                cmp_hit_way;
  logic                cmp_hint_valid;
  way_t                cmp_hint;

  assign cmp_lookup = cmp_valid_r && (cmp_item_r == XL_ITEM_LOOKUP);
  assign pair_guard = pair_clear && (res_seq_r == cmp_seq_r) && (res_pair_r == cmp_pair_r);

  always_comb begin
    for (int w = 0; w < TLB_WAYS; w++) begin
      hit_ways[w] = way_match[w] && way_current[w] && way_half[w].mapped && !pair_guard;
    end
    cmp_hit        = (hit_ways != '0);

    cmp_hit_way    = '0;
    cmp_hint_valid = 1'b0;
    cmp_hint       = '0;
    for (int w = TLB_WAYS - 1; w >= 0; w--) begin
      if (hit_ways[w]) begin
        cmp_hit_way = way_t'(w);
      end
      if (way_match[w]) begin
        cmp_hint_valid = 1'b1;
        cmp_hint       = way_t'(w);
      end
    end
  end

  // Compare: directory
  logic cmp_seq_off;
  logic cmp_range;

  assign cmp_seq_off = !i_dir.enable;
  assign cmp_range   = ({1'b0, cmp_pair_r, cmp_half_r} >= i_dir.entry.capacity[CAPACITY_W-1:0]);

  // Compare: MSHRs
  // A live MSHR whose beat is in this cycle is free by the time the lookup
  // could attach, so its data is taken here instead.
  xl_mshr_key_t                cmp_key;
  logic         [NUM_MSHR-1:0] live_match;
  logic         [NUM_MSHR-1:0] beat_match;
  logic                        live_any;
  xl_mshr_t                    live_mshr;
  logic                        alloc_match;
  logic                        taker_match;

  assign cmp_key = key_of(cmp_seq_r, cmp_pair_r, i_dir.gen[GEN_W-1:0]);

  always_comb begin
    live_mshr = '0;
    for (int m = NUM_MSHR - 1; m >= 0; m--) begin
      live_match[m] = i_mshr_busy[m] && !i_mshr_stale[m] && same_key(i_mshr_key[m], cmp_key);
      beat_match[m] = live_match[m] && i_bcast.valid && (i_bcast.mshr == xl_mshr_t'(m));
      if (live_match[m]) begin
        live_mshr = xl_mshr_t'(m);
      end
    end
    live_any    = (live_match != '0);
    alloc_match = res_alloc && same_key(res_key, cmp_key);
    taker_match = i_taker.valid && same_key(i_taker.key, cmp_key);
  end

  // Compare: outcome
  outcome_e cmp_outcome;
  answer_t  cmp_answer;
  logic     cmp_beat;
  xl_mshr_t cmp_mshr;

  always_comb begin
    cmp_outcome = OUT_MISS;
    cmp_answer  = '{status: XL_ST_OK, page: '0};
    cmp_beat    = 1'b0;
    cmp_mshr    = live_mshr;
    if (cmp_seq_off) begin
      cmp_outcome       = OUT_ANSWER;
      cmp_answer.status = XL_ST_SEQ_OFF;
    end else if (cmp_range) begin
      cmp_outcome       = OUT_ANSWER;
      cmp_answer.status = XL_ST_RANGE;
    end else if (cmp_hit) begin
      cmp_outcome     = OUT_ANSWER;
      cmp_answer.page = way_half[cmp_hit_way].page;
    end else if (beat_match != '0) begin
      cmp_outcome = OUT_ANSWER;
      cmp_answer  = beat_answer(i_bcast, cmp_half_r);
      cmp_beat    = 1'b1;
    end else if (live_any) begin
      cmp_outcome = OUT_ATTACH;
    end else if (alloc_match) begin
      cmp_outcome = OUT_ATTACH;
      cmp_mshr    = free_mshr;
    end else if (taker_match) begin
      cmp_outcome = OUT_ATTACH;
      cmp_mshr    = i_taker.mshr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= cmp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmp_valid_r) begin
      res_item_r       <= cmp_item_r;
      res_port_r       <= cmp_port_r;
      res_entry_r      <= cmp_entry_r;
      res_seq_r        <= cmp_seq_r;
      res_pair_r       <= cmp_pair_r;
      res_gen_r        <= i_dir.gen[GEN_W-1:0];
      res_half_r       <= cmp_half_r;
      res_set_r        <= cmp_set_r;
      res_base_r       <= i_dir.entry.base[BASE_W-1:0];
      res_outcome_r    <= cmp_outcome;
      res_answer_r     <= cmp_answer;
      res_hit_r        <= cmp_hit && !cmp_seq_off && !cmp_range;
      res_beat_r       <= cmp_beat;
      res_mshr_r       <= cmp_mshr;
      res_hint_valid_r <= cmp_hint_valid;
      res_hint_r       <= cmp_hint;
      res_hit_way_r    <= cmp_hit_way;
      res_clear_r      <= way_match;
    end
  end

  // Resolve
  logic       res_beat_now;
  logic       res_taker_match;
  answer_t    res_beat_answer;
  pair_addr_t res_addr;

  assign res_lookup = res_valid_r && (res_item_r == XL_ITEM_LOOKUP);
  assign res_key = key_of(res_seq_r, res_pair_r, res_gen_r);
  assign res_beat_now = i_bcast.valid && (i_bcast.mshr == res_mshr_r);
  assign res_beat_answer = beat_answer(i_bcast, res_half_r);
  assign res_taker_match = i_taker.valid && same_key(i_taker.key, res_key);
  assign res_addr = (pair_addr_t'(res_base_r) << BASE_SHIFT) + pair_addr_t'(res_pair_r);

  // Lowest free MSHR
  always_comb begin
    free_mshr = '0;
    for (int m = NUM_MSHR - 1; m >= 0; m--) begin
      if (i_mshr_free[m]) begin
        free_mshr = xl_mshr_t'(m);
      end
    end
  end

  // Resolve allocates only while no unissued miss waits, so that older misses
  // that found every MSHR busy are never overtaken by newer ones.
  assign res_alloc = res_lookup && (res_outcome_r == OUT_MISS) && !i_unissued && !i_taker.valid
      && (i_mshr_free != '0);

  always_comb begin
    o_resolve            = '0;
    o_resolve.valid      = res_lookup;
    o_resolve.port       = res_port_r;
    o_resolve.entry      = res_entry_r;
    o_resolve.key        = res_key;
    o_resolve.addr       = xl_pair_addr_t'(res_addr);
    o_resolve.hint_valid = res_hint_valid_r;
    o_resolve.hint       = xl_way_t'(res_hint_r);
    o_resolve.status     = XL_ST_OK;
    o_resolve.page       = '0;
    o_resolve.mshr       = res_mshr_r;
    o_resolve.alloc      = 1'b0;
    unique case (res_outcome_r)
      OUT_ANSWER: begin
        o_resolve.kind   = XL_RES_DONE;
        o_resolve.status = res_answer_r.status;
        o_resolve.page   = res_answer_r.page;
      end
      OUT_ATTACH: begin
        if (res_beat_now) begin
          o_resolve.kind   = XL_RES_DONE;
          o_resolve.status = res_beat_answer.status;
          o_resolve.page   = res_beat_answer.page;
        end else begin
          o_resolve.kind = XL_RES_WAIT;
        end
      end
      default: begin
        if (res_taker_match) begin
          o_resolve.kind = XL_RES_WAIT;
          o_resolve.mshr = i_taker.mshr;
        end else if (res_alloc) begin
          o_resolve.kind  = XL_RES_WAIT;
          o_resolve.mshr  = free_mshr;
          o_resolve.alloc = 1'b1;
        end else begin
          o_resolve.kind = XL_RES_UNISSUED;
        end
      end
    endcase
  end

  // Counter events
  assign o_hit = res_lookup && res_hit_r;
  assign o_miss = res_lookup && (res_beat_r || (res_outcome_r != OUT_ANSWER));
  assign o_merge = res_lookup && (res_beat_r || (res_outcome_r == OUT_ATTACH)
      || ((res_outcome_r == OUT_MISS) && res_taker_match));

  // Pseudo-LRU of a hit
  assign touch = o_hit;

`ifndef SYNTHESIS
  logic [NUM_MSHR-1:0] beat_busy;
  logic [NUM_MSHR-1:0] taker_free;
  logic [NUM_MSHR-1:0] attach_busy;

  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      beat_busy[m]   = (i_bcast.mshr == xl_mshr_t'(m)) && i_mshr_busy[m];
      taker_free[m]  = (i_taker.mshr == xl_mshr_t'(m)) && i_mshr_free[m];
      attach_busy[m] = (res_mshr_r == xl_mshr_t'(m)) && i_mshr_busy[m];
    end
  end

  a_pick_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_tlb |-> i_pick.set == xl_set_index(
      xl_seq_t'(i_pick.seq[SEQ_W-1:0]), xl_pair_index_t'(i_pick.block[BLOCK_W-1:1]), SEQ_W, SET_W
  ))
  else $error("pick register set is not the hash of its sequence and pair");

  a_one_current_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmp_lookup |-> $onehot0(
      way_match & way_current
  ))
  else $error("pair valid in two ways of its current generation");

  a_one_live_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmp_lookup |-> $onehot0(
      live_match
  ) && !(live_any && (alloc_match || taker_match)))
  else $error("two live MSHRs of one key");

  a_beat_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bcast.valid |-> beat_busy != '0)
  else $error("broadcast of an MSHR that is not busy");

  a_taker_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_taker.valid |-> taker_free != '0)
  else $error("unissued miss takes an MSHR that is not free");

  // An attached MSHR stays busy until its broadcast, which resolve sees
  a_attach_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_lookup && (res_outcome_r == OUT_ATTACH) && !res_beat_now |-> attach_busy != '0)
  else $error("lookup attaches to an MSHR that has ended its read");
`endif

endmodule
