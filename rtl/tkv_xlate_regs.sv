// Register block of the translation unit
//
// An APB4 slave on the unit clock. We decode the address and register the
// read data and the write in the setup cycle, so every access completes in its
// first access cycle and a write takes effect at the end of it. The busy
// refusal of the directory registers and CMD is the one decision left to the
// access cycle, because BUSY can rise at the edge between the two cycles.
module tkv_xlate_regs
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned NUM_PORTS = TKV_XL_NUM_PORTS_DEFAULT,
    parameter int unsigned TAG_W     = TKV_XL_TAG_W_DEFAULT,
    parameter int unsigned SEQ_W     = TKV_XL_SEQ_W_DEFAULT,
    parameter int unsigned BLOCK_W   = TKV_XL_BLOCK_W_DEFAULT,
    parameter int unsigned TLB_SETS  = TKV_XL_TLB_SETS_DEFAULT,
    parameter int unsigned TLB_WAYS  = TKV_XL_TLB_WAYS_DEFAULT,
    parameter int unsigned NUM_MSHR  = TKV_XL_NUM_MSHR_DEFAULT,
    parameter int unsigned RSP_DEPTH = TKV_XL_RSP_DEPTH_DEFAULT,
    parameter int unsigned ADDR_W    = TKV_XL_ADDR_W_DEFAULT,
    parameter int unsigned GEN_W     = TKV_XL_GEN_W_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                         i_psel,
    input  logic                         i_penable,
    input  logic                         i_pwrite,
    input  logic [TKV_XL_APB_ADDR_W-1:0] i_paddr,
    input  logic [TKV_XL_APB_DATA_W-1:0] i_pwdata,
    input  logic [TKV_XL_APB_STRB_W-1:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection is ignored by the interface.
    input  logic [                  2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         o_pready,
    output logic [TKV_XL_APB_DATA_W-1:0] o_prdata,
    output logic                         o_pslverr,

    output logic         o_irq,
    output xl_ctrl_reg_t o_ctrl,

    // Commands to the invalidation control
    output logic          o_cmd_setup,
    output logic          o_cmd_valid,
    output xl_cmd_op_e    o_cmd_op,
    output xl_inv_kind_e  o_cmd_kind,
    output xl_seq_t       o_cmd_seq,
    output xl_block_t     o_cmd_block,
    output xl_dir_write_t o_cmd_write,
    input  logic          i_busy,
    input  logic          i_cmd_done,

    // READ result
    input logic         i_read_done,
    /* verilator lint_off UNUSEDSIGNAL */
    // Fields are sized for the largest build, and only this build's bits load.
    input xl_dir_read_t i_read,
    /* verilator lint_on UNUSEDSIGNAL */

    // Status of the units
    input xl_events_t                             i_events,
    input logic                                   i_err_valid,
    input xl_err_rec_t                            i_err_rec,
    input logic        [TKV_XL_OUTSTANDING_W-1:0] i_outstanding,
    input logic                                   i_idle
);

  localparam int unsigned DATA_W = TKV_XL_APB_DATA_W;
  localparam int unsigned STRB_W = TKV_XL_APB_STRB_W;
  localparam int unsigned BASE_W = ADDR_W - TKV_XL_BASE_ALIGN_W;
  localparam int unsigned CAPACITY_W = BLOCK_W + 1;
  localparam int unsigned LEVEL_W = $clog2(TKV_XL_ERR_LOG_DEPTH + 1);
  localparam int unsigned COUNT_W = TKV_XL_COUNTER_W;
  localparam int unsigned MERGE_W = $bits(i_events.take_merges) + 1;
  localparam int unsigned ERR_POP_BIT = 0;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [2*DATA_W-1:0] base_addr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Constant registers
  localparam data_t ID_VALUE = {TKV_XL_ID_BLOCK, TKV_XL_VERSION_MAJOR, TKV_XL_VERSION_MINOR};

  localparam xl_params_reg_t PARAMS_VALUE = '{
      zero_31: '0,
      addr_w: 6'(ADDR_W),
      zero_23: '0,
      block_w: 5'(BLOCK_W),
      zero_15: '0,
      seq_w: 4'(SEQ_W),
      tag_w_m1: 4'(TAG_W - 1),
      ports_m1: 4'(NUM_PORTS - 1)
  };

  localparam xl_tlb_params_reg_t TLB_PARAMS_VALUE = '{
      zero_31: '0,
      gen_w: 4'(GEN_W),
      rsp_depth_m1: 4'(RSP_DEPTH - 1),
      mshr_m1: 4'(NUM_MSHR - 1),
      ways: 4'(TLB_WAYS),
      sets_log2: 4'($clog2(TLB_SETS))
  };

  // Write targets
  typedef enum logic [4:0] {
    WR_NONE,
    WR_CTRL,
    WR_IRQ_STATUS,
    WR_IRQ_ENABLE,
    WR_DIR_INDEX,
    WR_DIR_BASE_LO,
    WR_DIR_BASE_HI,
    WR_DIR_CAPACITY,
    WR_DIR_CTRL,
    WR_INV_BLOCK,
    WR_CMD,
    WR_CNT_LOOKUP,
    WR_CNT_HIT,
    WR_CNT_MISS,
    WR_CNT_MERGE,
    WR_CNT_BUS_ERROR,
    WR_ERR_DROPPED,
    WR_ERR_POP
  } wr_target_e;

  function automatic data_t merge_bytes(data_t old, data_t data, data_t mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Register state
  xl_ctrl_reg_t                                ctrl_r;
  logic             [        TKV_XL_IRQ_W-1:0] irq_status_r;
  logic             [        TKV_XL_IRQ_W-1:0] irq_enable_r;
  logic                                        irq_r;
  logic             [               SEQ_W-1:0] dir_index_r;
  logic             [              BASE_W-1:0] dir_base_r;
  logic             [          CAPACITY_W-1:0] dir_capacity_r;
  logic                                        dir_enable_r;
  logic             [               GEN_W-1:0] dir_gen_r;
  logic             [             BLOCK_W-1:0] inv_block_r;
  count_t                                      cnt_lookup_r;
  count_t                                      cnt_hit_r;
  count_t                                      cnt_miss_r;
  count_t                                      cnt_merge_r;
  count_t                                      cnt_bus_error_r;
  xl_events_t                                  events_r;

  // Error log
  xl_err_rec_t                                 log_head;
  logic             [             LEVEL_W-1:0] log_level;
  logic             [TKV_XL_ERR_DROPPED_W-1:0] log_dropped;
  logic                                        log_drop;
  logic                                        log_pop;
  logic                                        log_clear_dropped;

  // Register views
  base_addr_t                                  dir_base_addr;
  xl_status_reg_t                              status_value;
  xl_err_info_reg_t                            info_value;

  assign dir_base_addr = base_addr_t'({dir_base_r, TKV_XL_BASE_ALIGN_W'(0)});

  always_comb begin
    status_value             = '0;
    status_value.idle        = i_idle && (events_r == '0) && (i_events == '0);
    status_value.busy        = i_busy;
    status_value.outstanding = i_outstanding;

    info_value               = '0;
    info_value.kind          = log_head.kind;
    info_value.id            = log_head.id;
    info_value.seq           = log_head.seq;
  end

  // Address decode
  logic       setup;
  logic       aligned;
  logic       mapped;
  logic       read_only;
  logic       cmd_reserved;
  wr_target_e target;
  data_t      read_data;
  logic       access_error;

  assign setup   = i_psel && !i_penable;
  assign aligned = (i_paddr[1:0] == 2'b00);

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    target    = WR_NONE;
    read_data = '0;

    unique case ({
      i_paddr[TKV_XL_APB_ADDR_W-1:2], 2'b00
    })
      TKV_XL_REG_ID: begin
        read_only = 1'b1;
        read_data = ID_VALUE;
      end
      TKV_XL_REG_PARAMS: begin
        read_only = 1'b1;
        read_data = PARAMS_VALUE;
      end
      TKV_XL_REG_TLB_PARAMS: begin
        read_only = 1'b1;
        read_data = TLB_PARAMS_VALUE;
      end
      TKV_XL_REG_CTRL: begin
        target    = WR_CTRL;
        read_data = ctrl_r;
      end
      TKV_XL_REG_STATUS: begin
        read_only = 1'b1;
        read_data = status_value;
      end
      TKV_XL_REG_IRQ_STATUS: begin
        target    = WR_IRQ_STATUS;
        read_data = DATA_W'(irq_status_r);
      end
      TKV_XL_REG_IRQ_ENABLE: begin
        target    = WR_IRQ_ENABLE;
        read_data = DATA_W'(irq_enable_r);
      end
      TKV_XL_REG_DIR_INDEX: begin
        target    = WR_DIR_INDEX;
        read_data = DATA_W'(dir_index_r);
      end
      TKV_XL_REG_DIR_BASE_LO: begin
        target    = WR_DIR_BASE_LO;
        read_data = dir_base_addr[DATA_W-1:0];
      end
      TKV_XL_REG_DIR_BASE_HI: begin
        target    = WR_DIR_BASE_HI;
        read_data = dir_base_addr[2*DATA_W-1:DATA_W];
      end
      TKV_XL_REG_DIR_CAPACITY: begin
        target    = WR_DIR_CAPACITY;
        read_data = DATA_W'(dir_capacity_r);
      end
      TKV_XL_REG_DIR_CTRL: begin
        target    = WR_DIR_CTRL;
        read_data = DATA_W'(dir_enable_r);
      end
      TKV_XL_REG_DIR_GEN: begin
        read_only = 1'b1;
        read_data = DATA_W'(dir_gen_r);
      end
      TKV_XL_REG_INV_BLOCK: begin
        target    = WR_INV_BLOCK;
        read_data = DATA_W'(inv_block_r);
      end
      TKV_XL_REG_CMD: begin
        target = WR_CMD;
      end
      TKV_XL_REG_CNT_LOOKUP: begin
        target    = WR_CNT_LOOKUP;
        read_data = cnt_lookup_r;
      end
      TKV_XL_REG_CNT_HIT: begin
        target    = WR_CNT_HIT;
        read_data = cnt_hit_r;
      end
      TKV_XL_REG_CNT_MISS: begin
        target    = WR_CNT_MISS;
        read_data = cnt_miss_r;
      end
      TKV_XL_REG_CNT_MERGE: begin
        target    = WR_CNT_MERGE;
        read_data = cnt_merge_r;
      end
      TKV_XL_REG_CNT_BUS_ERROR: begin
        target    = WR_CNT_BUS_ERROR;
        read_data = cnt_bus_error_r;
      end
      TKV_XL_REG_ERR_LEVEL: begin
        read_only = 1'b1;
        read_data = DATA_W'(log_level);
      end
      TKV_XL_REG_ERR_DROPPED: begin
        target    = WR_ERR_DROPPED;
        read_data = DATA_W'(log_dropped);
      end
      TKV_XL_REG_ERR_INFO: begin
        read_only = 1'b1;
        read_data = info_value;
      end
      TKV_XL_REG_ERR_BLOCK: begin
        read_only = 1'b1;
        read_data = DATA_W'(log_head.block);
      end
      TKV_XL_REG_ERR_POP: begin
        target = WR_ERR_POP;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Register views of the write data, of which only the fields are used
  xl_cmd_reg_t  cmd_offered;
  xl_cmd_reg_t  cmd_written;
  xl_ctrl_reg_t ctrl_written;
  base_addr_t   base_written;
  /* verilator lint_on UNUSEDSIGNAL */

  // A CMD write carries OP and KIND in byte 0 only, so without its strobe it
  // names no command and is not refused.
  assign cmd_offered = xl_cmd_reg_t'(i_pwdata);
  assign cmd_reserved = (target == WR_CMD) && i_pstrb[0] && (cmd_offered.op == XL_CMD_INVALIDATE)
      && (cmd_offered.kind == XL_INV_RSVD);

  assign access_error = !aligned || !mapped || (i_pwrite && (read_only || cmd_reserved));

  assign o_cmd_setup = setup && i_pwrite && (i_paddr == TKV_XL_REG_CMD);

  // Access response, registered in the setup cycle
  logic                    ready_r;
  logic                    error_r;
  data_t                   rdata_r;
  wr_target_e              wr_target_r;
  logic                    guarded_r;
  data_t                   wr_data_r;
  logic       [STRB_W-1:0] wr_strb_r;
  wr_target_e              wr_target_nxt;
  data_t                   rdata_nxt;

  always_comb begin
    wr_target_nxt = WR_NONE;
    rdata_nxt     = '0;
    if (setup && !access_error) begin
      if (i_pwrite) begin
        wr_target_nxt = target;
      end else begin
        rdata_nxt = read_data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r     <= 1'b0;
      error_r     <= 1'b0;
      wr_target_r <= WR_NONE;
      guarded_r   <= 1'b0;
    end else begin
      ready_r <= setup;
      error_r <= setup && access_error;
      wr_target_r <= wr_target_nxt;
      guarded_r   <= wr_target_nxt inside {WR_DIR_INDEX, WR_DIR_BASE_LO, WR_DIR_BASE_HI,
          WR_DIR_CAPACITY, WR_DIR_CTRL, WR_INV_BLOCK, WR_CMD};
    end
  end

  always_ff @(posedge i_clk) begin
    rdata_r <= rdata_nxt;
    if (setup) begin
      wr_data_r <= i_pwdata;
      wr_strb_r <= i_pstrb;
    end
  end

  // Write in the access cycle
  logic       refused;
  wr_target_e wr_target;
  data_t      wr_mask;
  logic       wr_byte0;

  assign refused   = guarded_r && i_busy;
  assign wr_target = refused ? WR_NONE : wr_target_r;
  assign wr_byte0  = wr_strb_r[0];

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      wr_mask[8*b+:8] = {8{wr_strb_r[b]}};
    end
  end

  assign o_pready = ready_r;
  assign o_pslverr = error_r || refused;
  assign o_prdata = rdata_r;

  // Control and interrupt enable
  assign ctrl_written = xl_ctrl_reg_t'(merge_bytes(ctrl_r, wr_data_r, wr_mask));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r       <= TKV_XL_CTRL_RESET;
      irq_enable_r <= '0;
    end else begin
      if (wr_target == WR_CTRL) begin
        ctrl_r.enable  <= ctrl_written.enable;
        ctrl_r.arcache <= ctrl_written.arcache;
        ctrl_r.arprot  <= ctrl_written.arprot;
      end
      if (wr_target == WR_IRQ_ENABLE) begin
        irq_enable_r <= TKV_XL_IRQ_W'(merge_bytes(DATA_W'(irq_enable_r), wr_data_r, wr_mask));
      end
    end
  end

  // Directory data registers
  // BASE is written through a 64-bit view of the address, so that DIR_BASE_HI
  // needs no special case at ADDR_W 32, where it has no bits.
  always_comb begin
    base_written = dir_base_addr;
    if (wr_target == WR_DIR_BASE_HI) begin
      base_written[2*DATA_W-1:DATA_W] =
          merge_bytes(dir_base_addr[2*DATA_W-1:DATA_W], wr_data_r, wr_mask);
    end else begin
      base_written[DATA_W-1:0] = merge_bytes(dir_base_addr[DATA_W-1:0], wr_data_r, wr_mask);
    end
  end

  // A READ loads them only while BUSY is 1, when every write to them is
  // refused, so the load and a write never meet.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dir_index_r    <= '0;
      dir_base_r     <= '0;
      dir_capacity_r <= '0;
      dir_enable_r   <= 1'b0;
      dir_gen_r      <= '0;
      inv_block_r    <= '0;
    end else if (i_read_done) begin
      dir_base_r     <= i_read.entry.base[BASE_W-1:0];
      dir_capacity_r <= i_read.entry.capacity[CAPACITY_W-1:0];
      dir_enable_r   <= i_read.enable;
      dir_gen_r      <= i_read.gen[GEN_W-1:0];
    end else begin
      unique case (wr_target)
        WR_DIR_INDEX: begin
          dir_index_r <= SEQ_W'(merge_bytes(DATA_W'(dir_index_r), wr_data_r, wr_mask));
        end
        WR_DIR_BASE_LO, WR_DIR_BASE_HI: begin
          dir_base_r <= base_written[ADDR_W-1:TKV_XL_BASE_ALIGN_W];
        end
        WR_DIR_CAPACITY: begin
          dir_capacity_r <= CAPACITY_W'(merge_bytes(DATA_W'(dir_capacity_r), wr_data_r, wr_mask));
        end
        WR_DIR_CTRL: begin
          if (wr_byte0) dir_enable_r <= wr_data_r[0];
        end
        WR_INV_BLOCK: begin
          inv_block_r <= BLOCK_W'(merge_bytes(DATA_W'(inv_block_r), wr_data_r, wr_mask));
        end
        default: begin
        end
      endcase
    end
  end

  // Commands
  assign cmd_written = xl_cmd_reg_t'(wr_data_r);

  assign o_cmd_valid = (wr_target == WR_CMD) && wr_byte0 && (cmd_written.op != XL_CMD_NONE);
  assign o_cmd_op = cmd_written.op;
  assign o_cmd_kind = (cmd_written.op == XL_CMD_INVALIDATE) ? cmd_written.kind : XL_INV_PAIR;
  assign o_cmd_seq = xl_seq_t'(dir_index_r);
  assign o_cmd_block = xl_block_t'(inv_block_r);
  assign o_cmd_write.entry.base = xl_base_t'(dir_base_r);
  assign o_cmd_write.entry.capacity = xl_capacity_t'(dir_capacity_r);
  assign o_cmd_write.enable = dir_enable_r;
  assign o_ctrl = ctrl_r;

  // Counters
  // Events are registered once and then added, so a counter holds an event
  // from two edges after it. STATUS.IDLE waits for the registered stage.
  logic [MERGE_W-1:0] merge_count;

  assign merge_count = MERGE_W'(events_r.merge) + MERGE_W'(events_r.take_merges);

  function automatic count_t count_next(count_t count, logic clear, count_t increment);
    return (clear ? '0 : count) + increment;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r        <= '0;
      cnt_lookup_r    <= '0;
      cnt_hit_r       <= '0;
      cnt_miss_r      <= '0;
      cnt_merge_r     <= '0;
      cnt_bus_error_r <= '0;
    end else begin
      events_r <= i_events;
      cnt_lookup_r <= count_next(
          cnt_lookup_r, (wr_target == WR_CNT_LOOKUP) && wr_byte0, count_t'(events_r.lookup)
      );
      cnt_hit_r <= count_next(
          cnt_hit_r, (wr_target == WR_CNT_HIT) && wr_byte0, count_t'(events_r.hit)
      );
      cnt_miss_r <= count_next(
          cnt_miss_r, (wr_target == WR_CNT_MISS) && wr_byte0, count_t'(events_r.miss)
      );
      cnt_merge_r <= count_next(
          cnt_merge_r, (wr_target == WR_CNT_MERGE) && wr_byte0, count_t'(merge_count)
      );
      cnt_bus_error_r <= count_next(
          cnt_bus_error_r, (wr_target == WR_CNT_BUS_ERROR) && wr_byte0, count_t'(events_r.bus_error)
      );
    end
  end

  // Error log
  assign log_pop           = (wr_target == WR_ERR_POP) && wr_byte0 && wr_data_r[ERR_POP_BIT];
  assign log_clear_dropped = (wr_target == WR_ERR_DROPPED) && wr_byte0;

  tkv_xlate_err_log #(
      .LOG_DEPTH(TKV_XL_ERR_LOG_DEPTH),
      .DROP_W   (TKV_XL_ERR_DROPPED_W)
  ) u_err_log (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (i_err_valid),
      .i_rec          (i_err_rec),
      .i_pop          (log_pop),
      .i_clear_dropped(log_clear_dropped),
      .o_head         (log_head),
      .o_level        (log_level),
      .o_dropped      (log_dropped),
      .o_drop         (log_drop)
  );

  // Interrupt status and line
  logic [TKV_XL_IRQ_W-1:0] irq_event;
  logic [TKV_XL_IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_event = '0;
    irq_event[TKV_XL_IRQ_BUS_ERROR] = i_err_valid
        && (i_err_rec.kind inside {XL_ERR_SLVERR, XL_ERR_DECERR});
    irq_event[TKV_XL_IRQ_PROTOCOL] = i_err_valid
        && (i_err_rec.kind inside {XL_ERR_BAD_ID, XL_ERR_NO_LAST, XL_ERR_EXOKAY});
    irq_event[TKV_XL_IRQ_DROPPED] = log_drop;
    irq_event[TKV_XL_IRQ_CMD_DONE] = i_cmd_done;

    irq_clear = '0;
    if ((wr_target == WR_IRQ_STATUS) && wr_byte0) begin
      irq_clear = wr_data_r[TKV_XL_IRQ_W-1:0];
    end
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

  assign o_irq = irq_r;

`ifndef SYNTHESIS
  if (ADDR_W < TKV_XL_ADDR_W_MIN || ADDR_W > TKV_XL_ADDR_W_MAX) begin : g_bad_addr_w
    $error("ADDR_W out of range");
  end

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> i_psel && i_penable)
  else $error("APB setup cycle not followed by its access cycle");

  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready == (i_psel && i_penable))
  else $error("PREADY outside the first access cycle");

  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready)
  else $error("PSLVERR without PREADY");

  a_command_not_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid |-> !i_busy && !o_pslverr && (o_cmd_op != XL_CMD_NONE))
  else $error("command started while refused");

  a_command_kind_defined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |-> o_cmd_kind != XL_INV_RSVD)
  else $error("reserved invalidation kind passed on");

  a_read_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_done |-> !(wr_target inside {WR_DIR_BASE_LO, WR_DIR_BASE_HI, WR_DIR_CAPACITY,
          WR_DIR_CTRL}))
  else $error("READ load met a write to the data registers");

  a_busy_after_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |=> i_busy)
  else $error("BUSY low in the cycle after a command");
`endif

endmodule
