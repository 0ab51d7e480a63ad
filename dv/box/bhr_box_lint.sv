// Lint harness of the box tester
module bhr_box_lint
  import bhr_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          node_valid,
    input  box_in_t       node_data,
    output logic          node_credit,
    input  logic          world_valid,
    input  ray_setup_wr_t world_data,
    input  logic          inst_valid,
    input  ray_setup_wr_t inst_data,
    input  fp32_t         closest_t    [NUM_SLOTS],
    output logic          result_valid,
    output box_res_t      result_data,
    output logic          perf_box_node
);

  bhr_credit_if #(.T(box_in_t)) node_in ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) world_ray_wr ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) inst_ray_wr ();
  bhr_pipe_if #(.T(box_res_t)) result ();
  bhr_evt_if evt ();

  assign node_in.valid      = node_valid;
  assign node_in.data       = node_data;
  assign node_credit        = node_in.credit;
  assign world_ray_wr.valid = world_valid;
  assign world_ray_wr.data  = world_data;
  assign inst_ray_wr.valid  = inst_valid;
  assign inst_ray_wr.data   = inst_data;
  assign result_valid       = result.valid;
  assign result_data        = result.data;
  assign perf_box_node      = evt.perf_box_node;

  bhr_box u_box (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_in     (node_in),
      .world_ray_wr(world_ray_wr),
      .inst_ray_wr (inst_ray_wr),
      .closest_t   (closest_t),
      .result      (result),
      .evt         (evt)
  );

endmodule
