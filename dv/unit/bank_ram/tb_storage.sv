// Harness for the storage, FIFO and arbiter unit tests
module tb_storage #(
    localparam int unsigned NUM_RAMS   = 11,
    localparam int unsigned MAX_ADDR_W = 12,
    localparam int unsigned MAX_PORTS  = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // RAM instances, one slice each, listed in RAM_DEPTH and RAM_PORTS
    input  logic           [NUM_RAMS-1:0]                                 ram_clear,
    output logic           [NUM_RAMS-1:0]                                 ram_busy,
    output logic           [NUM_RAMS-1:0]                                 ram_empty,
    input  logic           [NUM_RAMS-1:0]                                 ram_rd_en,
    input  logic           [NUM_RAMS-1:0][MAX_ADDR_W-1:0]                 ram_rd_addr,
    output tkv_pkg::word_t [NUM_RAMS-1:0]                                 ram_rd_data,
    input  logic           [NUM_RAMS-1:0][ MAX_PORTS-1:0]                 ram_wr_en,
    input  logic           [NUM_RAMS-1:0][ MAX_PORTS-1:0][MAX_ADDR_W-1:0] ram_wr_addr,
    input  tkv_pkg::word_t [NUM_RAMS-1:0][ MAX_PORTS-1:0]                 ram_wr_data,

    // FIFO: WIDTH 8, DEPTH 3
    input logic fifo_push,
    input logic [7:0] fifo_in,
    output logic fifo_full,
    input logic fifo_pop,
    output logic [7:0] fifo_out,
    output logic fifo_next_valid,
    output logic [7:0] fifo_next,
    output logic fifo_empty,
    output logic fifo_empty_nxt,
    output logic [1:0] fifo_count,

    // Arbiter: N 5
    input logic [4:0] arb_req,
    input logic arb_advance,
    input logic arb_restore,
    output logic [4:0] arb_grant
);

  // Depth, write ports and read lead of each instance
  localparam int unsigned RAM_DEPTH[NUM_RAMS] = '{1, 8, 4, 16, 64, 256, 1024, 1, 8, 256, 4096};
  localparam int unsigned RAM_PORTS[NUM_RAMS] = '{1, 1, 2, 1, 1, 1, 1, 1, 1, 1, 1};
  localparam int unsigned RAM_LEAD[NUM_RAMS] = '{0, 0, 0, 0, 0, 0, 0, 2, 2, 2, 2};

  for (genvar i = 0; i < NUM_RAMS; i++) begin : g_ram
    localparam int unsigned DEPTH = RAM_DEPTH[i];
    localparam int unsigned PORTS = RAM_PORTS[i];
    localparam int unsigned LEAD = RAM_LEAD[i];
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic           [PORTS-1:0]             wr_en;
    logic           [PORTS-1:0][ADDR_W-1:0] wr_addr;
    tkv_pkg::word_t [PORTS-1:0]             wr_data;

    for (genvar p = 0; p < PORTS; p++) begin : g_port
      assign wr_en[p]   = ram_wr_en[i][p];
      assign wr_addr[p] = ram_wr_addr[i][p][ADDR_W-1:0];
      assign wr_data[p] = ram_wr_data[i][p];
    end

    tkv_bank_ram #(
        .DEPTH   (DEPTH),
        .WR_PORTS(PORTS),
        .LEAD    (LEAD)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_clear  (ram_clear[i]),
        .o_busy   (ram_busy[i]),
        .o_empty  (ram_empty[i]),
        .i_rd_en  (ram_rd_en[i]),
        .i_rd_addr(ram_rd_addr[i][ADDR_W-1:0]),
        .o_rd_data(ram_rd_data[i]),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data)
    );
  end

  tkv_fifo #(
      .WIDTH(8),
      .DEPTH(3)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (fifo_in),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_data (fifo_out),
      .o_next_valid(fifo_next_valid),
      .o_next_data (fifo_next),
      .o_empty(fifo_empty),
      .o_empty_nxt(fifo_empty_nxt),
      .o_count(fifo_count)
  );

  tkv_rr_arb #(
      .N(5)
  ) u_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(arb_req),
      .i_advance(arb_advance),
      .i_restore(arb_restore),
      .o_grant(arb_grant)
  );

endmodule
