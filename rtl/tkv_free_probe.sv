// Probe answer of one free map
//
// A probed block may be queued, in the refill register, staged, in the leaf
// word that a take is loading, waiting as a pending or direct write, or in the
// bitmap. We check every place but the bitmap in the probe cycle and register
// the result, and the answer is made in the next cycle together with the leaf
// word of the free's early read. That word stays in a one-word cache for the
// free's update, which comes in the cycle after the answer and is written
// straight from the cache when it falls in the cached word.
module tkv_free_probe
  import tkv_pkg::*;
#(
    parameter int unsigned BLOCK_W = TKV_PAGE_W,
    parameter int unsigned LEAF_AW = 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_quiet,
    input  logic                          i_probe_valid,
    input  block_t                        i_probe_block,
    input  block_t  [TKV_QUEUE_DEPTH-1:0] i_queue_block,
    input  qcount_t                       i_queue_count,
    input  logic                          i_refill_valid,
    input  logic    [        BLOCK_W-1:0] i_refill_block,
    input  logic                          i_stage_live,
    input  logic    [        LEAF_AW-1:0] i_stage_word,
    input  word_t                         i_stage_bits,
    input  logic                          i_load_commit,
    input  logic    [        LEAF_AW-1:0] i_take_word,
    input  word_t                         i_leaf_rd_data,
    input  logic                          i_pending_insert,
    input  logic                          i_pending_remove,
    input  logic                          i_direct_valid,
    input  upd_e                          i_direct_kind,
    input  block_t                        i_direct_block,
    input  logic                          i_upd_valid,
    input  upd_e                          i_upd_kind,
    input  block_t                        i_upd_block,
    input  logic                          i_leaf_wr_en,
    input  logic    [        LEAF_AW-1:0] i_leaf_wr_addr,
    input  word_t                         i_leaf_wr_data,
    output logic                          o_probe_free,
    output logic                          o_probe_valid,
    input  block_t                        i_evict_block,
    output logic                          o_cache_valid,
    output logic                          o_upd_cached,
    output logic                          o_evict_cached,
    output word_t                         o_direct_data
);

  typedef logic [LEAF_AW-1:0] waddr_t;
  typedef logic [TKV_WORD_BITS_W-1:0] wbit_t;

  function automatic waddr_t word_of(block_t block);
    return waddr_t'(block >> TKV_WORD_BITS_W);
  endfunction

  // Only the low six bits of the block are the bit index
  // verilator lint_off UNUSEDSIGNAL
  function automatic wbit_t bit_of(block_t block);
    return wbit_t'(block);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic   probe_valid_r;
  waddr_t probe_word_r;
  wbit_t  probe_bit_r;
  logic   probe_hit_r;
  logic   probe_take_r;
  logic   probe_removed_r;
  logic   probe_upd_r;
  logic   probe_upd_free_r;
  logic   cache_valid_r;
  waddr_t cache_word_r;
  word_t  cache_data_r;

  // Places other than the bitmap
  logic   probe_queue;
  logic   probe_refill;
  logic   probe_stage;
  logic   probe_take;
  logic   probe_insert;
  logic   probe_remove;

  always_comb begin
    probe_queue = 1'b0;
    for (int i = 0; i < TKV_QUEUE_DEPTH; i++) begin
      if ((qcount_t'(i) < i_queue_count) && (i_queue_block[i] == i_probe_block)) begin
        probe_queue = 1'b1;
      end
    end
    probe_refill = i_refill_valid && (block_t'(i_refill_block) == i_probe_block);
    probe_stage = i_stage_live && (i_stage_word == word_of(i_probe_block)) &&
        i_stage_bits[bit_of(i_probe_block)];
    probe_take = i_load_commit && (i_take_word == word_of(i_probe_block)) &&
        i_leaf_rd_data[bit_of(i_probe_block)];
    probe_insert = i_pending_insert;
    probe_remove = i_pending_remove;
    if (i_direct_valid && (i_direct_block == i_probe_block)) begin
      probe_insert = probe_insert || (i_direct_kind == UPD_INSERT);
      probe_remove = probe_remove || (i_direct_kind == UPD_REMOVE);
    end
  end

  // Answer
  // The answer includes the update of the probe's own cycle. Any other change
  // in that cycle only moves a block between the places checked here, so the
  // registers at the probe and the word read in the same cycle cover it.
  always_comb begin
    if (probe_upd_r) begin
      o_probe_free = probe_upd_free_r;
    end else begin
      o_probe_free = probe_hit_r
          || ((i_leaf_rd_data[probe_bit_r] || probe_take_r) && !probe_removed_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_valid_r <= 1'b0;
      cache_valid_r <= 1'b0;
    end else begin
      probe_valid_r <= i_probe_valid && i_quiet;
      cache_valid_r <= probe_valid_r && i_quiet;
    end
  end

  always_ff @(posedge i_clk) begin
    probe_word_r <= word_of(i_probe_block);
    probe_bit_r <= bit_of(i_probe_block);
    probe_hit_r <= probe_queue || probe_refill || probe_stage || probe_insert;
    probe_take_r <= probe_take;
    probe_removed_r <= probe_remove;
    probe_upd_r <= i_upd_valid && (i_upd_block == i_probe_block);
    probe_upd_free_r <= (i_upd_kind == UPD_INSERT);
    cache_word_r <= probe_word_r;
    cache_data_r <= (i_leaf_wr_en && (i_leaf_wr_addr == probe_word_r)) ? i_leaf_wr_data
        : i_leaf_rd_data;
  end

  // Cache hits of the update and the eviction, and the cached word with this
  // cycle's leaf write for the direct write register
  assign o_upd_cached = cache_valid_r && (word_of(i_upd_block) == cache_word_r);
  assign o_evict_cached = cache_valid_r && (word_of(i_evict_block) == cache_word_r);
  assign o_direct_data = (i_leaf_wr_en && (i_leaf_wr_addr == cache_word_r)) ? i_leaf_wr_data
      : cache_data_r;

  assign o_probe_valid = probe_valid_r;
  assign o_cache_valid = cache_valid_r;

`ifndef SYNTHESIS
  // A free block is in exactly one place, and the staging is empty while a
  // take loads its word
  a_one_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_probe_valid && i_quiet) |-> $onehot0(
      {probe_queue, probe_refill, probe_stage, probe_take}
  ))
  else $error("probed block %0d found in two places", i_probe_block);
`endif

endmodule
