// Skid buffer checker
`ifndef SYNTHESIS
module bhr_skid_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid
);

  logic stalled;

  assign stalled = out_valid && !out_ready;

  // Registered ready
  a_ready_from_skid :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == !skid_valid)
  else $error("in_ready does not follow the skid entry");

  a_skid_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid)
  else $error("skid entry held while the output is empty");

  // Output handshake
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> out_valid)
  else $error("output valid dropped while stalled");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(out_data))
  else $error("output data changed while stalled");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid}))
  else $error("unknown control output");

endmodule

bind bhr_skid bhr_skid_chk #(
    .WIDTH($bits(T))
) u_skid_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .skid_valid(skid_valid)
);
`endif
