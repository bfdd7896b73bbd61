// Allocated-block order table
//
// Each order keeps one allocated bit per block in its own RAM, which reads two
// cycles ahead. The early read of a free reads the page's word at every order
// the page is aligned to, so the free's check in X1 looks up the mark buffer
// and the drain stages in the same cycle as its nominal read and decides its
// status in X2 from that one snapshot. A passed check clears its bit by
// writing the word back in X2, and the RAM forwards the write to a check of
// the same word right behind it. The mark buffer drains on the port cycles
// that early reads leave free, and its blocks wait in three drain stages until
// their read-modify-write.
module tkv_order_table
  import tkv_pkg::*;
#(
    parameter int unsigned NUM_PAGES    = 1 << 20,
    parameter int unsigned MAX_ORDER    = 10,
    // Marks the table takes from any cycle in which o_busy is low
    parameter int unsigned MARK_RESERVE = 7
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input  ahead_t  i_ahead,
    input  mark_t   i_mark,
    input  check_t  i_check,
    output status_e o_check_status,

    output logic o_busy,
    output logic o_idle
);

  localparam int unsigned PAGE_BITS = $clog2(NUM_PAGES);
  localparam int unsigned WORD_ADDR_W = PAGE_BITS - TKV_WORD_BITS_W;

  // Two entries on top of the reserve keep one-word marks on every cycle from
  // raising o_busy.
  localparam int unsigned MB_DEPTH = MARK_RESERVE + 2;
  localparam int unsigned STAGES = 3;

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

  // Page decode of the early read and of the check
  // Only the word address is taken from the early read, and the bit index
  // from the registered check page in the next cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  index_t     [MAX_ORDER-1:0] ahead_index;
  index_t     [MAX_ORDER-1:0] check_index;
  /* verilator lint_on UNUSEDSIGNAL */
  index_t                     ahead_page;
  index_t                     check_page;
  logic       [MAX_ORDER-1:0] ahead_read;
  word_addr_t [MAX_ORDER-1:0] ahead_word;
  logic       [MAX_ORDER-1:0] check_read;
  word_addr_t [MAX_ORDER-1:0] check_word;
  bit_t       [MAX_ORDER-1:0] check_bit;

  assign ahead_page = i_ahead.page[PAGE_BITS-1:0];
  assign check_page = i_check.page[PAGE_BITS-1:0];

  always_comb begin
    for (int m = 0; m < MAX_ORDER; m++) begin
      ahead_index[m] = ahead_page >> m;
      ahead_word[m]  = ahead_index[m][PAGE_BITS-1:TKV_WORD_BITS_W];
      ahead_read[m]  = i_ahead.valid && ((ahead_page & index_t'((1 << m) - 1)) == '0);
      check_index[m] = check_page >> m;
      check_word[m]  = check_index[m][PAGE_BITS-1:TKV_WORD_BITS_W];
      check_bit[m]   = check_index[m][TKV_WORD_BITS_W-1:0];
      check_read[m]  = i_check.valid && ((check_page & index_t'((1 << m) - 1)) == '0);
    end
  end

  // Mark buffer
  logic       [MAX_ORDER-1:0] entry_hit;
  logic                       drain_valid;
  order_t                     drain_order;
  word_addr_t                 drain_word;
  word_t                      drain_bits;
  logic                       drain_grant;
  logic                       mb_full_nxt;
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
      .o_hit        (entry_hit),
      .o_drain_valid(drain_valid),
      .o_drain_order(drain_order),
      .o_drain_word (drain_word),
      .o_drain_bits (drain_bits),
      .i_drain_grant(drain_grant),
      .o_full       (mb_full_nxt),
      .o_empty      (mb_empty)
  );

  // Port arbitration
  // An early read owns the read port of every table it reads, so a drain is
  // proposed only to a table that no early read takes in this cycle. The
  // drain is read with the nominal cycle two cycles later and written in the
  // cycle after, when no check can write back to that table, because such a
  // check would have read it in this cycle. A drain also skips a table that a
  // check of this cycle looks at, so that no block is drained and taken out of
  // its entry in one cycle. That check had its early read two cycles before,
  // which costs the drain one cycle more behind a lone free and nothing under
  // back-to-back frees.
  logic [MAX_ORDER-1:0] ram_busy;
  logic                 clear_busy_r;
  logic                 drain_blocked;

  assign drain_blocked = order_bit(ahead_read, drain_order) || order_bit(check_read, drain_order);
  assign drain_grant   = drain_valid && !drain_blocked && !i_clear && !clear_busy_r;

  // Drain stages
  // A drain proposed in p sits in stage 1 in p+1, stage 2 in p+2 and stage 3
  // in p+3, where it is written. A check looks up stage 1 only. The early read
  // of a check in c took every table that the check looks at in c-2, so no
  // drain of those tables was proposed then and stage 2 never holds one. A
  // block proposed three or more cycles before the check is in the RAM word
  // that its nominal read returns. A passed check takes its block out of the
  // stage.
  logic       [     STAGES:1] stage_valid_r;
  order_t     [     STAGES:1] stage_order_r;
  word_addr_t [     STAGES:1] stage_word_r;
  word_t      [     STAGES:1] stage_bits_r;
  word_t                      stage_taken;
  logic                       stage_match;
  index_t                     stage_block;
  logic       [MAX_ORDER-1:0] entry_hit_all;

  always_comb begin
    stage_block = check_page >> stage_order_r[1];
    stage_match = i_check.valid && stage_valid_r[1] && order_bit(check_read, stage_order_r[1]) &&
        (stage_block[PAGE_BITS-1:TKV_WORD_BITS_W] == stage_word_r[1]) &&
        stage_bits_r[1][stage_block[TKV_WORD_BITS_W-1:0]];
    stage_taken = '0;
    if (stage_match && (stage_order_r[1] == i_check.order)) begin
      stage_taken = word_t'(1) << stage_block[TKV_WORD_BITS_W-1:0];
    end
    entry_hit_all = entry_hit;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (stage_match && (stage_order_r[1] == order_t'(m))) begin
        entry_hit_all[m] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-1:1], drain_grant};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_order_r <= {stage_order_r[STAGES-1:1], drain_order};
    stage_word_r  <= {stage_word_r[STAGES-1:1], drain_word};
    stage_bits_r  <= {stage_bits_r[STAGES-1:2], stage_bits_r[1] & ~stage_taken, drain_bits};
  end

  // Check stage registers
  logic                   check_valid_r;
  order_t                 check_order_r;
  logic   [MAX_ORDER-1:0] check_read_r;
  bit_t   [MAX_ORDER-1:0] check_bit_r;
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
    check_bit_r   <= check_bit;
    hit_r         <= entry_hit_all;
  end

  // Tables
  word_t      [MAX_ORDER-1:0] rd_data;
  logic       [MAX_ORDER-1:0] ram_bit;
  logic       [MAX_ORDER-1:0] clear_write;
  logic       [MAX_ORDER-1:0] drain_write;
  logic       [MAX_ORDER-1:0] ram_empty;
  word_addr_t [MAX_ORDER-1:0] check_word_r;

  always_ff @(posedge i_clk) begin
    check_word_r <= check_word;
  end

  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_table
    localparam int unsigned DEPTH = table_depth(m);
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic               rd_en;
    logic  [ADDR_W-1:0] rd_addr;
    logic               wr_en;
    logic  [ADDR_W-1:0] wr_addr;
    word_t              wr_data;

    // Early read or drain read
    assign rd_en = ahead_read[m] || (drain_grant && (drain_order == order_t'(m)));
    assign rd_addr = ahead_read[m] ? ADDR_W'(ahead_word[m]) : ADDR_W'(drain_word);

    // Write back in X2, or the drain write from stage 3
    // A passed check writes only when the RAM word holds its bit. A bit found
    // in the mark buffer or a drain stage was taken out there instead. A
    // write that meets i_clear is dropped, because the RAM takes no write
    // during a clear and the word is zeroed anyway.
    assign ram_bit[m] = rd_data[m][check_bit_r[m]];
    assign clear_write[m] = check_valid_r && (check_order_r == order_t'(m)) && ram_bit[m];
    assign drain_write[m] = stage_valid_r[STAGES] && (stage_order_r[STAGES] == order_t'(m));
    assign wr_en = (clear_write[m] || drain_write[m]) && !i_clear;
    assign wr_addr = clear_write[m] ? ADDR_W'(check_word_r[m]) : ADDR_W'(stage_word_r[STAGES]);
    assign wr_data = clear_write[m] ? (rd_data[m] & ~(word_t'(1) << check_bit_r[m]))
                                    : (rd_data[m] | stage_bits_r[STAGES]);

    tkv_bank_ram #(
        .DEPTH   (DEPTH),
        .WR_PORTS(1),
        .LEAD    (2)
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
  //
  // busy_r takes the clear and the mark buffer's full condition together, in
  // the cycle they stand for, so the front end and the initializer read one
  // flop. idle_r shows the idle state of the cycle before.
  logic clear_busy_nxt;
  logic busy_r;
  logic idle_r;
  logic idle_now;

  assign clear_busy_nxt = i_clear || (clear_busy_r && (|ram_busy));
  assign idle_now = mb_empty && (stage_valid_r == '0) && !check_valid_r && !clear_busy_r
      && (&ram_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_busy_r <= 1'b0;
      busy_r       <= 1'b0;
      idle_r       <= 1'b1;
    end else begin
      clear_busy_r <= clear_busy_nxt;
      busy_r       <= clear_busy_nxt || mb_full_nxt;
      idle_r       <= idle_now;
    end
  end

  assign o_busy = busy_r;
  assign o_idle = idle_r;

`ifndef SYNTHESIS
  if (MARK_RESERVE < 1) begin : g_bad_reserve
    $error("MARK_RESERVE must be at least 1");
  end

  a_no_traffic_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clear || clear_busy_r) |-> !(i_mark.valid || i_check.valid || i_ahead.valid))
  else $error("mark, check or early read during a clear");

  // Every check follows the early read of its free two cycles before
  logic   [1:0] ahead_valid_r;
  order_t [1:0] ahead_order_r;
  page_t  [1:0] ahead_page_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_valid_r <= '0;
    end else begin
      ahead_valid_r <= {ahead_valid_r[0], i_ahead.valid};
    end
    ahead_order_r <= {ahead_order_r[0], i_ahead.order};
    ahead_page_r  <= {ahead_page_r[0], i_ahead.page};
  end

  a_check_after_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check.valid |-> (ahead_valid_r[1] && (ahead_order_r[1] == i_check.order)
          && (ahead_page_r[1] == i_check.page)))
  else $error("check of page %0d without the early read of its free", i_check.page);

  a_status_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r |-> (o_check_status inside {ST_OK, ST_WRONG_ORDER, ST_NOT_ALLOCATED}))
  else $error("check status outside its three codes");

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (clear_write & drain_write) == '0)
  else $error("check clear and drain write one table in one cycle");

  // A block is in the mark buffer or a drain stage, or set in its table,
  // never both. We see the RAM word at every check lookup and at every drain
  // write, and a block in both stays so until a check or the drain reads its
  // word.
  a_hit_not_in_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r |-> ((check_read_r & hit_r & ram_bit) == '0))
  else $error("checked block both in the mark buffer and set in the table");

  a_drain_not_in_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[STAGES] |-> ((rd_data[stage_order_r[STAGES]] & stage_bits_r[STAGES]) == '0))
  else $error("drained block already set in the table");

  a_stage_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stage_valid_r[1] && stage_valid_r[2] && (stage_order_r[1] == stage_order_r[2])
          && (stage_word_r[1] == stage_word_r[2])) |-> ((stage_bits_r[1] & stage_bits_r[2]) == '0))
  else $error("one block in two drain stages");

  a_stage_two_unseen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_check.valid && stage_valid_r[2]) |-> !order_bit(
      check_read, stage_order_r[2]
  ))
  else $error("drain stage 2 holds a table that the check of this cycle reads");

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

  logic   live_r        [MAX_ORDER][NUM_PAGES];
  logic   live_expect_r;
  index_t check_page_r;

  always_ff @(posedge i_clk) begin
    check_page_r <= check_page;
  end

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
  else
    $error("check of page %0d at order %0d misses a mark or a clear", check_page_r, check_order_r);
`endif

endmodule
