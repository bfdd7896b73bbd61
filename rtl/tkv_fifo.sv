// Synchronous FIFO with registered storage
module tkv_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_next_valid,
    output logic [  WIDTH-1:0] o_next_data,
    output logic               o_empty,
    output logic               o_empty_nxt,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t ptr_next(ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  logic [  WIDTH-1:0] mem_r    [DEPTH];
  ptr_t               rd_ptr_r;
  ptr_t               wr_ptr_r;
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= ptr_next(wr_ptr_r);
      end
      if (i_pop) begin
        rd_ptr_r <= ptr_next(rd_ptr_r);
      end
      if (i_push && !i_pop) begin
        count_r <= count_r + 1'b1;
      end else if (i_pop && !i_push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_data       = mem_r[rd_ptr_r];

  // Entry behind the head
  assign o_next_valid = (count_r >= COUNT_W'(2));
  assign o_next_data  = mem_r[ptr_next(rd_ptr_r)];
  assign o_full       = (count_r == COUNT_W'(DEPTH));
  assign o_empty      = (count_r == '0);
  assign o_count      = count_r;

  // Empty after this cycle's push and pop. The push is kept outermost in the
  // expression, because the front end derives it late in the cycle from the
  // decode of the accepted payload.
  assign o_empty_nxt  = !i_push && ((count_r == '0) || ((count_r == COUNT_W'(1)) && i_pop));

`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("push into a full FIFO");

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("pop from an empty FIFO");

  if ((1 << COUNT_W) - 1 > DEPTH) begin : g_count_check
    a_count_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH))
    else $error("FIFO count beyond DEPTH");
  end

  a_empty_nxt_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty_nxt |=> o_empty)
  else $error("FIFO next-empty flag set before a cycle with an entry");

  a_empty_nxt_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_empty_nxt |=> !o_empty)
  else $error("FIFO next-empty flag clear before an empty cycle");

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_empty || o_full) |-> (rd_ptr_r == wr_ptr_r))
  else $error("FIFO pointers out of step with the count");
`endif

endmodule
