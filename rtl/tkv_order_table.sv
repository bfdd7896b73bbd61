// Allocated-block order table
//
// Each order keeps one allocated bit per block in its own RAM. A check
// reads the page's word at every order the page is aligned to, looks up the
// mark buffer in the same cycle, and decides its status in the next cycle from
// that one snapshot. A passed check clears its bit by writing the word back in
// that next cycle, and the RAM forwards the write to a check of the same word
// right behind it. The mark buffer drains into the RAMs on the port cycles that
// checks leave free.
module tkv_order_table
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 1 << 20,
    parameter int unsigned MAX_ORDER = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input  mark_t   i_mark,
    input  check_t  i_check,
    output status_e o_check_status,

    output logic o_busy,
    output logic o_idle
);

  localparam int unsigned PAGE_BITS = $clog2(NUM_PAGES);
  localparam int unsigned WORD_ADDR_W = PAGE_BITS - TKV_WORD_BITS_W;

  // Marks the table takes from any cycle in which o_busy is low, whatever
  // o_busy does later. The front end holds allocations at its port only, so
  // the reserve covers the grant that o_busy gates, the four entries of the
  // issue queue, and the allocations in IS, X1 and X2. Two more entries keep
  // one-word marks on every cycle from raising o_busy.
  localparam int unsigned MARK_RESERVE = 8;
  localparam int unsigned MB_DEPTH = MARK_RESERVE + 2;

  typedef logic [PAGE_BITS-1:0] index_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [TKV_WORD_BITS_W-1:0] bit_t;

  function automatic logic order_bit(logic [MAX_ORDER-1:0] bits, order_t order);
    logic result;
    result = 1'b0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (order == order_t'(m)) begin
        result = bits[m];
      end
    end
    return result;
  endfunction

  function automatic int unsigned table_depth(int unsigned order);
    int unsigned words;
    words = (NUM_PAGES >> order) / TKV_WORD_W;
    return (words > 0) ? words : 1;
  endfunction

  // Check decode
  index_t                     check_page;
  logic       [MAX_ORDER-1:0] check_read;
  word_addr_t [MAX_ORDER-1:0] check_word;

  // The bit index is taken from the registered page in the next cycle
  /* verilator lint_off UNUSEDSIGNAL */
  index_t     [MAX_ORDER-1:0] check_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign check_page = i_check.page[PAGE_BITS-1:0];

  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      check_index[m] = check_page >> m;
      check_word[m]  = check_index[m][PAGE_BITS-1:TKV_WORD_BITS_W];
      check_read[m]  = i_check.valid && ((check_page & index_t'((1 << m) - 1)) == '0);
    end
  end

  // Mark buffer
  logic       [MAX_ORDER-1:0] hit;
  logic                       drain_valid;
  order_t                     drain_order;
  word_addr_t                 drain_word;
  word_t                      drain_bits;
  logic                       drain_grant;
  logic                       mb_full;
  logic                       mb_empty;

  tkv_mark_buffer #(
      .NUM_PAGES(NUM_PAGES),
      .MAX_ORDER(MAX_ORDER),
      .DEPTH    (MB_DEPTH),
      .MARGIN   (MARK_RESERVE)
  ) u_mark_buffer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_mark       (i_mark),
      .i_check      (i_check),
      .o_hit        (hit),
      .o_drain_valid(drain_valid),
      .o_drain_order(drain_order),
      .o_drain_word (drain_word),
      .o_drain_bits (drain_bits),
      .i_drain_grant(drain_grant),
      .o_full       (mb_full),
      .o_empty      (mb_empty)
  );

  // Port arbitration
  // A check owns the read port of every table it reads, so the drain goes
  // only to a table that no check reads in this cycle.
  logic [MAX_ORDER-1:0] ram_busy;
  logic                 clear_busy_r;
  logic                 drain_blocked;

  assign drain_blocked = order_bit(check_read, drain_order);
  assign drain_grant   = drain_valid && !drain_blocked && !i_clear && !clear_busy_r;

  // Check stage registers
  logic                   check_valid_r;
  order_t                 check_order_r;
  index_t                 check_page_r;
  logic   [MAX_ORDER-1:0] check_read_r;
  logic   [MAX_ORDER-1:0] hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
      check_read_r  <= '0;
    end else begin
      check_valid_r <= i_check.valid && !i_clear;
      check_read_r  <= i_clear ? '0 : check_read;
    end
  end

  always_ff @(posedge i_clk) begin
    check_order_r <= i_check.order;
    check_page_r  <= check_page;
    hit_r         <= hit;
  end

  // Drain write registers
  logic       drain_wr_r;
  order_t     drain_order_r;
  word_addr_t drain_word_r;
  word_t      drain_bits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_wr_r <= 1'b0;
    end else begin
      drain_wr_r <= drain_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_grant) begin
      drain_order_r <= drain_order;
      drain_word_r  <= drain_word;
      drain_bits_r  <= drain_bits;
    end
  end

  // Tables
  word_t      [MAX_ORDER-1:0] rd_data;
  logic       [MAX_ORDER-1:0] ram_bit;
  logic       [MAX_ORDER-1:0] clear_write;
  logic       [MAX_ORDER-1:0] drain_write;
  logic       [MAX_ORDER-1:0] ram_empty;

  index_t     [MAX_ORDER-1:0] check_index_r;
  word_addr_t [MAX_ORDER-1:0] check_word_r;
  bit_t       [MAX_ORDER-1:0] check_bit_r;

  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_table
    localparam int unsigned DEPTH = table_depth(m);
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic               rd_en;
    logic  [ADDR_W-1:0] rd_addr;
    logic               wr_en;
    logic  [ADDR_W-1:0] wr_addr;
    word_t              wr_data;

    assign check_index_r[m] = check_page_r >> m;
    assign check_word_r[m] = check_index_r[m][PAGE_BITS-1:TKV_WORD_BITS_W];
    assign check_bit_r[m] = check_index_r[m][TKV_WORD_BITS_W-1:0];

    // Read in the check or drain cycle
    assign rd_en = check_read[m] || (drain_grant && (drain_order == order_t'(m)));
    assign rd_addr = check_read[m] ? ADDR_W'(check_word[m]) : ADDR_W'(drain_word);

    // Write back in the next cycle
    // A passed check writes only when the RAM word holds its bit. A bit found
    // in the mark buffer was taken out of its entry instead. A write back that
    // meets i_clear is dropped, because the RAM takes no write during a clear
    // and the word is zeroed anyway.
    assign ram_bit[m] = rd_data[m][check_bit_r[m]];
    assign clear_write[m] = check_valid_r && (check_order_r == order_t'(m)) && ram_bit[m];
    assign drain_write[m] = drain_wr_r && (drain_order_r == order_t'(m));
    assign wr_en = (clear_write[m] || drain_write[m]) && !i_clear;
    assign wr_addr = clear_write[m] ? ADDR_W'(check_word_r[m]) : ADDR_W'(drain_word_r);
    assign wr_data = clear_write[m] ? (rd_data[m] & ~(word_t'(1) << check_bit_r[m]))
                                    : (rd_data[m] | drain_bits_r);

    tkv_bank_ram #(
        .DEPTH   (DEPTH),
        .WR_PORTS(1)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_clear  (i_clear),
        .o_busy   (ram_busy[m]),
        .o_empty  (ram_empty[m]),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data[m]),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data)
    );

  end

  // Status from the snapshot
  logic [MAX_ORDER-1:0] allocated;
  logic [MAX_ORDER-1:0] own_order;

  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      allocated[m] = check_read_r[m] && (ram_bit[m] || hit_r[m]);
      own_order[m] = (check_order_r == order_t'(m));
    end

    if (|(allocated & own_order)) begin
      o_check_status = ST_OK;
    end else if (|(allocated & ~own_order)) begin
      o_check_status = ST_WRONG_ORDER;
    end else begin
      o_check_status = ST_NOT_ALLOCATED;
    end
  end

  // Clear and flow control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_busy_r <= 1'b0;
    end else begin
      clear_busy_r <= i_clear || (clear_busy_r && (|ram_busy));
    end
  end

  assign o_busy = clear_busy_r || mb_full;
  assign o_idle = mb_empty && !drain_wr_r && !check_valid_r && !clear_busy_r && (&ram_empty);

`ifndef SYNTHESIS
  a_no_traffic_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clear || clear_busy_r) |-> !(i_mark.valid || i_check.valid))
  else $error("mark or check during a clear");

  a_status_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r |-> (o_check_status inside {ST_OK, ST_WRONG_ORDER, ST_NOT_ALLOCATED}))
  else $error("check status outside its three codes");

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (clear_write & drain_write) == '0)
  else $error("check clear and drain write one table in one cycle");

  // A block is in the mark buffer or set in its table, never both. We see
  // the RAM word at every check lookup and at every drain read, and a block
  // in both stays so until a check or the drain reads its word.
  a_hit_not_in_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r |-> ((check_read_r & hit_r & ram_bit) == '0))
  else $error("checked block both in the mark buffer and set in the table");

  a_drain_not_in_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_wr_r |-> ((rd_data[drain_order_r] & drain_bits_r) == '0))
  else $error("drained block already set in the table");

  a_check_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check.valid |-> ((32'(i_check.order) < MAX_ORDER) && (32'(i_check.page) < NUM_PAGES)
          && order_bit(
      check_read, i_check.order
  )))
  else $error("check order, range or alignment broken");
  // Check against a shadow of the live blocks
  // The shadow takes every mark in its cycle and every pass from its status,
  // so a check passes exactly when its own block is live in the shadow, and
  // a failed check leaves every block as it was.
  localparam int unsigned LIVE_ORDER_W = (MAX_ORDER > 1) ? $clog2(MAX_ORDER) : 1;

  logic live_r        [MAX_ORDER][NUM_PAGES];
  logic live_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int m = 0; m < MAX_ORDER; m++) begin
        for (int p = 0; p < NUM_PAGES; p++) begin
          live_r[m][p] <= 1'b0;
        end
      end
    end else begin
      // A mark in the cycle of a pass is younger, so it goes last
      if (check_valid_r && (o_check_status == ST_OK)) begin
        live_r[LIVE_ORDER_W'(check_order_r)][check_page_r>>check_order_r] <= 1'b0;
      end
      for (int i = 0; i < TKV_BATCH_MAX; i++) begin
        if (i_mark.valid && i_mark.mask[i]) begin
          live_r[LIVE_ORDER_W'(i_mark.order)][i_mark.block[i][PAGE_BITS-1:0]] <= 1'b1;
        end
      end
    end
    live_expect_r <= live_r[LIVE_ORDER_W'(i_check.order)][check_page>>i_check.order]
        && !(check_valid_r && (o_check_status == ST_OK) && (check_order_r == i_check.order)
        && (check_page_r == check_page));
    for (int i = 0; i < TKV_BATCH_MAX; i++) begin
      if (i_mark.valid && i_mark.mask[i] && (i_mark.order == i_check.order)
          && (i_mark.block[i][PAGE_BITS-1:0] == (check_page >> i_check.order))) begin
        live_expect_r <= 1'b1;
      end
    end
  end

  a_check_matches_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r |-> ((o_check_status == ST_OK) == live_expect_r))
  else $error("check of page %0d at order %0d misses a mark or a clear", check_page_r,
      check_order_r);
`endif

endmodule
