// Per-order available capacity and low-watermark compare
//
// AVAIL_m is the sum of count[j] * 2^(j-m) over j >= m. We compute every m at
// once as a suffix scan of Kogge-Stone form: after level L the value at order m
// covers orders m to m+2^L-1, so ceil(log2(MAX_ORDER)) levels of one adder each
// cover every order. Every level is registered, and the compare against the
// thresholds runs on the last level's registers.
module tkv_watermark
  import tkv_pkg::*;
#(
    parameter  int unsigned NUM_PAGES = 1 << 20,
    parameter  int unsigned MAX_ORDER = 10,
    localparam int unsigned AVAIL_W   = $clog2(NUM_PAGES) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input free_count_t [MAX_ORDER-1:0]              i_free_count,
    input logic        [MAX_ORDER-1:0][AVAIL_W-1:0] i_threshold,

    output logic [MAX_ORDER-1:0][AVAIL_W-1:0] o_avail,
    output logic [MAX_ORDER-1:0]              o_low
);

  localparam int unsigned LEVELS = $clog2(MAX_ORDER);

  typedef logic [AVAIL_W-1:0] avail_t;

  // Level 0 is the counts themselves, level LEVELS the finished sums
  avail_t [LEVELS:0][MAX_ORDER-1:0] sum;

  // A count of order j never exceeds NUM_PAGES >> j, so it fits the sum width.
  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_level0
    assign sum[0][m] = avail_t'(i_free_count[m]);
  end

  // Scan levels
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned SPAN = 1 << (level - 1);

    for (genvar m = 0; m < MAX_ORDER; m++) begin : g_order
      avail_t sum_nxt;
      avail_t sum_r;

      // The upper segment's blocks are 2^SPAN times larger than order m.
      if (m + SPAN < MAX_ORDER) begin : g_add
        assign sum_nxt = sum[level-1][m] + (sum[level-1][m+SPAN] << SPAN);
      end else begin : g_pass
        assign sum_nxt = sum[level-1][m];
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          sum_r <= '0;
        end else begin
          sum_r <= sum_nxt;
        end
      end

      assign sum[level][m] = sum_r;
    end
  end

  // Threshold compare
  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_compare
    assign o_avail[m] = sum[LEVELS][m];
    assign o_low[m]   = (sum[LEVELS][m] < i_threshold[m]);
  end

`ifndef SYNTHESIS
  // The free pages never exceed the pool, which is what keeps every partial sum
  // inside AVAIL_W bits.
  localparam int unsigned CHECK_W = TKV_FREE_W + TKV_ORDERS_MAX + 1;

  logic [CHECK_W-1:0] check_pages;

  always_comb begin
    check_pages = '0;
    for (int j = 0; j < MAX_ORDER; j++) begin
      check_pages += CHECK_W'(i_free_count[j]) << j;
    end
  end

  a_free_pages_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_pages <= CHECK_W'(NUM_PAGES));

`endif

endmodule
