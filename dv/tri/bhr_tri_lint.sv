// Lint harness of the triangle tester
module bhr_tri_lint
  import bhr_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          tri_valid,
    input  tri_in_t       tri_data,
    output logic          tri_credit,
    input  logic          world_valid,
    input  ray_setup_wr_t world_data,
    input  logic          inst_valid,
    input  ray_setup_wr_t inst_data,
    input  fp32_t         closest_t    [NUM_SLOTS],
    output logic          result_valid,
    output tri_res_t      result_data,
    input  logic          hold,
    output logic          perf_tri_test
);

  bhr_credit_if #(.T(tri_in_t)) tri_in ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) world_ray_wr ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) inst_ray_wr ();
  bhr_pipe_if #(.T(tri_res_t)) result ();
  bhr_evt_if evt ();

  assign tri_in.valid       = tri_valid;
  assign tri_in.data        = tri_data;
  assign tri_credit         = tri_in.credit;
  assign world_ray_wr.valid = world_valid;
  assign world_ray_wr.data  = world_data;
  assign inst_ray_wr.valid  = inst_valid;
  assign inst_ray_wr.data   = inst_data;
  assign result_valid       = result.valid;
  assign result_data        = result.data;
  assign perf_tri_test      = evt.perf_tri_test;

  bhr_tri u_tri (
      .clk         (clk),
      .rst_n       (rst_n),
      .tri_in      (tri_in),
      .world_ray_wr(world_ray_wr),
      .inst_ray_wr (inst_ray_wr),
      .closest_t   (closest_t),
      .result      (result),
      .hold        (hold),
      .evt         (evt)
  );

endmodule
