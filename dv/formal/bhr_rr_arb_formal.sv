// Round-robin arbiter proof harness
module bhr_rr_arb_formal #(
    parameter  int N       = 4,
    localparam int COUNT_W = $clog2(N + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance
);

  logic [N-1:0] grant;
  logic [N-1:0][COUNT_W-1:0] waits;

  // Proofs start from the declared value, which Yosys honours
  // verilator lint_off PROCASSINIT
  logic started = 1'b0;
  // verilator lint_on PROCASSINIT

  bhr_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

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

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // One grant, to a requester, whenever one asks
  a_onehot :
  assert property (@(posedge clk) !rst_n || (grant & (grant - 1'b1)) == '0);

  a_requested :
  assert property (@(posedge clk) !rst_n || (grant & ~request) == '0);

  a_work :
  assert property (@(posedge clk) !rst_n || request == '0 || grant != '0);

  // A requester that keeps asking wins within N grants
  for (genvar i = 0; i < N; i++) begin : g_fair
    a_fair :
    assert property (@(posedge clk) !rst_n || waits[i] < COUNT_W'(N));
  end

  // Reach the last grant that a requester may lose
  c_longest_wait :
  cover property (@(posedge clk) rst_n && waits[0] == COUNT_W'(N - 1));

endmodule
