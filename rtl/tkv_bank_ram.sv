// RAM of 64-bit words with a one-cycle read of the newest contents
//
// Arrays of up to FLOP_MAX_BITS are flops and are written directly. Larger
// arrays sit on 1R1W fakeregfile macros, which take the read and the write of
// every cycle, so only a write to the word being read needs a bypass. A second
// write port is only available on flops.
module tkv_bank_ram
  import tkv_pkg::*;
#(
    parameter  int unsigned DEPTH    = 64,
    parameter  int unsigned WR_PORTS = 1,
    localparam int unsigned ADDR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_clear,
    output logic                             o_busy,
    output logic                             o_empty,
    input  logic                             i_rd_en,
    input  logic  [  ADDR_W-1:0]             i_rd_addr,
    output word_t                            o_rd_data,
    input  logic  [WR_PORTS-1:0]             i_wr_en,
    input  logic  [WR_PORTS-1:0][ADDR_W-1:0] i_wr_addr,
    input  word_t [WR_PORTS-1:0]             i_wr_data
);

  // Eight words of flops, with their write and read multiplexers, take less
  // area than one fakeregfile_64x64 with its placement halo, and sixteen take
  // more.
  localparam int unsigned FLOP_MAX_BITS = 512;
  localparam bit FLOPS = (DEPTH * TKV_WORD_W <= FLOP_MAX_BITS);

  if (FLOPS && (DEPTH == 1)) begin : g_word
    word_t word_r;
    logic  unused_addr;

    assign unused_addr = ^{i_rd_en, i_rd_addr, i_wr_addr};

    // The write of the read cycle lands at the same edge as the read, so the
    // register itself is the read result in the next cycle.
    always_ff @(posedge i_clk) begin
      if (i_clear) begin
        word_r <= '0;
      end else begin
        for (int p = 0; p < WR_PORTS; p++) begin
          if (i_wr_en[p]) begin
            word_r <= i_wr_data[p];
          end
        end
      end
    end

    assign o_rd_data = word_r;
    assign o_busy    = 1'b0;
    assign o_empty   = 1'b1;

  end else if (FLOPS) begin : g_flops
    word_t              mem_r     [DEPTH];
    logic  [ADDR_W-1:0] rd_addr_r;

    always_ff @(posedge i_clk) begin
      if (i_clear) begin
        for (int i = 0; i < DEPTH; i++) begin
          mem_r[i] <= '0;
        end
      end else begin
        for (int p = 0; p < WR_PORTS; p++) begin
          if (i_wr_en[p]) begin
            mem_r[i_wr_addr[p]] <= i_wr_data[p];
          end
        end
      end
      if (i_rd_en) begin
        rd_addr_r <= i_rd_addr;
      end
    end

    assign o_rd_data = mem_r[rd_addr_r];
    assign o_busy    = 1'b0;
    assign o_empty   = 1'b1;

  end else begin : g_regfile
    logic  clearing;
    word_t ram_rd_data;
    logic  bypass_r;
    word_t bypass_data_r;

    tkv_ram #(
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_clear   (i_clear),
        .o_clearing(clearing),
        .i_rd_en   (i_rd_en),
        .i_rd_addr (i_rd_addr),
        .o_rd_data (ram_rd_data),
        .i_wr_en   (i_wr_en[0]),
        .i_wr_addr (i_wr_addr[0]),
        .i_wr_data (i_wr_data[0])
    );

    // Write bypass
    // A 1R1W macro does not return a word written in its own read cycle, so
    // we take the write data instead.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bypass_r <= 1'b0;
      end else if (i_rd_en) begin
        bypass_r <= i_wr_en[0] && (i_wr_addr[0] == i_rd_addr);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        bypass_data_r <= i_wr_data[0];
      end
    end

    assign o_rd_data = bypass_r ? bypass_data_r : ram_rd_data;
    assign o_busy    = clearing;
    assign o_empty   = !clearing;

  end

`ifndef SYNTHESIS
  if (WR_PORTS < 1 || WR_PORTS > 2 || (!FLOPS && WR_PORTS > 1)) begin : g_bad_ports
    $error("tkv_bank_ram takes two write ports only on flops");
  end

  if (FLOPS) begin : g_flop_checks
    a_no_access_in_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !(i_rd_en || (|i_wr_en)))
    else $error("read or write in the cycle of a clear");

    a_addr_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!i_rd_en || (32'(i_rd_addr) < DEPTH)) && !(|(i_wr_en & wr_beyond())))
    else $error("address beyond DEPTH");
  end

  function automatic logic [WR_PORTS-1:0] wr_beyond();
    logic [WR_PORTS-1:0] beyond;
    for (int p = 0; p < WR_PORTS; p++) begin
      beyond[p] = (32'(i_wr_addr[p]) >= DEPTH);
    end
    return beyond;
  endfunction

  if (!FLOPS) begin : g_regfile_checks
    a_no_clear_in_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !(i_rd_en || i_wr_en[0]))
    else $error("read or write in the cycle of a clear");
  end
`endif

endmodule
