// Round-robin arbiter with a combinational one-hot grant
//
// The priority is kept as a mask of the requesters above the last grant, so
// the grant is the lowest request inside the mask, or the lowest request of
// all when the mask holds none, with no index decode on the path.
module tkv_rr_arb #(
    parameter int unsigned N = 8
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [N-1:0] i_req,
    input  logic         i_advance,
    input  logic         i_restore,
    output logic [N-1:0] o_grant
);

  // Requesters that come before the lowest one of the rest
  logic [N-1:0] above_r;
  logic [N-1:0] above_before_r;
  logic [N-1:0] above_nxt;
  logic [N-1:0] upper_req;
  logic [N-1:0] upper_grant;
  logic [N-1:0] lower_grant;

  // Lowest set bit of each vector
  always_comb begin
    logic upper_seen;
    logic lower_seen;
    upper_req  = i_req & above_r;
    upper_seen = 1'b0;
    lower_seen = 1'b0;
    for (int i = 0; i < N; i++) begin
      upper_grant[i] = upper_req[i] && !upper_seen;
      lower_grant[i] = i_req[i] && !lower_seen;
      upper_seen     = upper_seen || upper_req[i];
      lower_seen     = lower_seen || i_req[i];
    end
    o_grant = (upper_req != '0) ? upper_grant : lower_grant;
  end

  // Every requester above the one granted
  always_comb begin
    logic granted_below;
    granted_below = 1'b0;
    for (int i = 0; i < N; i++) begin
      above_nxt[i]  = granted_below;
      granted_below = granted_below || o_grant[i];
    end
  end

  // A restore takes the priority back to where it stood a cycle before, for
  // a grant that was never taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r        <= '1;
      above_before_r <= '1;
    end else begin
      above_before_r <= above_r;
      if (i_restore) begin
        above_r <= above_before_r;
      end else if (i_advance && (i_req != '0)) begin
        above_r <= above_nxt;
      end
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
