// Round-robin arbiter proof properties in simulation
`ifndef SYNTHESIS
module bhr_rr_arb_sva #(
    parameter  int N       = 4,
    localparam int COUNT_W = $clog2(N + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance,
    input logic [N-1:0] grant
);

  logic [N-1:0][COUNT_W-1:0] waits;

  bhr_ref_waits #(
      .N(N)
  ) u_ref (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant),
      .waits  (waits)
  );

  // One grant, to a requester, whenever one asks
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("grant %b is not one-hot", grant);

  a_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("grant %b outside the requests %b", grant, request);

  a_work :
  assert property (@(posedge clk) disable iff (!rst_n) request != '0 |-> grant != '0)
  else $error("requests %b without a grant", request);

  // A requester that keeps asking wins within N grants
  for (genvar i = 0; i < N; i++) begin : g_fair
    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) waits[i] < COUNT_W'(N))
    else $error("requester %0d lost %0d grants in a row", i, waits[i]);
  end

endmodule

bind bhr_rr_arb bhr_rr_arb_sva #(
    .N(N)
) u_rr_arb_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .grant  (grant)
);
`endif
