// World and instance ray setups of the tester testbenches
module bhr_ray_setup_pair
  import bhr_pkg::*;
  import bhr_ray_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Index 0 feeds the world rays, 1 the instance rays
    input logic    valid[2],
    input ray_in_t ray  [2],

    bhr_pipe_if world_ray_wr,
    bhr_pipe_if inst_ray_wr
);

  bhr_ray_setup u_world_setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (valid[0]),
      .in_slot      (ray[0].slot),
      .in_org       (ray[0].org),
      .in_dir       (ray[0].dir),
      .in_tmin      (ray[0].tmin),
      .in_ray_flags (ray[0].ray_flags),
      .in_inst_id   (ray[0].inst_id),
      .in_inst_flags(ray[0].inst_flags),
      .out_valid    (world_ray_wr.valid),
      .out_data     (world_ray_wr.data)
  );

  bhr_ray_setup u_inst_setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (valid[1]),
      .in_slot      (ray[1].slot),
      .in_org       (ray[1].org),
      .in_dir       (ray[1].dir),
      .in_tmin      (ray[1].tmin),
      .in_ray_flags (ray[1].ray_flags),
      .in_inst_id   (ray[1].inst_id),
      .in_inst_flags(ray[1].inst_flags),
      .out_valid    (inst_ray_wr.valid),
      .out_data     (inst_ray_wr.data)
  );

endmodule
