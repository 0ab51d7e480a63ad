// Lint harness of the instance transformer
module bhr_inst_lint
  import bhr_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          inst_valid,
    input  inst_in_t      inst_data,
    output logic          inst_credit,
    input  logic          world_valid,
    input  world_ray_wr_t world_data,
    output logic          ray_valid,
    output ray_setup_wr_t ray_data,
    output logic          result_valid,
    output inst_res_t     result_data
);

  bhr_credit_if #(.T(inst_in_t)) inst_in ();
  bhr_pipe_if #(.T(world_ray_wr_t)) world_ray_wr ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) ray_wr ();
  bhr_pipe_if #(.T(inst_res_t)) result ();

  assign inst_in.valid      = inst_valid;
  assign inst_in.data       = inst_data;
  assign inst_credit        = inst_in.credit;
  assign world_ray_wr.valid = world_valid;
  assign world_ray_wr.data  = world_data;
  assign ray_valid          = ray_wr.valid;
  assign ray_data           = ray_wr.data;
  assign result_valid       = result.valid;
  assign result_data        = result.data;

  bhr_inst u_inst (
      .clk        (clk),
      .rst_n      (rst_n),
      .inst_in    (inst_in),
      .world_ray  (world_ray_wr),
      .inst_ray_wr(ray_wr),
      .result     (result)
  );

endmodule
