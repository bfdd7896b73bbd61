// Grid of ASAP7 1R1W register file macros holding DEPTH 64-bit words
//
// Up to 16 macros the grid is built from fakeregfile_64x64 up to 64 words and
// from fakeregfile_128x64 above, reads in one cycle and clears the same row of
// every macro at once. A larger grid is split into groups of 16
// fakeregfile_128x64 with their own read address and read data registers, and
// one central register drives every write. Its reads return three cycles after
// they are presented, and the writes that have not reached the macros by then
// are forwarded.
module tkv_ram
  import tkv_pkg::*;
#(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    output logic               o_clearing,
    input  logic               i_rd_en,
    input  logic  [ADDR_W-1:0] i_rd_addr,
    output word_t              o_rd_data,
    input  logic               i_wr_en,
    input  logic  [ADDR_W-1:0] i_wr_addr,
    input  word_t              i_wr_data
);

  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned SWEEP_WORDS = (DEPTH < MACRO_DEPTH) ? DEPTH : MACRO_DEPTH;

  // Grouping
  localparam int unsigned GROUP_MACROS = 16;
  localparam int unsigned GROUP_ROW_W = $clog2(GROUP_MACROS);
  localparam bit GROUPED = (ROWS > GROUP_MACROS);
  localparam int unsigned GROUPS = GROUPED ? ROWS / GROUP_MACROS : 1;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned GROUP_ADDR_W = MACRO_ADDR_W + GROUP_ROW_W;

  typedef logic [MACRO_ADDR_W-1:0] macro_addr_t;
  typedef logic [ROW_W-1:0] row_t;

  // Clear sweep
  logic        clearing_r;
  macro_addr_t sweep_r;
  logic        sweep_last;

  assign sweep_last = (sweep_r == macro_addr_t'(SWEEP_WORDS - 1));

  if (!GROUPED) begin : g_direct
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        clearing_r <= 1'b0;
        sweep_r    <= '0;
      end else if (i_clear) begin
        clearing_r <= 1'b1;
        sweep_r    <= '0;
      end else if (clearing_r) begin
        clearing_r <= !sweep_last;
        sweep_r    <= sweep_r + 1'b1;
      end
    end

    assign o_clearing = clearing_r;

    // Port requests
    // A write from the unknown state before the first reset edge may reach a
    // macro. It does no harm, because the initializer clears every RAM
    // before it builds the pool.
    logic        rd_en;
    logic        wr_en;
    macro_addr_t rd_macro_addr;
    macro_addr_t wr_macro_addr;
    word_t       wr_data;

    always_comb begin
      rd_en         = i_rd_en && !clearing_r;
      wr_en         = i_wr_en || clearing_r;
      rd_macro_addr = macro_addr_t'(i_rd_addr);
      wr_macro_addr = clearing_r ? sweep_r : macro_addr_t'(i_wr_addr);
      wr_data       = clearing_r ? '0 : i_wr_data;
    end

    // Row decode
    logic  [ROWS-1:0] row_rd;
    logic  [ROWS-1:0] row_wr;
    word_t [ROWS-1:0] row_rdata;

    if (ROWS > 1) begin : g_rows
      row_t rd_row;
      row_t wr_row;
      row_t rd_row_r;

      assign rd_row = row_t'(i_rd_addr >> MACRO_ADDR_W);
      assign wr_row = row_t'(i_wr_addr >> MACRO_ADDR_W);

      for (genvar r = 0; r < ROWS; r++) begin : g_decode
        assign row_rd[r] = rd_en && (rd_row == row_t'(r));
        assign row_wr[r] = wr_en && (clearing_r || (wr_row == row_t'(r)));
      end

      always_ff @(posedge i_clk) begin
        if (rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      assign o_rd_data = row_rdata[rd_row_r];
    end else begin : g_one_row
      assign row_rd    = rd_en;
      assign row_wr    = wr_en;
      assign o_rd_data = row_rdata[0];
    end

    // Macros
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      if (MACRO_DEPTH == 64) begin : g_rf64
        fakeregfile_64x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (row_wr[r]),
            .waddr_in (wr_macro_addr),
            .wdata_in (wr_data),
            .wmask_in ({TKV_WORD_W{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (row_rd[r]),
            .raddr_in (rd_macro_addr),
            .rdata_out(row_rdata[r])
        );
      end else begin : g_rf128
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (row_wr[r]),
            .waddr_in (wr_macro_addr),
            .wdata_in (wr_data),
            .wmask_in ({TKV_WORD_W{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (row_rd[r]),
            .raddr_in (rd_macro_addr),
            .rdata_out(row_rdata[r])
        );
      end
    end

  end else begin : g_grouped
    typedef logic [GROUP_W-1:0] group_t;
    typedef logic [GROUP_ROW_W-1:0] group_row_t;
    typedef logic [GROUP_ADDR_W-1:0] group_addr_t;

    // Clear sweep through the write register
    // The sweep loads the central write register like a write, so the last
    // macro row is written one cycle after the sweep ends and the clear runs
    // one cycle longer. clearing_r covers the sweep and that last cycle, so
    // the busy flag is one flop.
    logic sweep_r_valid;
    logic sweep_valid_nxt;
    logic tail_nxt;

    always_comb begin
      sweep_valid_nxt = sweep_r_valid;
      if (i_clear) begin
        sweep_valid_nxt = 1'b1;
      end else if (sweep_r_valid) begin
        sweep_valid_nxt = !sweep_last;
      end
      tail_nxt = sweep_r_valid && sweep_last;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sweep_r_valid <= 1'b0;
        sweep_r       <= '0;
        clearing_r    <= 1'b0;
      end else begin
        sweep_r_valid <= sweep_valid_nxt;
        clearing_r    <= sweep_valid_nxt || tail_nxt;
        if (i_clear) begin
          sweep_r <= '0;
        end else if (sweep_r_valid) begin
          sweep_r <= sweep_r + 1'b1;
        end
      end
    end

    assign o_clearing = clearing_r;

    // Central write register
    logic               wr_en_r;
    logic               wr_all_r;
    logic  [ADDR_W-1:0] wr_addr_r;
    word_t              wr_data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_en_r  <= 1'b0;
        wr_all_r <= 1'b0;
      end else begin
        wr_en_r  <= (i_wr_en && !clearing_r) || sweep_r_valid;
        wr_all_r <= sweep_r_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      wr_addr_r <= sweep_r_valid ? ADDR_W'(sweep_r) : i_wr_addr;
      wr_data_r <= sweep_r_valid ? '0 : i_wr_data;
    end

    // Read address split
    group_t      rd_group;
    group_addr_t rd_group_addr;

    assign rd_group      = group_t'(i_rd_addr >> GROUP_ADDR_W);
    assign rd_group_addr = group_addr_t'(i_rd_addr);

    // Group index down the read stages
    group_t [3:1] group_r;

    always_ff @(posedge i_clk) begin
      group_r[1] <= rd_group;
      group_r[2] <= group_r[1];
      group_r[3] <= group_r[2];
    end

    // Groups
    word_t [GROUPS-1:0] group_data_r;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic                           rd_en_r;
      group_addr_t                    rd_addr_r;
      logic                           sel_valid_r;
      group_row_t                     sel_row_r;
      logic        [GROUP_MACROS-1:0] row_rd;
      logic        [GROUP_MACROS-1:0] row_wr;
      word_t       [GROUP_MACROS-1:0] row_rdata;
      group_row_t                     rd_row;

      // Address register of the group, placed with its macros
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          rd_en_r     <= 1'b0;
          sel_valid_r <= 1'b0;
        end else begin
          rd_en_r     <= i_rd_en && !clearing_r && (rd_group == group_t'(g));
          sel_valid_r <= rd_en_r;
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_rd_en && (rd_group == group_t'(g))) begin
          rd_addr_r <= rd_group_addr;
        end
        if (rd_en_r) begin
          sel_row_r <= rd_row;
        end
      end

      assign rd_row = group_row_t'(rd_addr_r >> MACRO_ADDR_W);

      for (genvar r = 0; r < GROUP_MACROS; r++) begin : g_decode
        localparam int unsigned MACRO = g * GROUP_MACROS + r;

        assign row_rd[r] = rd_en_r && (rd_row == group_row_t'(r));
        assign row_wr[r] = wr_en_r && (wr_all_r
            || (row_t'(wr_addr_r >> MACRO_ADDR_W) == row_t'(MACRO)));

        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (row_wr[r]),
            .waddr_in (macro_addr_t'(wr_addr_r)),
            .wdata_in (wr_data_r),
            .wmask_in ({TKV_WORD_W{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (row_rd[r]),
            .raddr_in (macro_addr_t'(rd_addr_r)),
            .rdata_out(row_rdata[r])
        );
      end

      // Data register of the group
      always_ff @(posedge i_clk) begin
        if (sel_valid_r) begin
          group_data_r[g] <= row_rdata[sel_row_r];
        end
      end
    end

    // Forward chain
    // A read finds in the macros every write presented up to the cycle before
    // it. The writes of its own cycle and the next two are caught here at the
    // write port, and the youngest match is the word.
    logic  [3:1]             fwd_hit_r;
    logic  [2:1][ADDR_W-1:0] fwd_addr_r;
    word_t [3:1]             fwd_data_r;
    logic  [3:1]             fwd_match;

    always_comb begin
      fwd_match[1] = i_wr_en && (i_wr_addr == i_rd_addr);
      fwd_match[2] = i_wr_en && (i_wr_addr == fwd_addr_r[1]);
      fwd_match[3] = i_wr_en && (i_wr_addr == fwd_addr_r[2]);
    end

    always_ff @(posedge i_clk) begin
      fwd_addr_r[1] <= i_rd_addr;
      fwd_addr_r[2] <= fwd_addr_r[1];
      fwd_hit_r[1]  <= fwd_match[1];
      fwd_hit_r[2]  <= fwd_match[2] || fwd_hit_r[1];
      fwd_hit_r[3]  <= fwd_match[3] || fwd_hit_r[2];
      fwd_data_r[1] <= i_wr_data;
      fwd_data_r[2] <= fwd_match[2] ? i_wr_data : fwd_data_r[1];
      fwd_data_r[3] <= fwd_match[3] ? i_wr_data : fwd_data_r[2];
    end

    assign o_rd_data = fwd_hit_r[3] ? fwd_data_r[3] : group_data_r[group_r[3]];

  end

`ifndef SYNTHESIS
  if (GROUPED && (ROWS % GROUP_MACROS != 0 || MACRO_DEPTH != 128)) begin : g_bad_groups
    $error("a grouped grid needs whole groups of 16 fakeregfile_128x64");
  end

  a_no_access_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing_r |-> !(i_rd_en || i_wr_en))
  else $error("read or write during a clear");

  if (DEPTH != (1 << ADDR_W)) begin : g_addr_check
    a_addr_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!i_rd_en || (32'(i_rd_addr) < DEPTH)) && (!i_wr_en || (32'(i_wr_addr) < DEPTH)))
    else $error("address beyond DEPTH");
  end
`endif

endmodule
