// Ray setup checker
`ifndef SYNTHESIS
module bhr_ray_setup_chk #(
    parameter int LATENCY = 1
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
);

  localparam int AGE_W = $clog2(LATENCY + 1);

  // Count cycles since reset, so that the latency check never looks back into reset
  logic [  AGE_W-1:0] age;
  logic [LATENCY-1:0] history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (age != AGE_W'(LATENCY)) begin
      age <= age + 1'b1;
    end
  end

  // Delay the request valid by the latency
  always_ff @(posedge clk) begin
    history <= {history[LATENCY-2:0], in_valid};
  end

  a_known_valids :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_valid}))
  else $error("unknown valid");

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      age == AGE_W'(LATENCY) |-> out_valid == history[LATENCY-1])
  else $error("output valid does not follow the input after %0d cycles", LATENCY);

  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) age != AGE_W'(LATENCY) |-> !out_valid)
  else $error("output valid before any request could arrive");

endmodule

bind bhr_ray_setup bhr_ray_setup_chk #(
    .LATENCY(LATENCY)
) u_ray_setup_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid)
);
`endif
