// Directory of the translation unit
//
// BASE and CAPACITY of every sequence sit in a RAM that the read stage reads
// for a lookup, PAIR or READ and that a WRITE writes at the end of its own
// read stage. The enable bits and generations are flops, so a sequence reads
// as disabled after reset whatever the RAM holds. They change at the pick edge
// of a SEQ or WRITE and are read and registered in the read stage, beside the
// RAM read.
module tkv_xlate_dir
  import tkv_pkg::*;
  import tkv_xlate_pkg::*;
#(
    parameter int unsigned SEQ_W   = TKV_XL_SEQ_W_DEFAULT,
    parameter int unsigned BLOCK_W = TKV_XL_BLOCK_W_DEFAULT,
    parameter int unsigned ADDR_W  = TKV_XL_ADDR_W_DEFAULT,
    parameter int unsigned GEN_W   = TKV_XL_GEN_W_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the item, sequence and valid bit of the pick are used here, and
    // every sequence field is sized for the largest build.
    input  xl_pick_t      i_pick,
    input  xl_inv_item_t  i_item,
    input  xl_dir_write_t i_write,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          o_wrap,
    output xl_dir_read_t  o_read,
    output logic          o_read_done,

    /* verilator lint_off UNUSEDSIGNAL */
    input  xl_seq_t i_fill_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    output xl_gen_t o_fill_gen
);

  localparam int unsigned NUM_SEQ = 1 << SEQ_W;
  localparam int unsigned BASE_W = ADDR_W - TKV_XL_BASE_ALIGN_W;
  localparam int unsigned CAPACITY_W = BLOCK_W + 1;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [GEN_W-1:0] gen_t;

  localparam gen_t GEN_LAST = '1;

  // Pick and item decode
  seq_t pick_seq;
  seq_t item_seq;
  logic dir_read;
  logic dir_write;
  logic item_step;
  logic item_write;

  assign pick_seq = i_pick.seq[SEQ_W-1:0];
  assign item_seq = i_item.seq[SEQ_W-1:0];
  assign dir_read   = i_pick.valid && (i_pick.item inside {XL_ITEM_LOOKUP, XL_ITEM_PAIR,
      XL_ITEM_READ});
  assign dir_write = i_pick.valid && (i_pick.item == XL_ITEM_WRITE);
  assign item_write = i_item.valid && (i_item.item == XL_ITEM_WRITE);
  assign item_step = i_item.valid && (i_item.item inside {XL_ITEM_SEQ, XL_ITEM_WRITE});

  // Enable and generation flops
  logic [NUM_SEQ-1:0] enable_r;
  gen_t [NUM_SEQ-1:0] gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      gen_r    <= '0;
    end else begin
      if (item_step) begin
        gen_r[item_seq] <= gen_r[item_seq] + 1'b1;
      end
      if (item_write) begin
        enable_r[item_seq] <= i_write.enable;
      end
    end
  end

  assign o_wrap     = item_step && (gen_r[item_seq] == GEN_LAST);
  assign o_fill_gen = xl_gen_t'(gen_r[i_fill_seq[SEQ_W-1:0]]);

  // Read stage registers
  // A SEQ or WRITE picked at the end of a lookup's read stage steps the flops
  // at the same edge, and the lookup, which was picked before it, keeps the
  // old values.
  logic enable_read_r;
  gen_t gen_read_r;
  logic read_done_r;

  always_ff @(posedge i_clk) begin
    if (dir_read) begin
      enable_read_r <= enable_r[pick_seq];
      gen_read_r    <= gen_r[pick_seq];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_done_r <= 1'b0;
    end else begin
      read_done_r <= i_pick.valid && (i_pick.item == XL_ITEM_READ);
    end
  end

  // Directory RAM
  // The entry is stored at the build's widths, so the fields above them read
  // as zero whatever the RAM returns.
  xl_dir_entry_t write_entry;
  word_t         write_word;
  /* verilator lint_off UNUSEDSIGNAL */
  // The entry fills 63 bits of the word at most.
  word_t         read_word;
  /* verilator lint_on UNUSEDSIGNAL */
  xl_dir_entry_t read_entry;

  always_comb begin
    write_entry          = '0;
    write_entry.base     = xl_base_t'(i_write.entry.base[BASE_W-1:0]);
    write_entry.capacity = xl_capacity_t'(i_write.entry.capacity[CAPACITY_W-1:0]);
    write_word           = word_t'(write_entry);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  tkv_ram #(
      .DEPTH(NUM_SEQ)
  ) u_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (1'b0),
      .o_clearing(),
      .i_rd_en   (dir_read),
      .i_rd_addr (pick_seq),
      .o_rd_data (read_word),
      .i_wr_en   (dir_write),
      .i_wr_addr (pick_seq),
      .i_wr_data (write_word)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    xl_dir_entry_t stored;
    stored              = xl_dir_entry_t'(read_word[$bits(xl_dir_entry_t)-1:0]);
    read_entry          = '0;
    read_entry.base     = xl_base_t'(stored.base[BASE_W-1:0]);
    read_entry.capacity = xl_capacity_t'(stored.capacity[CAPACITY_W-1:0]);
  end

  always_comb begin
    o_read        = '0;
    o_read.entry  = read_entry;
    o_read.enable = enable_read_r;
    o_read.gen    = xl_gen_t'(gen_read_r);
  end

  assign o_read_done = read_done_r;

`ifndef SYNTHESIS
  if ($bits(xl_dir_entry_t) > TKV_WORD_W) begin : g_bad_word
    $error("directory entry wider than a RAM word");
  end

  if (SEQ_W < TKV_XL_SEQ_W_MIN || SEQ_W > TKV_XL_SEQ_W_MAX) begin : g_bad_seq_w
    $error("SEQ_W out of range");
  end

  if (GEN_W < TKV_XL_GEN_W_MIN || GEN_W > TKV_XL_GEN_W_MAX) begin : g_bad_gen_w
    $error("GEN_W out of range");
  end

  // Range checks of the zero-extended fields, at builds below the largest
  if (SEQ_W < TKV_XL_SEQ_W_MAX) begin : g_seq_check
    a_item_seq_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        item_step |-> (i_item.seq >> SEQ_W) == '0)
    else $error("invalidation sequence beyond SEQ_W");

    a_pick_seq_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (dir_read || dir_write) |-> (i_pick.seq >> SEQ_W) == '0)
    else $error("picked sequence beyond SEQ_W");
  end

  if (BASE_W < TKV_XL_BASE_W_MAX) begin : g_base_check
    a_write_base_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dir_write |-> (i_write.entry.base >> BASE_W) == '0)
    else $error("directory BASE beyond ADDR_W");
  end

  if (CAPACITY_W < TKV_XL_CAPACITY_W_MAX) begin : g_capacity_check
    a_write_capacity_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dir_write |-> (i_write.entry.capacity >> CAPACITY_W) == '0)
    else $error("directory CAPACITY beyond BLOCK_W");
  end
`endif

endmodule
