// Harness of the register block, with fixed reserved-range reset values
module tb_regs
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 12,
    parameter int unsigned MAX_ORDER = 4,
    parameter int unsigned NUM_STREAMS = 3,
    parameter int unsigned RSP_SLOTS = 2,
    parameter int unsigned NUM_RSV = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  logic [TKV_APB_ADDR_W-1:0] i_paddr,
    input  logic [TKV_APB_DATA_W-1:0] i_pwdata,
    input  logic [               3:0] i_pstrb,
    input  logic [               2:0] i_pprot,
    output logic                      o_pready,
    output logic [TKV_APB_DATA_W-1:0] o_prdata,
    output logic                      o_pslverr,
    output logic                      o_irq,

    input  logic [  MAX_ORDER*TKV_FREE_W-1:0] i_free_count,
    input  logic                              i_init_done,
    input  logic                              i_idle,
    input  logic [      $bits(err_rec_t)-1:0] i_decode_err,
    input  logic [      $bits(err_rec_t)-1:0] i_check_err,
    output logic [NUM_RSV*TKV_REQ_PAGE_W-1:0] o_rsv_base,
    output logic [NUM_RSV*TKV_REQ_PAGE_W-1:0] o_rsv_count,
    output logic                              o_reinit
);

  // Range i resets to base 0x1000*i + 3*i + 1 and count 7*i + 2
  function automatic logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] rsv_values(input bit count);
    for (int i = 0; i < NUM_RSV; i++) begin
      rsv_values[i] = count ? TKV_REQ_PAGE_W'(7 * i + 2) : TKV_REQ_PAGE_W'(32'h1000 * i + 3 * i + 1);
    end
  endfunction

  free_count_t [MAX_ORDER-1:0] free_count;
  logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] rsv_base;
  logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] rsv_count;

  assign free_count  = i_free_count;
  assign o_rsv_base  = rsv_base;
  assign o_rsv_count = rsv_count;

  tkv_regs #(
      .NUM_PAGES  (NUM_PAGES),
      .MAX_ORDER  (MAX_ORDER),
      .NUM_STREAMS(NUM_STREAMS),
      .RSP_SLOTS  (RSP_SLOTS),
      .NUM_RSV    (NUM_RSV),
      .RSV_BASE   (rsv_values(1'b0)),
      .RSV_COUNT  (rsv_values(1'b1))
  ) u_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pprot     (i_pprot),
      .o_pready    (o_pready),
      .o_prdata    (o_prdata),
      .o_pslverr   (o_pslverr),
      .o_irq       (o_irq),
      .i_free_count(free_count),
      .i_init_done (i_init_done),
      .i_idle      (i_idle),
      .i_decode_err(err_rec_t'(i_decode_err)),
      .i_check_err (err_rec_t'(i_check_err)),
      .o_rsv_base  (rsv_base),
      .o_rsv_count (rsv_count),
      .o_reinit    (o_reinit)
  );

endmodule
