// Intake and key generator cover points
module bhr_key_cover
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        ray_valid,
    input logic                        ray_ready,
    input ray_t                        ray,
    input logic                        keyed_valid,
    input logic                        keyed_ready,
    input logic                        invalid_valid,
    input logic                        invalid_ready,
    input logic     [NUM_CTX-1:0]      epoch,
    input ctx_cfg_t [NUM_CTX-1:0][1:0] bank
);

  // Classify the ray offered at the intake as the checks of the specification do
  logic       accept;
  logic       any_nan;
  logic       reversed;
  logic       zero_dir;
  logic       valid_ray;
  logic [2:0] negative_zero;
  logic [2:0] denormal;

  assign accept = ray_valid && ray_ready;
  assign any_nan = fp_is_nan(
      ray.org.x
  ) || fp_is_nan(
      ray.org.y
  ) || fp_is_nan(
      ray.org.z
  ) || fp_is_nan(
      ray.dir.x
  ) || fp_is_nan(
      ray.dir.y
  ) || fp_is_nan(
      ray.dir.z
  ) || fp_is_nan(
      ray.tmin
  ) || fp_is_nan(
      ray.tmax
  );
  assign reversed = fp_lt(ray.tmax, ray.tmin);
  assign zero_dir = fp_is_zero(ray.dir.x) && fp_is_zero(ray.dir.y) && fp_is_zero(ray.dir.z);
  assign valid_ray = !any_nan && !reversed && !zero_dir;
  assign negative_zero = {
    ray.dir.z == FP_NEG_ZERO, ray.dir.y == FP_NEG_ZERO, ray.dir.x == FP_NEG_ZERO
  };
  assign denormal = {
    fp_is_denormal(ray.dir.z), fp_is_denormal(ray.dir.y), fp_is_denormal(ray.dir.x)
  };

  key_nan :
  cover property (@(posedge clk) disable iff (!rst_n) accept && any_nan);

  key_reversed :
  cover property (@(posedge clk) disable iff (!rst_n) accept && !any_nan && reversed);

  key_zero_dir :
  cover property (@(posedge clk) disable iff (!rst_n) accept && !any_nan && !reversed && zero_dir);

  key_negative_zero :
  cover property (@(posedge clk) disable iff (!rst_n) accept && valid_ray && negative_zero != '0);

  key_denormal :
  cover property (@(posedge clk) disable iff (!rst_n) accept && valid_ray && denormal != '0);

  key_bypass :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && valid_ray && bank[ray.ctx][epoch[ray.ctx]].bypass);

  key_time_nan :
  cover property (@(posedge clk) disable iff (!rst_n) accept && fp_is_nan(
      ray.ray_time
  ) && !any_nan && !reversed && !zero_dir);

  key_time_outside :
  cover property (@(posedge clk) disable iff (!rst_n) accept && valid_ray && !fp_is_nan(
      ray.ray_time
  ) && (ray.ray_time[31] || fp_lt(
      FP_ONE, ray.ray_time
  )));

  key_keyed_stall :
  cover property (@(posedge clk) disable iff (!rst_n) keyed_valid && !keyed_ready);

  key_invalid_stall :
  cover property (@(posedge clk) disable iff (!rst_n) invalid_valid && !invalid_ready);

endmodule

bind bhr_key bhr_key_cover u_key_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .ray_valid    (ray_in.valid),
    .ray_ready    (ray_in.ready),
    .ray          (ray_in.data),
    .keyed_valid  (keyed_out.valid),
    .keyed_ready  (keyed_out.ready),
    .invalid_valid(invalid_out.valid),
    .invalid_ready(invalid_out.ready),
    .epoch        (cfg.epoch),
    .bank         (cfg.bank)
);
