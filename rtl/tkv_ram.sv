// Grid of ASAP7 1R1W register file macros holding DEPTH 64-bit words
//
// The grid is built from fakeregfile_64x64 up to 64 words and from
// fakeregfile_128x64 above, and takes a read and a write in every cycle. A
// clear writes zero to the same row of every macro at once, so it takes as
// many cycles as one macro has words.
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

  typedef logic [MACRO_ADDR_W-1:0] macro_addr_t;
  typedef logic [ROW_W-1:0] row_t;

  // Clear sweep
  logic        clearing_r;
  macro_addr_t sweep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r <= 1'b0;
      sweep_r    <= '0;
    end else if (i_clear) begin
      clearing_r <= 1'b1;
      sweep_r    <= '0;
    end else if (clearing_r) begin
      clearing_r <= (sweep_r != macro_addr_t'(SWEEP_WORDS - 1));
      sweep_r    <= sweep_r + 1'b1;
    end
  end

  assign o_clearing = clearing_r;

  // Port requests
  // Nothing reaches the macros in reset, because the callers' state is not
  // known before the first reset edge.
  logic        rd_en;
  logic        wr_en;
  macro_addr_t rd_macro_addr;
  macro_addr_t wr_macro_addr;
  word_t       wr_data;

  always_comb begin
    rd_en         = i_rd_en && i_rst_n && !clearing_r;
    wr_en         = (i_wr_en || clearing_r) && i_rst_n;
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

`ifndef SYNTHESIS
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
