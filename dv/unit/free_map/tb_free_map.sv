// Harness for the free map unit tests, one map per parameter set
module tb_free_map (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // p4k_o0: NUM_PAGES 4096, MAX_ORDER 10, ORDER 0, 4096 blocks
    input  logic                                             p4k_o0_clear,
    input  tkv_pkg::ahead_t                                  p4k_o0_ahead,
    output tkv_pkg::block_t   [tkv_pkg::TKV_QUEUE_DEPTH-1:0] p4k_o0_queue_block,
    output tkv_pkg::qcount_t                                 p4k_o0_queue_count,
    input  tkv_pkg::count_t                                  p4k_o0_pop_n,
    input  logic                                             p4k_o0_tail_valid,
    input  tkv_pkg::block_t                                  p4k_o0_tail_block,
    input  logic                                             p4k_o0_probe_valid,
    input  tkv_pkg::block_t                                  p4k_o0_probe_block,
    output logic                                             p4k_o0_probe_free,
    input  tkv_pkg::map_upd_t                                p4k_o0_upd,
    output logic                                             p4k_o0_busy,
    output logic                                             p4k_o0_idle,
    // p4k_o3: NUM_PAGES 4096, MAX_ORDER 10, ORDER 3, 512 blocks
    input  logic                                             p4k_o3_clear,
    input  tkv_pkg::ahead_t                                  p4k_o3_ahead,
    output tkv_pkg::block_t   [tkv_pkg::TKV_QUEUE_DEPTH-1:0] p4k_o3_queue_block,
    output tkv_pkg::qcount_t                                 p4k_o3_queue_count,
    input  tkv_pkg::count_t                                  p4k_o3_pop_n,
    input  logic                                             p4k_o3_tail_valid,
    input  tkv_pkg::block_t                                  p4k_o3_tail_block,
    input  logic                                             p4k_o3_probe_valid,
    input  tkv_pkg::block_t                                  p4k_o3_probe_block,
    output logic                                             p4k_o3_probe_free,
    input  tkv_pkg::map_upd_t                                p4k_o3_upd,
    output logic                                             p4k_o3_busy,
    output logic                                             p4k_o3_idle,
    // p16k_o0: NUM_PAGES 16384, MAX_ORDER 10, ORDER 0, 16384 blocks
    input  logic                                             p16k_o0_clear,
    input  tkv_pkg::ahead_t                                  p16k_o0_ahead,
    output tkv_pkg::block_t   [tkv_pkg::TKV_QUEUE_DEPTH-1:0] p16k_o0_queue_block,
    output tkv_pkg::qcount_t                                 p16k_o0_queue_count,
    input  tkv_pkg::count_t                                  p16k_o0_pop_n,
    input  logic                                             p16k_o0_tail_valid,
    input  tkv_pkg::block_t                                  p16k_o0_tail_block,
    input  logic                                             p16k_o0_probe_valid,
    input  tkv_pkg::block_t                                  p16k_o0_probe_block,
    output logic                                             p16k_o0_probe_free,
    input  tkv_pkg::map_upd_t                                p16k_o0_upd,
    output logic                                             p16k_o0_busy,
    output logic                                             p16k_o0_idle,
    // p1m_o0: NUM_PAGES 1048576, MAX_ORDER 10, ORDER 0, 1048576 blocks
    input  logic                                             p1m_o0_clear,
    input  tkv_pkg::ahead_t                                  p1m_o0_ahead,
    output tkv_pkg::block_t   [tkv_pkg::TKV_QUEUE_DEPTH-1:0] p1m_o0_queue_block,
    output tkv_pkg::qcount_t                                 p1m_o0_queue_count,
    input  tkv_pkg::count_t                                  p1m_o0_pop_n,
    input  logic                                             p1m_o0_tail_valid,
    input  tkv_pkg::block_t                                  p1m_o0_tail_block,
    input  logic                                             p1m_o0_probe_valid,
    input  tkv_pkg::block_t                                  p1m_o0_probe_block,
    output logic                                             p1m_o0_probe_free,
    input  tkv_pkg::map_upd_t                                p1m_o0_upd,
    output logic                                             p1m_o0_busy,
    output logic                                             p1m_o0_idle,
    // p4k_o7: NUM_PAGES 4096, MAX_ORDER 8, ORDER 7, 32 blocks
    input  logic                                             p4k_o7_clear,
    input  tkv_pkg::ahead_t                                  p4k_o7_ahead,
    output tkv_pkg::block_t   [tkv_pkg::TKV_QUEUE_DEPTH-1:0] p4k_o7_queue_block,
    output tkv_pkg::qcount_t                                 p4k_o7_queue_count,
    input  tkv_pkg::count_t                                  p4k_o7_pop_n,
    input  logic                                             p4k_o7_tail_valid,
    input  tkv_pkg::block_t                                  p4k_o7_tail_block,
    input  logic                                             p4k_o7_probe_valid,
    input  tkv_pkg::block_t                                  p4k_o7_probe_block,
    output logic                                             p4k_o7_probe_free,
    input  tkv_pkg::map_upd_t                                p4k_o7_upd,
    output logic                                             p4k_o7_busy,
    output logic                                             p4k_o7_idle,
    // p4k_o9: NUM_PAGES 4096, MAX_ORDER 10, ORDER 9, 8 blocks
    input  logic                                             p4k_o9_clear,
    input  tkv_pkg::ahead_t                                  p4k_o9_ahead,
    output tkv_pkg::block_t   [tkv_pkg::TKV_QUEUE_DEPTH-1:0] p4k_o9_queue_block,
    output tkv_pkg::qcount_t                                 p4k_o9_queue_count,
    input  tkv_pkg::count_t                                  p4k_o9_pop_n,
    input  logic                                             p4k_o9_tail_valid,
    input  tkv_pkg::block_t                                  p4k_o9_tail_block,
    input  logic                                             p4k_o9_probe_valid,
    input  tkv_pkg::block_t                                  p4k_o9_probe_block,
    output logic                                             p4k_o9_probe_free,
    input  tkv_pkg::map_upd_t                                p4k_o9_upd,
    output logic                                             p4k_o9_busy,
    output logic                                             p4k_o9_idle
);

  tkv_free_map #(
      .NUM_PAGES(4096),
      .MAX_ORDER(10),
      .ORDER(0)
  ) u_p4k_o0 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(p4k_o0_clear),
      .i_ahead(p4k_o0_ahead),
      .o_queue_block(p4k_o0_queue_block),
      .o_queue_count(p4k_o0_queue_count),
      .i_pop_n(p4k_o0_pop_n),
      .i_tail_valid(p4k_o0_tail_valid),
      .i_tail_block(p4k_o0_tail_block),
      .i_probe_valid(p4k_o0_probe_valid),
      .i_probe_block(p4k_o0_probe_block),
      .o_probe_free(p4k_o0_probe_free),
      .i_upd(p4k_o0_upd),
      .o_busy(p4k_o0_busy),
      .o_idle(p4k_o0_idle)
  );

  tkv_free_map #(
      .NUM_PAGES(4096),
      .MAX_ORDER(10),
      .ORDER(3)
  ) u_p4k_o3 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(p4k_o3_clear),
      .i_ahead(p4k_o3_ahead),
      .o_queue_block(p4k_o3_queue_block),
      .o_queue_count(p4k_o3_queue_count),
      .i_pop_n(p4k_o3_pop_n),
      .i_tail_valid(p4k_o3_tail_valid),
      .i_tail_block(p4k_o3_tail_block),
      .i_probe_valid(p4k_o3_probe_valid),
      .i_probe_block(p4k_o3_probe_block),
      .o_probe_free(p4k_o3_probe_free),
      .i_upd(p4k_o3_upd),
      .o_busy(p4k_o3_busy),
      .o_idle(p4k_o3_idle)
  );

  tkv_free_map #(
      .NUM_PAGES(16384),
      .MAX_ORDER(10),
      .ORDER(0)
  ) u_p16k_o0 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(p16k_o0_clear),
      .i_ahead(p16k_o0_ahead),
      .o_queue_block(p16k_o0_queue_block),
      .o_queue_count(p16k_o0_queue_count),
      .i_pop_n(p16k_o0_pop_n),
      .i_tail_valid(p16k_o0_tail_valid),
      .i_tail_block(p16k_o0_tail_block),
      .i_probe_valid(p16k_o0_probe_valid),
      .i_probe_block(p16k_o0_probe_block),
      .o_probe_free(p16k_o0_probe_free),
      .i_upd(p16k_o0_upd),
      .o_busy(p16k_o0_busy),
      .o_idle(p16k_o0_idle)
  );

  tkv_free_map #(
      .NUM_PAGES(1048576),
      .MAX_ORDER(10),
      .ORDER(0)
  ) u_p1m_o0 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(p1m_o0_clear),
      .i_ahead(p1m_o0_ahead),
      .o_queue_block(p1m_o0_queue_block),
      .o_queue_count(p1m_o0_queue_count),
      .i_pop_n(p1m_o0_pop_n),
      .i_tail_valid(p1m_o0_tail_valid),
      .i_tail_block(p1m_o0_tail_block),
      .i_probe_valid(p1m_o0_probe_valid),
      .i_probe_block(p1m_o0_probe_block),
      .o_probe_free(p1m_o0_probe_free),
      .i_upd(p1m_o0_upd),
      .o_busy(p1m_o0_busy),
      .o_idle(p1m_o0_idle)
  );

  tkv_free_map #(
      .NUM_PAGES(4096),
      .MAX_ORDER(8),
      .ORDER(7)
  ) u_p4k_o7 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(p4k_o7_clear),
      .i_ahead(p4k_o7_ahead),
      .o_queue_block(p4k_o7_queue_block),
      .o_queue_count(p4k_o7_queue_count),
      .i_pop_n(p4k_o7_pop_n),
      .i_tail_valid(p4k_o7_tail_valid),
      .i_tail_block(p4k_o7_tail_block),
      .i_probe_valid(p4k_o7_probe_valid),
      .i_probe_block(p4k_o7_probe_block),
      .o_probe_free(p4k_o7_probe_free),
      .i_upd(p4k_o7_upd),
      .o_busy(p4k_o7_busy),
      .o_idle(p4k_o7_idle)
  );

  tkv_free_map #(
      .NUM_PAGES(4096),
      .MAX_ORDER(10),
      .ORDER(9)
  ) u_p4k_o9 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(p4k_o9_clear),
      .i_ahead(p4k_o9_ahead),
      .o_queue_block(p4k_o9_queue_block),
      .o_queue_count(p4k_o9_queue_count),
      .i_pop_n(p4k_o9_pop_n),
      .i_tail_valid(p4k_o9_tail_valid),
      .i_tail_block(p4k_o9_tail_block),
      .i_probe_valid(p4k_o9_probe_valid),
      .i_probe_block(p4k_o9_probe_block),
      .o_probe_free(p4k_o9_probe_free),
      .i_upd(p4k_o9_upd),
      .o_busy(p4k_o9_busy),
      .o_idle(p4k_o9_idle)
  );

endmodule
