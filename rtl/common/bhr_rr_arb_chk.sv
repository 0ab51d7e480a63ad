// Round-robin arbiter checker
`ifndef SYNTHESIS
module bhr_rr_arb_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance,
    input logic [N-1:0] grant
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("grant %b is not one-hot", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("grant %b without request %b", grant, request);

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) request != '0 |-> grant != '0)
  else $error("request %b left without a grant", request);

  a_known_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(advance))
  else $error("advance unknown");

endmodule

bind bhr_rr_arb bhr_rr_arb_chk #(
    .N(N)
) u_rr_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .grant  (grant)
);
`endif
