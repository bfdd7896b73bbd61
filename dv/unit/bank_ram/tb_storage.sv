// Harness for the storage, FIFO and arbiter unit tests
module tb_storage (
    input logic i_clk,
    input logic i_rst_n,

    // banked2: DEPTH 256, WR_PORTS 2
    input logic banked2_clear,
    output logic banked2_busy,
    input logic banked2_rd_en,
    input logic [7:0] banked2_rd_addr,
    output tkv_pkg::word_t banked2_rd_data,
    input logic [1:0] banked2_wr_en,
    input logic [1:0][7:0] banked2_wr_addr,
    input tkv_pkg::word_t [1:0] banked2_wr_data,

    // banked1: DEPTH 256, WR_PORTS 1
    input logic banked1_clear,
    output logic banked1_busy,
    input logic banked1_rd_en,
    input logic [7:0] banked1_rd_addr,
    output tkv_pkg::word_t banked1_rd_data,
    input logic [0:0] banked1_wr_en,
    input logic [0:0][7:0] banked1_wr_addr,
    input tkv_pkg::word_t [0:0] banked1_wr_data,

    // stacked2: DEPTH 1024, WR_PORTS 2
    input logic stacked2_clear,
    output logic stacked2_busy,
    input logic stacked2_rd_en,
    input logic [9:0] stacked2_rd_addr,
    output tkv_pkg::word_t stacked2_rd_data,
    input logic [1:0] stacked2_wr_en,
    input logic [1:0][9:0] stacked2_wr_addr,
    input tkv_pkg::word_t [1:0] stacked2_wr_data,

    // regfile1: DEPTH 64, WR_PORTS 1
    input logic regfile1_clear,
    output logic regfile1_busy,
    input logic regfile1_rd_en,
    input logic [5:0] regfile1_rd_addr,
    output tkv_pkg::word_t regfile1_rd_data,
    input logic [0:0] regfile1_wr_en,
    input logic [0:0][5:0] regfile1_wr_addr,
    input tkv_pkg::word_t [0:0] regfile1_wr_data,

    // flat2: DEPTH 16, WR_PORTS 2
    input logic flat2_clear,
    output logic flat2_busy,
    input logic flat2_rd_en,
    input logic [3:0] flat2_rd_addr,
    output tkv_pkg::word_t flat2_rd_data,
    input logic [1:0] flat2_wr_en,
    input logic [1:0][3:0] flat2_wr_addr,
    input tkv_pkg::word_t [1:0] flat2_wr_data,

    // flat1: DEPTH 16, WR_PORTS 1
    input logic flat1_clear,
    output logic flat1_busy,
    input logic flat1_rd_en,
    input logic [3:0] flat1_rd_addr,
    output tkv_pkg::word_t flat1_rd_data,
    input logic [0:0] flat1_wr_en,
    input logic [0:0][3:0] flat1_wr_addr,
    input tkv_pkg::word_t [0:0] flat1_wr_data,

    // FIFO: WIDTH 8, DEPTH 3
    input logic fifo_push,
    input logic [7:0] fifo_in,
    output logic fifo_full,
    input logic fifo_pop,
    output logic [7:0] fifo_out,
    output logic fifo_empty,
    output logic [1:0] fifo_count,

    // Arbiter: N 5
    input logic [4:0] arb_req,
    input logic arb_advance,
    output logic [4:0] arb_grant,
    output logic [2:0] arb_grant_idx
);

  tkv_bank_ram #(
      .DEPTH(256),
      .WR_PORTS(2)
  ) u_banked2 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(banked2_clear),
      .o_busy(banked2_busy),
      .i_rd_en(banked2_rd_en),
      .i_rd_addr(banked2_rd_addr),
      .o_rd_data(banked2_rd_data),
      .i_wr_en(banked2_wr_en),
      .i_wr_addr(banked2_wr_addr),
      .i_wr_data(banked2_wr_data)
  );

  tkv_bank_ram #(
      .DEPTH(256),
      .WR_PORTS(1)
  ) u_banked1 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(banked1_clear),
      .o_busy(banked1_busy),
      .i_rd_en(banked1_rd_en),
      .i_rd_addr(banked1_rd_addr),
      .o_rd_data(banked1_rd_data),
      .i_wr_en(banked1_wr_en),
      .i_wr_addr(banked1_wr_addr),
      .i_wr_data(banked1_wr_data)
  );

  tkv_bank_ram #(
      .DEPTH(1024),
      .WR_PORTS(2)
  ) u_stacked2 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(stacked2_clear),
      .o_busy(stacked2_busy),
      .i_rd_en(stacked2_rd_en),
      .i_rd_addr(stacked2_rd_addr),
      .o_rd_data(stacked2_rd_data),
      .i_wr_en(stacked2_wr_en),
      .i_wr_addr(stacked2_wr_addr),
      .i_wr_data(stacked2_wr_data)
  );

  tkv_bank_ram #(
      .DEPTH(64),
      .WR_PORTS(1)
  ) u_regfile1 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(regfile1_clear),
      .o_busy(regfile1_busy),
      .i_rd_en(regfile1_rd_en),
      .i_rd_addr(regfile1_rd_addr),
      .o_rd_data(regfile1_rd_data),
      .i_wr_en(regfile1_wr_en),
      .i_wr_addr(regfile1_wr_addr),
      .i_wr_data(regfile1_wr_data)
  );

  tkv_bank_ram #(
      .DEPTH(16),
      .WR_PORTS(2)
  ) u_flat2 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(flat2_clear),
      .o_busy(flat2_busy),
      .i_rd_en(flat2_rd_en),
      .i_rd_addr(flat2_rd_addr),
      .o_rd_data(flat2_rd_data),
      .i_wr_en(flat2_wr_en),
      .i_wr_addr(flat2_wr_addr),
      .i_wr_data(flat2_wr_data)
  );

  tkv_bank_ram #(
      .DEPTH(16),
      .WR_PORTS(1)
  ) u_flat1 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(flat1_clear),
      .o_busy(flat1_busy),
      .i_rd_en(flat1_rd_en),
      .i_rd_addr(flat1_rd_addr),
      .o_rd_data(flat1_rd_data),
      .i_wr_en(flat1_wr_en),
      .i_wr_addr(flat1_wr_addr),
      .i_wr_data(flat1_wr_data)
  );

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
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  tkv_rr_arb #(
      .N(5)
  ) u_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(arb_req),
      .i_advance(arb_advance),
      .o_grant(arb_grant),
      .o_grant_idx(arb_grant_idx)
  );

endmodule
