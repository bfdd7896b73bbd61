// Single-port RAM wrapper with a one-cycle read
//
// The array is mapped by its size in bits. Up to 1,024 bits it is flops, up
// to 4,096 bits a grid of fakeregfile_64x64, and above that a grid of
// fakeram_256x64 or fakeram7_128x64, whichever leaves fewer words unused
// (fakeram_256x64 on a tie). Words wider than 64 bits take several macros side
// by side, and deeper arrays stack macros behind a registered row select.
module tkv_ram #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // fakeram7_2048x39 is left out on purpose. A pair of them stores 78 bits for
  // every 64-bit word and takes more area per bit than either 64-bit macro.
  localparam int unsigned FLOP_MAX_BITS = 1024;
  localparam int unsigned REGFILE_MAX_BITS = 4096;
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned REGFILE_DEPTH = 64;
  localparam int unsigned RAM128_DEPTH = 128;
  localparam int unsigned RAM256_DEPTH = 256;

  typedef enum logic [1:0] {
    MAP_FLOPS,
    MAP_REGFILE,
    MAP_RAM128,
    MAP_RAM256
  } map_e;

  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned RAM128_WORDS = RAM128_DEPTH * ((DEPTH + RAM128_DEPTH - 1) / RAM128_DEPTH);
  localparam int unsigned RAM256_WORDS = RAM256_DEPTH * ((DEPTH + RAM256_DEPTH - 1) / RAM256_DEPTH);

  localparam map_e MAP = (BITS <= FLOP_MAX_BITS) ? MAP_FLOPS :
                         (BITS <= REGFILE_MAX_BITS) ? MAP_REGFILE :
                         (RAM256_WORDS <= RAM128_WORDS) ? MAP_RAM256 : MAP_RAM128;

  localparam int unsigned MACRO_DEPTH = (MAP == MAP_RAM256) ? RAM256_DEPTH :
                                        (MAP == MAP_RAM128) ? RAM128_DEPTH : REGFILE_DEPTH;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_W;

  if (MAP == MAP_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    logic [MACRO_ADDR_W-1:0]            macro_addr;
    logic [        ROWS-1:0]            row_hit;
    logic [       PAD_W-1:0]            wdata_pad;
    logic [        ROWS-1:0]            row_en;
    logic [        ROWS-1:0]            row_we;

    // The top bits of the last column are padding when WIDTH is not a
    // multiple of 64, and nothing reads them.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [        ROWS-1:0][PAD_W-1:0] row_rdata;
    logic [       PAD_W-1:0]            read_word;
    /* verilator lint_on UNUSEDSIGNAL */

    // Read qualifier and hold
    // These have no reset. Before the first read o_rdata is undefined anyway,
    // and nothing else depends on them.
    logic                               read_r;
    logic [       WIDTH-1:0]            hold_r;

    assign macro_addr = MACRO_ADDR_W'(i_addr);
    assign wdata_pad  = PAD_W'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_en[r] = i_en && row_hit[r];
      assign row_we[r] = row_en[r] && i_we;

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MAP == MAP_REGFILE) begin : g_regfile
          fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (row_we[r]),
              .waddr_in (macro_addr),
              .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (row_en[r] && !i_we),
              .raddr_in (macro_addr),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MAP == MAP_RAM256) begin : g_ram256
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[r]),
              .we_in  (row_we[r]),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else begin : g_ram128
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[r]),
              .we_in  (row_we[r]),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end
      end
    end

    // Row select
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (read_r) begin
        hold_r <= read_word[WIDTH-1:0];
      end
    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] row;
      logic [ROW_W-1:0] read_row_r;

      assign row = ROW_W'(i_addr[ADDR_W-1:MACRO_ADDR_W]);

      for (genvar r = 0; r < ROWS; r++) begin : g_hit
        assign row_hit[r] = (row == ROW_W'(r));
      end

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          read_row_r <= row;
        end
      end

      assign read_word = row_rdata[read_row_r];
    end else begin : g_row_single
      assign row_hit   = 1'b1;
      assign read_word = row_rdata[0];
    end

    // We keep our own copy of the last read, because the macro output is not
    // specified to hold across a write.
    assign o_rdata = read_r ? read_word[WIDTH-1:0] : hold_r;
  end

`ifndef SYNTHESIS
  if (DEPTH != (1 << ADDR_W)) begin : g_addr_check
    a_addr_in_range :
    assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
    else $error("address beyond DEPTH");
  end
`endif

endmodule
