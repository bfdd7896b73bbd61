// Round-robin arbiter with a combinational grant
module tkv_rr_arb #(
    parameter  int unsigned N     = 8,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  typedef logic [IDX_W-1:0] idx_t;

  // Pointer to the requester with the highest priority
  idx_t ptr_r;

  // First request at or above the pointer, else the first request overall
  logic [N-1:0] upper_req;
  logic upper_any;
  idx_t upper_idx;
  idx_t lower_idx;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper_req[i] = i_req[i] && (idx_t'(i) >= ptr_r);
    end
    upper_any = |upper_req;

    upper_idx = '0;
    lower_idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (upper_req[i]) begin
        upper_idx = idx_t'(i);
      end
      if (i_req[i]) begin
        lower_idx = idx_t'(i);
      end
    end

    o_grant_idx = upper_any ? upper_idx : lower_idx;
    o_grant = (|i_req) ? (N'(1) << o_grant_idx) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else if (i_advance && (|i_req)) begin
      ptr_r <= (o_grant_idx == idx_t'(N - 1)) ? '0 : o_grant_idx + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> $onehot(o_grant))
  else $error("grant is not one-hot");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("grant without a request");
`endif

endmodule
