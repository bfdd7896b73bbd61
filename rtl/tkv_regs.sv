// Register block
//
// An APB4 slave on the core clock. We decode the address in the setup cycle
// and register the read data, the error flag and the write, so every access
// completes in its first access cycle and a write takes effect at the end of
// that cycle. The block also holds the interrupt status, the thresholds and
// reserved ranges, and sequences CTRL.REINIT with the initializer.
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
    input  logic [TKV_APB_DATA_W-1:0] i_pwdata,
    input  logic [               3:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection is ignored by the interface.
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
    input err_rec_t                    i_decode_err,
    input err_rec_t                    i_check_err,

    // Configuration
    output logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] o_rsv_base,
    output logic [NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] o_rsv_count,
    output logic                                   o_reinit
);

  localparam int unsigned DATA_W = TKV_APB_DATA_W;
  localparam int unsigned WORD_ADDR_W = TKV_APB_ADDR_W - 2;
  localparam int unsigned GROUP_W = WORD_ADDR_W - 4;
  localparam int unsigned AVAIL_W = $clog2(NUM_PAGES) + 1;
  localparam int unsigned LOG_DEPTH = 8;
  localparam int unsigned LOG_LEVEL_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned DROP_W = 8;
  localparam int unsigned IRQ_W = 4;

  // Address groups of 16 words, from i_paddr[11:6]
  localparam logic [GROUP_W-1:0] GROUP_CONTROL = GROUP_W'(6'h00);
  localparam logic [GROUP_W-1:0] GROUP_RSV = GROUP_W'(6'h01);
  localparam logic [GROUP_W-1:0] GROUP_FREE = GROUP_W'(6'h04);
  localparam logic [GROUP_W-1:0] GROUP_WMARK = GROUP_W'(6'h05);
  localparam logic [GROUP_W-1:0] GROUP_AVAIL = GROUP_W'(6'h06);

  // Words of the control group
  localparam logic [3:0] WORD_ID = 4'h0;
  localparam logic [3:0] WORD_PARAMS = 4'h1;
  localparam logic [3:0] WORD_STATUS = 4'h2;
  localparam logic [3:0] WORD_CTRL = 4'h3;
  localparam logic [3:0] WORD_IRQ_STATUS = 4'h4;
  localparam logic [3:0] WORD_IRQ_ENABLE = 4'h5;
  localparam logic [3:0] WORD_WMARK_STATUS = 4'h6;
  localparam logic [3:0] WORD_ERR_LEVEL = 4'h8;
  localparam logic [3:0] WORD_ERR_DROPPED = 4'h9;
  localparam logic [3:0] WORD_ERR_INFO = 4'hA;
  localparam logic [3:0] WORD_ERR_PAGE = 4'hB;
  localparam logic [3:0] WORD_ERR_POP = 4'hC;

  // ID fields, the block code "TK" above the version
  localparam int unsigned ID_BLOCK_W = DATA_W - 2 * TKV_VERSION_W;
  localparam logic [ID_BLOCK_W-1:0] ID_BLOCK = 16'h544B;
  localparam logic [DATA_W-1:0] ID_VALUE = {ID_BLOCK, TKV_VERSION_MAJOR, TKV_VERSION_MINOR};

  // PARAMS fields
  localparam logic [4:0] PARAM_POOL_LOG2 = 5'($clog2(NUM_PAGES));
  localparam logic [3:0] PARAM_ORDERS = 4'(MAX_ORDER);
  localparam logic [3:0] PARAM_STREAMS = 4'(NUM_STREAMS - 1);
  localparam logic [3:0] PARAM_RSV = 4'(NUM_RSV);
  localparam logic [3:0] PARAM_SLOTS = 4'(RSP_SLOTS);
  localparam logic [DATA_W-1:0] PARAMS_VALUE = {
    8'h00, PARAM_SLOTS, PARAM_RSV, PARAM_STREAMS, PARAM_ORDERS, 3'b000, PARAM_POOL_LOG2
  };

  // STATUS and CTRL bits
  localparam int unsigned STATUS_INIT_BUSY = 0;
  localparam int unsigned STATUS_IDLE = 1;
  localparam int unsigned CTRL_REINIT = 0;
  localparam int unsigned ERR_POP_BIT = 0;

  // Interrupt events
  localparam int unsigned IRQ_ERROR = 0;
  localparam int unsigned IRQ_DROPPED = 1;
  localparam int unsigned IRQ_LOW_WATER = 2;
  localparam int unsigned IRQ_INIT_DONE = 3;

  // ERR_INFO fields
  localparam int unsigned INFO_STATUS_LSB = 0;
  localparam int unsigned INFO_STREAM_LSB = 4;
  localparam int unsigned INFO_ORDER_LSB = 8;
  localparam int unsigned INFO_TAG_LSB = 16;

  // Writable registers
  typedef enum logic [3:0] {
    WR_NONE,
    WR_CTRL,
    WR_IRQ_STATUS,
    WR_IRQ_ENABLE,
    WR_ERR_DROPPED,
    WR_ERR_POP,
    WR_RSV_BASE,
    WR_RSV_COUNT,
    WR_WMARK
  } wr_target_e;

  typedef logic [DATA_W-1:0] data_t;

  // Address decode
  logic       [WORD_ADDR_W-1:0]                     word_addr;
  logic       [    GROUP_W-1:0]                     group;
  logic       [            3:0]                     index;
  logic                                             addr_aligned;
  logic                                             mapped;
  logic                                             read_only;
  wr_target_e                                       target;
  data_t                                            read_data;
  logic                                             access_error;

  // Access response
  logic                                             setup;
  logic                                             ready_r;
  logic                                             error_r;
  data_t                                            rdata_r;
  logic                                             ready_nxt;
  logic                                             error_nxt;
  data_t                                            rdata_nxt;

  // Write, applied in the access cycle
  wr_target_e                                       wr_target_r;
  logic       [            3:0]                     wr_index_r;
  data_t                                            wr_data_r;
  logic       [            3:0]                     wr_strb_r;
  wr_target_e                                       wr_target_nxt;
  data_t                                            wr_mask;
  logic                                             wr_byte0;

  // Register state
  logic                                             reinit_r;
  logic                                             done_prev_r;
  logic       [      IRQ_W-1:0]                     irq_status_r;
  logic       [      IRQ_W-1:0]                     irq_enable_r;
  logic                                             irq_r;
  logic       [    NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] rsv_base_r;
  logic       [    NUM_RSV-1:0][TKV_REQ_PAGE_W-1:0] rsv_count_r;
  logic       [  MAX_ORDER-1:0][       AVAIL_W-1:0] wmark_r;

  logic                                             reinit_busy;
  logic                                             reinit_go;
  logic       [      IRQ_W-1:0]                     irq_event;
  logic       [      IRQ_W-1:0]                     irq_clear;

  // Watermarks and error log
  logic       [  MAX_ORDER-1:0][       AVAIL_W-1:0] avail;
  logic       [  MAX_ORDER-1:0]                     wmark_low;
  // The head's valid bit is not shown, because ERR_LEVEL already tells it.
  /* verilator lint_off UNUSEDSIGNAL */
  err_rec_t                                         log_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [LOG_LEVEL_W-1:0]                     log_level;
  logic       [     DROP_W-1:0]                     log_dropped;
  logic                                             log_pop;
  logic                                             log_clear_dropped;
  logic                                             log_entered;
  logic                                             log_dropped_event;

  data_t                                            status_value;
  data_t                                            info_value;

  // Address decode
  assign word_addr    = i_paddr[TKV_APB_ADDR_W-1:2];
  assign group        = word_addr[WORD_ADDR_W-1:4];
  assign index        = word_addr[3:0];
  assign addr_aligned = (i_paddr[1:0] == 2'b00);

  always_comb begin
    status_value                                 = '0;
    status_value[STATUS_INIT_BUSY]               = !i_init_done;
    status_value[STATUS_IDLE]                    = i_idle;

    info_value                                   = '0;
    info_value[INFO_STATUS_LSB+:$bits(status_e)] = log_head.status;
    info_value[INFO_STREAM_LSB+:TKV_STREAM_W]    = log_head.stream;
    info_value[INFO_ORDER_LSB+:TKV_ORDER_W]      = log_head.order;
    info_value[INFO_TAG_LSB+:TKV_TAG_W_MAX]      = log_head.tag;
  end

  always_comb begin
    mapped    = 1'b0;
    read_only = 1'b0;
    target    = WR_NONE;
    read_data = '0;

    unique case (group)
      GROUP_CONTROL: begin
        mapped = 1'b1;
        unique case (index)
          WORD_ID: begin
            read_only = 1'b1;
            read_data = ID_VALUE;
          end
          WORD_PARAMS: begin
            read_only = 1'b1;
            read_data = PARAMS_VALUE;
          end
          WORD_STATUS: begin
            read_only = 1'b1;
            read_data = status_value;
          end
          WORD_CTRL: begin
            target                 = WR_CTRL;
            read_data[CTRL_REINIT] = reinit_busy;
          end
          WORD_IRQ_STATUS: begin
            target    = WR_IRQ_STATUS;
            read_data = DATA_W'(irq_status_r);
          end
          WORD_IRQ_ENABLE: begin
            target    = WR_IRQ_ENABLE;
            read_data = DATA_W'(irq_enable_r);
          end
          WORD_WMARK_STATUS: begin
            read_only = 1'b1;
            read_data = DATA_W'(wmark_low);
          end
          WORD_ERR_LEVEL: begin
            read_only = 1'b1;
            read_data = DATA_W'(log_level);
          end
          WORD_ERR_DROPPED: begin
            target    = WR_ERR_DROPPED;
            read_data = DATA_W'(log_dropped);
          end
          WORD_ERR_INFO: begin
            read_only = 1'b1;
            read_data = info_value;
          end
          WORD_ERR_PAGE: begin
            read_only = 1'b1;
            read_data = log_head.page;
          end
          WORD_ERR_POP: begin
            target = WR_ERR_POP;
          end
          default: begin
            mapped = 1'b0;
          end
        endcase
      end

      GROUP_RSV: begin
        for (int i = 0; i < NUM_RSV; i++) begin
          if (index[2:0] == 3'(i)) begin
            mapped = 1'b1;
            if (index[3]) begin
              target    = WR_RSV_COUNT;
              read_data = rsv_count_r[i];
            end else begin
              target    = WR_RSV_BASE;
              read_data = rsv_base_r[i];
            end
          end
        end
      end

      GROUP_FREE: begin
        for (int m = 0; m < MAX_ORDER; m++) begin
          if (index == 4'(m)) begin
            mapped    = 1'b1;
            read_only = 1'b1;
            read_data = DATA_W'(i_free_count[m]);
          end
        end
      end

      GROUP_WMARK: begin
        for (int m = 0; m < MAX_ORDER; m++) begin
          if (index == 4'(m)) begin
            mapped    = 1'b1;
            target    = WR_WMARK;
            read_data = DATA_W'(wmark_r[m]);
          end
        end
      end

      GROUP_AVAIL: begin
        for (int m = 0; m < MAX_ORDER; m++) begin
          if (index == 4'(m)) begin
            mapped    = 1'b1;
            read_only = 1'b1;
            read_data = DATA_W'(avail[m]);
          end
        end
      end

      default: begin
      end
    endcase
  end

  assign access_error = !addr_aligned || !mapped || (i_pwrite && read_only);

  // Access response, registered in the setup cycle
  assign setup = i_psel && !i_penable;

  always_comb begin
    ready_nxt     = 1'b0;
    error_nxt     = 1'b0;
    rdata_nxt     = '0;
    wr_target_nxt = WR_NONE;
    if (setup) begin
      ready_nxt = 1'b1;
      error_nxt = access_error;
      if (!access_error) begin
        if (i_pwrite) begin
          wr_target_nxt = target;
        end else begin
          rdata_nxt = read_data;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r     <= 1'b0;
      error_r     <= 1'b0;
      rdata_r     <= '0;
      wr_target_r <= WR_NONE;
    end else begin
      ready_r     <= ready_nxt;
      error_r     <= error_nxt;
      rdata_r     <= rdata_nxt;
      wr_target_r <= wr_target_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup) begin
      wr_index_r <= index;
      wr_data_r  <= i_pwdata;
      wr_strb_r  <= i_pstrb;
    end
  end

  // Write data under the byte strobes
  always_comb begin
    for (int b = 0; b < DATA_W / 8; b++) begin
      wr_mask[8*b+:8] = {8{wr_strb_r[b]}};
    end
  end

  assign wr_byte0 = wr_strb_r[0];

  // Reinitialization
  //
  // CTRL.REINIT reads as set only while the initializer is busy, so it falls in
  // the same cycle as STATUS.INIT_BUSY. The request is passed on in the access
  // cycle, so the initializer drops o_done, and with it o_req_ready, from the
  // next cycle on.
  //
  // A write is taken only if the initializer is done in the access cycle. A
  // REINIT during the build after reset would otherwise restart a build whose
  // RAM clear or blocks are still in flight, and its idle wait would depend on
  // how far that build had got.
  assign reinit_busy = reinit_r && !i_init_done;
  assign reinit_go = (wr_target_r == WR_CTRL) && wr_byte0 && wr_data_r[CTRL_REINIT] && i_init_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reinit_r    <= 1'b0;
      done_prev_r <= 1'b0;
    end else begin
      if (reinit_go) begin
        reinit_r <= 1'b1;
      end else if (i_init_done) begin
        reinit_r <= 1'b0;
      end
      done_prev_r <= i_init_done;
    end
  end

  // Interrupt status and line
  always_comb begin
    irq_event                = '0;
    irq_event[IRQ_ERROR]     = log_entered;
    irq_event[IRQ_DROPPED]   = log_dropped_event;
    irq_event[IRQ_LOW_WATER] = |wmark_low;
    irq_event[IRQ_INIT_DONE] = i_init_done && !done_prev_r;

    irq_clear                = '0;
    if ((wr_target_r == WR_IRQ_STATUS) && wr_byte0) irq_clear = wr_data_r[IRQ_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_event;
      irq_r        <= |(irq_status_r & irq_enable_r);
    end
  end

  // Read-write registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r <= '0;
      rsv_base_r   <= RSV_BASE;
      rsv_count_r  <= RSV_COUNT;
      wmark_r      <= '0;
    end else begin
      unique case (wr_target_r)
        WR_IRQ_ENABLE: begin
          if (wr_byte0) irq_enable_r <= wr_data_r[IRQ_W-1:0];
        end
        WR_RSV_BASE: begin
          for (int i = 0; i < NUM_RSV; i++) begin
            if (wr_index_r[2:0] == 3'(i)) begin
              rsv_base_r[i] <= (rsv_base_r[i] & ~wr_mask) | (wr_data_r & wr_mask);
            end
          end
        end
        WR_RSV_COUNT: begin
          for (int i = 0; i < NUM_RSV; i++) begin
            if (wr_index_r[2:0] == 3'(i)) begin
              rsv_count_r[i] <= (rsv_count_r[i] & ~wr_mask) | (wr_data_r & wr_mask);
            end
          end
        end
        WR_WMARK: begin
          for (int m = 0; m < MAX_ORDER; m++) begin
            if (wr_index_r == 4'(m)) begin
              wmark_r[m] <= AVAIL_W'((DATA_W'(wmark_r[m]) & ~wr_mask) | (wr_data_r & wr_mask));
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Error log controls
  assign log_pop           = (wr_target_r == WR_ERR_POP) && wr_byte0 && wr_data_r[ERR_POP_BIT];
  assign log_clear_dropped = (wr_target_r == WR_ERR_DROPPED) && wr_byte0;

  tkv_watermark #(
      .NUM_PAGES(NUM_PAGES),
      .MAX_ORDER(MAX_ORDER)
  ) u_watermark (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_free_count(i_free_count),
      .i_threshold (wmark_r),
      .o_avail     (avail),
      .o_low       (wmark_low)
  );

  tkv_err_log #(
      .LOG_DEPTH(LOG_DEPTH),
      .DROP_W   (DROP_W)
  ) u_err_log (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_check_err    (i_check_err),
      .i_decode_err   (i_decode_err),
      .i_pop          (log_pop),
      .i_clear_dropped(log_clear_dropped),
      .o_head         (log_head),
      .o_level        (log_level),
      .o_dropped      (log_dropped),
      .o_logged       (log_entered),
      .o_dropped_event(log_dropped_event)
  );

  assign o_pready    = ready_r;
  assign o_pslverr   = error_r;
  assign o_prdata    = rdata_r;
  assign o_irq       = irq_r;
  assign o_rsv_base  = rsv_base_r;
  assign o_rsv_count = rsv_count_r;
  assign o_reinit    = reinit_go;

`ifndef SYNTHESIS
  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> o_pready);

  a_ready_only_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  logic [TKV_APB_ADDR_W-1:0] check_addr_r;
  logic                      check_write_r;
  logic                      check_setup_r;

  always_ff @(posedge i_clk) begin
    check_setup_r <= i_rst_n && setup;
    check_addr_r  <= i_paddr;
    check_write_r <= i_pwrite;
  end

  // Write data and strobes are taken from the setup cycle, so only the
  // address and direction are checked here.
  a_access_follows_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   check_setup_r |-> i_psel && i_penable && (i_paddr == check_addr_r) &&
                   (i_pwrite == check_write_r));

  a_write_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_target_r != WR_NONE |-> o_pready && !o_pslverr);

  a_error_reads_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_prdata == '0);

  a_reinit_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reinit |=> !o_reinit && reinit_busy);
`endif

endmodule
