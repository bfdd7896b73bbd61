// Single-port RAM banks with write buffers, for arrays with two write ports
//
// An array over 4,096 bits is split into two banks by the low bit of the word
// index. Writes wait in their bank's buffer, and a write to a word that is
// already buffered merges into its entry. Every cycle a bank's port serves a
// read of that bank and otherwise drains the oldest entry. A read compares its
// address with the entries and the writes of its own cycle, so it returns the
// newest contents of the word.
module tkv_buffered_ram
  import tkv_pkg::*;
#(
    parameter  int unsigned DEPTH    = 256,
    parameter  int unsigned WR_PORTS = 2,
    parameter  int unsigned WB_DEPTH = 8,
    parameter  int unsigned HEADROOM = 4,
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

  localparam int unsigned BANK_MAX_BITS = 4096;
  localparam int unsigned NUM_BANKS = (DEPTH * TKV_WORD_W > BANK_MAX_BITS) ? 2 : 1;
  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? 1 : 0;
  localparam int unsigned BANK_DEPTH = (DEPTH + NUM_BANKS - 1) / NUM_BANKS;
  localparam int unsigned ROW_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int unsigned WB_PTR_W = (WB_DEPTH > 1) ? $clog2(WB_DEPTH) : 1;
  localparam int unsigned WB_COUNT_W = $clog2(WB_DEPTH + 1);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [WB_PTR_W-1:0] wb_ptr_t;
  typedef logic [WB_COUNT_W-1:0] wb_count_t;

  localparam logic BANKED = (NUM_BANKS > 1);

  function automatic logic bank_of(logic low_bit);
    return low_bit & BANKED;
  endfunction

  function automatic row_t row_of(addr_t addr);
    return row_t'(addr >> BANK_BITS);
  endfunction

  function automatic wb_ptr_t wb_next(wb_ptr_t ptr);
    return (ptr == wb_ptr_t'(WB_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Same-address writes of one cycle
  // A lower port that writes the same word as a higher port is dropped, so
  // the buffers never see two writes to one word in one cycle.
  logic [WR_PORTS-1:0] wr_live;

  always_comb begin
    for (int p = 0; p < WR_PORTS; p++) begin
      wr_live[p] = i_wr_en[p];
      for (int q = p + 1; q < WR_PORTS; q++) begin
        if (i_wr_en[q] && (i_wr_addr[q] == i_wr_addr[p])) begin
          wr_live[p] = 1'b0;
        end
      end
    end
  end

  // Per-bank results
  logic  [NUM_BANKS-1:0] bank_hit;
  word_t [NUM_BANKS-1:0] bank_hit_data;
  word_t [NUM_BANKS-1:0] bank_rdata;
  logic  [NUM_BANKS-1:0] bank_low;
  logic  [NUM_BANKS-1:0] bank_clearing;
  logic  [NUM_BANKS-1:0] bank_empty;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic      [WB_DEPTH-1:0]               wb_valid_r;
    logic      [WB_DEPTH-1:0]               wb_valid_nxt;
    addr_t                                  wb_addr_r    [WB_DEPTH];
    addr_t                                  wb_addr_nxt  [WB_DEPTH];
    word_t                                  wb_data_r    [WB_DEPTH];
    word_t                                  wb_data_nxt  [WB_DEPTH];
    wb_ptr_t                                head_r;
    wb_ptr_t                                head_nxt;
    wb_ptr_t                                tail_r;
    wb_ptr_t                                tail_nxt;
    wb_count_t                              count_r;
    wb_count_t                              count_nxt;

    logic                                   rd_here;
    logic                                   drain;
    logic      [WR_PORTS-1:0]               to_bank;
    logic      [WR_PORTS-1:0]               merge;
    logic      [WR_PORTS-1:0]               alloc;
    logic      [WR_PORTS-1:0][WB_DEPTH-1:0] match;
    wb_ptr_t   [WR_PORTS-1:0]               slot;

    assign rd_here = i_rd_en && (bank_of(i_rd_addr[0]) == 1'(b));
    assign drain   = !bank_clearing[b] && !rd_here && (count_r != '0);

    // Merge or allocate
    // A write to the word that drains in this cycle takes a new entry, because
    // the draining entry is gone at the next edge.
    always_comb begin
      wb_ptr_t alloc_ptr;
      alloc_ptr = tail_r;
      for (int p = 0; p < WR_PORTS; p++) begin
        to_bank[p] = wr_live[p] && (bank_of(i_wr_addr[p][0]) == 1'(b));
        for (int i = 0; i < WB_DEPTH; i++) begin
          match[p][i] = wb_valid_r[i] && (wb_addr_r[i] == i_wr_addr[p])
              && !(drain && (head_r == wb_ptr_t'(i)));
        end
        merge[p] = to_bank[p] && (|match[p]);
        alloc[p] = to_bank[p] && !(|match[p]);
        slot[p]  = alloc_ptr;
        if (alloc[p]) begin
          alloc_ptr = wb_next(alloc_ptr);
        end
      end
      tail_nxt = alloc_ptr;
    end

    always_comb begin
      wb_valid_nxt = wb_valid_r;
      wb_addr_nxt = wb_addr_r;
      wb_data_nxt = wb_data_r;
      head_nxt = head_r;
      count_nxt = count_r;

      if (drain) begin
        wb_valid_nxt[head_r] = 1'b0;
        head_nxt = wb_next(head_r);
        count_nxt = count_nxt - 1'b1;
      end

      for (int p = 0; p < WR_PORTS; p++) begin
        for (int i = 0; i < WB_DEPTH; i++) begin
          if (merge[p] && match[p][i]) begin
            wb_data_nxt[i] = i_wr_data[p];
          end
        end
        if (alloc[p]) begin
          wb_valid_nxt[slot[p]] = 1'b1;
          wb_addr_nxt[slot[p]] = i_wr_addr[p];
          wb_data_nxt[slot[p]] = i_wr_data[p];
          count_nxt = count_nxt + 1'b1;
        end
      end

      if (i_clear) begin
        wb_valid_nxt = '0;
        head_nxt = '0;
        count_nxt = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wb_valid_r <= '0;
        head_r <= '0;
        tail_r <= '0;
        count_r <= '0;
      end else begin
        wb_valid_r <= wb_valid_nxt;
        head_r <= head_nxt;
        tail_r <= i_clear ? '0 : tail_nxt;
        count_r <= count_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      wb_addr_r <= wb_addr_nxt;
      wb_data_r <= wb_data_nxt;
    end

    // Read forwarding from the buffer
    always_comb begin
      bank_hit[b] = 1'b0;
      bank_hit_data[b] = '0;
      for (int i = 0; i < WB_DEPTH; i++) begin
        if (rd_here && wb_valid_r[i] && (wb_addr_r[i] == i_rd_addr)) begin
          bank_hit[b] = 1'b1;
          bank_hit_data[b] = bank_hit_data[b] | wb_data_r[i];
        end
      end
    end

    tkv_ram #(
        .DEPTH      (BANK_DEPTH),
        .SINGLE_PORT(1'b1)
    ) u_ram (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_clear   (i_clear),
        .o_clearing(bank_clearing[b]),
        .i_rd_en   (rd_here),
        .i_rd_addr (row_of(i_rd_addr)),
        .o_rd_data (bank_rdata[b]),
        .i_wr_en   (drain),
        .i_wr_addr (row_of(wb_addr_r[head_r])),
        .i_wr_data (wb_data_r[head_r])
    );

    assign bank_low[b]   = (count_nxt > wb_count_t'(WB_DEPTH - HEADROOM));
    assign bank_empty[b] = (count_r == '0);
  end

  // Read result
  // Writes of the same cycle win over the buffers, and the highest port is
  // the newest.
  logic  fwd_hit;
  word_t fwd_data;
  logic  fwd_hit_r;
  word_t fwd_data_r;

  always_comb begin
    fwd_hit  = |bank_hit;
    fwd_data = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      fwd_data = fwd_data | bank_hit_data[b];
    end
    for (int p = 0; p < WR_PORTS; p++) begin
      if (i_wr_en[p] && (i_wr_addr[p] == i_rd_addr)) begin
        fwd_hit  = 1'b1;
        fwd_data = i_wr_data[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_hit_r <= 1'b0;
    end else if (i_rd_en) begin
      fwd_hit_r <= fwd_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      fwd_data_r <= fwd_data;
    end
  end

  if (NUM_BANKS > 1) begin : g_rd_mux
    logic rd_bank_r;

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_bank_r <= i_rd_addr[0];
      end
    end

    assign o_rd_data = fwd_hit_r ? fwd_data_r : bank_rdata[rd_bank_r];
  end else begin : g_rd_single
    assign o_rd_data = fwd_hit_r ? fwd_data_r : bank_rdata[0];
  end

  // Busy and empty
  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= |bank_low;
    end
  end

  assign o_busy  = busy_r || (|bank_clearing);
  assign o_empty = (&bank_empty) && !(|bank_clearing);

`ifndef SYNTHESIS
  if (HEADROOM > WB_DEPTH) begin : g_bad_headroom
    $error("HEADROOM must not exceed WB_DEPTH");
  end

  a_no_access_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clear || (|bank_clearing)) |-> !(i_rd_en || (|i_wr_en)))
  else $error("read or write during a clear");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_checks
    logic [WB_COUNT_W+1:0] demand;

    assign demand = (WB_COUNT_W + 2)'(g_bank[b].count_r) + (WB_COUNT_W + 2)'($countones(
        g_bank[b].alloc
    ));

    a_wb_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (demand - (WB_COUNT_W + 2)'(g_bank[b].drain)) <= (WB_COUNT_W + 2)'(WB_DEPTH))
    else $error("write buffer overflow in bank %0d", b);

    a_wb_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
        g_bank[b].wb_valid_r
    ) == 32'(g_bank[b].count_r))
    else $error("write buffer count out of step in bank %0d", b);

    logic duplicate;

    always_comb begin
      duplicate = 1'b0;
      for (int i = 0; i < WB_DEPTH; i++) begin
        for (int j = i + 1; j < WB_DEPTH; j++) begin
          if (g_bank[b].wb_valid_r[i] && g_bank[b].wb_valid_r[j]
              && (g_bank[b].wb_addr_r[i] == g_bank[b].wb_addr_r[j])) begin
            duplicate = 1'b1;
          end
        end
      end
    end

    a_wb_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !duplicate)
    else $error("two buffer entries hold one word in bank %0d", b);
  end
`endif

endmodule
