// Register block, read-only first map
//
// We decode the address in the APB setup cycle and register the read data and
// the error flag, so every access completes in its first access cycle with
// nothing combinational between the bus and o_prdata.
module tkv_regs
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 20,
    parameter int unsigned MAX_ORDER = 10,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned RSP_SLOTS = 2,
    parameter int unsigned NUM_RSV = 4,
    parameter logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] RSV_BASE = '0,
    parameter logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] RSV_COUNT = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  logic [TKV_APB_ADDR_W-1:0] i_paddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every register of this map is read-only, so write data and strobes are
    // never looked at, and the protection bits are ignored by the interface.
    input  logic [TKV_APB_DATA_W-1:0] i_pwdata,
    input  logic [               3:0] i_pstrb,
    input  logic [               2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_pready,
    output logic [TKV_APB_DATA_W-1:0] o_prdata,
    output logic                      o_pslverr,

    output logic o_irq,

    // Engine status
    input free_count_t [MAX_ORDER-1:0] i_free_count,
    input logic                        i_init_done,
    input logic                        i_idle,
    /* verilator lint_off UNUSEDSIGNAL */
    // Error records are kept by the error log, which this map does not have yet.
    input err_rec_t                    i_decode_err,
    input err_rec_t                    i_check_err,
    /* verilator lint_on UNUSEDSIGNAL */

    // Configuration
    output logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] o_rsv_base,
    output logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] o_rsv_count,
    output logic                                   o_reinit
);

  localparam int unsigned WORD_ADDR_W = TKV_APB_ADDR_W - 2;

  // Register addresses, as word indices
  localparam logic [WORD_ADDR_W-1:0] ADDR_ID = WORD_ADDR_W'(12'h000 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_PARAMS = WORD_ADDR_W'(12'h004 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_STATUS = WORD_ADDR_W'(12'h008 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_FREE = WORD_ADDR_W'(12'h100 >> 2);

  localparam logic [TKV_APB_DATA_W-1:0] ID_VALUE = 32'h544B_5641;

  // PARAMS fields
  localparam logic [4:0] PARAM_POOL_LOG2 = 5'($clog2(NUM_PAGES));
  localparam logic [3:0] PARAM_ORDERS = 4'(MAX_ORDER);
  localparam logic [3:0] PARAM_STREAMS = 4'(NUM_STREAMS - 1);
  localparam logic [3:0] PARAM_RSV = 4'(NUM_RSV);
  localparam logic [3:0] PARAM_SLOTS = 4'(RSP_SLOTS);
  localparam logic [TKV_APB_DATA_W-1:0] PARAMS_VALUE = {
    8'h00, PARAM_SLOTS, PARAM_RSV, PARAM_STREAMS, PARAM_ORDERS, 3'b000, PARAM_POOL_LOG2
  };

  // STATUS bits
  localparam int unsigned STATUS_INIT_BUSY = 0;
  localparam int unsigned STATUS_IDLE = 1;

  logic [   WORD_ADDR_W-1:0]                     word_addr;
  logic                                          addr_aligned;
  logic                                          free_hit;
  logic [   WORD_ADDR_W-1:0]                     free_index;
  logic                                          read_hit;
  logic [TKV_APB_DATA_W-1:0]                     read_data;
  logic [TKV_APB_DATA_W-1:0]                     status_value;

  logic                                          setup;
  logic                                          ready_r;
  logic                                          ready_nxt;
  logic                                          error_r;
  logic                                          error_nxt;
  logic [TKV_APB_DATA_W-1:0]                     rdata_r;
  logic [TKV_APB_DATA_W-1:0]                     rdata_nxt;
  logic                                          irq_r;
  logic [       NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] rsv_base_r;
  logic [       NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] rsv_count_r;

  // Read decode
  assign word_addr    = i_paddr[TKV_APB_ADDR_W-1:2];
  assign addr_aligned = (i_paddr[1:0] == 2'b00);
  assign free_index   = word_addr - ADDR_FREE;
  assign free_hit     = (word_addr >= ADDR_FREE) && (free_index < WORD_ADDR_W'(MAX_ORDER));

  always_comb begin
    status_value                   = '0;
    status_value[STATUS_INIT_BUSY] = !i_init_done;
    status_value[STATUS_IDLE]      = i_idle;
  end

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    if (word_addr == ADDR_ID) begin
      read_data = ID_VALUE;
    end else if (word_addr == ADDR_PARAMS) begin
      read_data = PARAMS_VALUE;
    end else if (word_addr == ADDR_STATUS) begin
      read_data = status_value;
    end else if (free_hit) begin
      for (int m = 0; m < MAX_ORDER; m++) begin
        if (free_index == WORD_ADDR_W'(m)) read_data = TKV_APB_DATA_W'(i_free_count[m]);
      end
    end else begin
      read_hit = 1'b0;
    end
    read_hit = read_hit && addr_aligned;
  end

  // Access response, registered in the setup cycle
  assign setup = i_psel && !i_penable;

  always_comb begin
    ready_nxt = 1'b0;
    error_nxt = 1'b0;
    rdata_nxt = '0;
    if (setup) begin
      ready_nxt = 1'b1;
      error_nxt = i_pwrite || !read_hit;
      if (!error_nxt) rdata_nxt = read_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      error_r <= 1'b0;
      rdata_r <= '0;
    end else begin
      ready_r <= ready_nxt;
      error_r <= error_nxt;
      rdata_r <= rdata_nxt;
    end
  end

  // Configuration and interrupt
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_base_r  <= RSV_BASE;
      rsv_count_r <= RSV_COUNT;
      irq_r       <= 1'b0;
    end
  end

  assign o_pready    = ready_r;
  assign o_pslverr   = error_r;
  assign o_prdata    = rdata_r;
  assign o_irq       = irq_r;
  assign o_rsv_base  = rsv_base_r;
  assign o_rsv_count = rsv_count_r;

  // Reinitialization comes with the full register block and its CTRL.REINIT bit.
  assign o_reinit    = 1'b0;

`ifndef SYNTHESIS
  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> o_pready);

  a_ready_only_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_write_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && !i_penable && i_pwrite |=> o_pslverr);

  a_irq_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_irq);
`endif

endmodule
