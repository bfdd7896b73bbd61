// RAM of 64-bit words with a read of the newest contents
//
// Arrays of up to FLOP_MAX_BITS are flops and are written directly. Larger
// arrays sit on 1R1W fakeregfile macros, which take the read and the write of
// every cycle, so only a write to the word being read needs a bypass. With
// LEAD 2 a read is presented two cycles ahead of the cycle it stands for and
// returns the word as it is after the writes of that cycle. An array of more
// than 16 macros is a grouped grid, which needs the lead and forwards its
// own late writes. A second write port is only available on flops.
module tkv_bank_ram
  import tkv_pkg::*;
#(
    parameter  int unsigned DEPTH    = 64,
    parameter  int unsigned WR_PORTS = 1,
    parameter  int unsigned LEAD     = 0,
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
  localparam int unsigned GROUP_WORDS = 16 * 128;
  localparam bit GROUPED = (DEPTH > GROUP_WORDS);

  // Read lead
  // The flop and register file mappings delay the read by LEAD cycles and
  // then read as with no lead, so their bypass covers the nominal cycle. A
  // read still in flight at a clear is dropped before it reaches the array.
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic              array_clearing;

  if (LEAD == 0 || GROUPED || (FLOPS && DEPTH == 1)) begin : g_no_lead
    assign rd_en   = i_rd_en;
    assign rd_addr = i_rd_addr;
  end else begin : g_lead
    logic [LEAD-1:0]             lead_en_r;
    logic [LEAD-1:0][ADDR_W-1:0] lead_addr_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lead_en_r <= '0;
      end else begin
        lead_en_r[0] <= i_rd_en;
        for (int k = 1; k < LEAD; k++) begin
          lead_en_r[k] <= lead_en_r[k-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      lead_addr_r[0] <= i_rd_addr;
      for (int k = 1; k < LEAD; k++) begin
        lead_addr_r[k] <= lead_addr_r[k-1];
      end
    end

    assign rd_en   = lead_en_r[LEAD-1] && !i_clear && !array_clearing;
    assign rd_addr = lead_addr_r[LEAD-1];
  end

  if (FLOPS && (DEPTH == 1)) begin : g_word
    word_t word_r;
    logic  unused_addr;

    assign unused_addr = ^{rd_en, rd_addr, i_wr_addr};

    // The write of the read cycle lands at the same edge as the read, so the
    // register itself is the read result in the next cycle. With a lead the
    // register after the nominal cycle's writes is the same register.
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

    assign o_rd_data      = word_r;
    assign array_clearing = 1'b0;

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
      if (rd_en) begin
        rd_addr_r <= rd_addr;
      end
    end

    assign o_rd_data      = mem_r[rd_addr_r];
    assign array_clearing = 1'b0;

  end else if (!GROUPED) begin : g_regfile
    word_t ram_rd_data;
    logic  bypass_r;
    word_t bypass_data_r;

    tkv_ram #(
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_clear   (i_clear),
        .o_clearing(array_clearing),
        .i_rd_en   (rd_en),
        .i_rd_addr (rd_addr),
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
      end else if (rd_en) begin
        bypass_r <= i_wr_en[0] && (i_wr_addr[0] == rd_addr);
      end
    end

    always_ff @(posedge i_clk) begin
      if (rd_en) begin
        bypass_data_r <= i_wr_data[0];
      end
    end

    assign o_rd_data = bypass_r ? bypass_data_r : ram_rd_data;

  end else begin : g_grouped
    tkv_ram #(
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_clear   (i_clear),
        .o_clearing(array_clearing),
        .i_rd_en   (rd_en),
        .i_rd_addr (rd_addr),
        .o_rd_data (o_rd_data),
        .i_wr_en   (i_wr_en[0]),
        .i_wr_addr (i_wr_addr[0]),
        .i_wr_data (i_wr_data[0])
    );

  end

  assign o_busy  = array_clearing;
  assign o_empty = !array_clearing;

`ifndef SYNTHESIS
  if (WR_PORTS < 1 || WR_PORTS > 2 || (!FLOPS && WR_PORTS > 1)) begin : g_bad_ports
    $error("tkv_bank_ram takes two write ports only on flops");
  end
  if (LEAD != 0 && LEAD != 2) begin : g_bad_lead
    $error("LEAD must be 0 or 2");
  end
  if (GROUPED && LEAD != 2) begin : g_bad_grouped_lead
    $error("an array of more than 16 macros reads with LEAD 2");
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
