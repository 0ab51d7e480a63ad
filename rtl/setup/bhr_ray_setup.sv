// Ray setup pipeline
module bhr_ray_setup
  import bhr_pkg::*;
#(
    localparam int LATENCY = 1 + FP_RCP_LAT + 1 + FP_MUL_LAT
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic          [SLOT_W-1:0] in_slot,
    input  vec3_t                      in_org,
    input  vec3_t                      in_dir,
    input  fp32_t                      in_tmin,
    input  logic          [       7:0] in_ray_flags,
    input  logic          [      31:0] in_inst_id,
    input  logic          [       7:0] in_inst_flags,
    output logic                       out_valid,
    output ray_setup_wr_t              out_data
);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    vec3_t             org;
    fp32_t             tmin;
    logic [7:0]        ray_flags;
    logic [31:0]       inst_id;
    logic [7:0]        inst_flags;
  } ray_req_t;

  typedef struct packed {
    ray_req_t   req;
    logic [2:0] dir_zero;
    axis_e      kx;
    axis_e      ky;
    axis_e      kz;
    fp32_t      dir_kx;
    fp32_t      dir_ky;
  } ray_ctl_t;

  typedef struct packed {
    ray_ctl_t   ctl;
    vec3_t      rcp;
    logic [2:0] rcp_overflow;
    fp32_t      rz;
  } ray_rcp_t;

  function automatic axis_e next_axis(axis_e axis);
    case (axis)
      AXIS_X:  return AXIS_Y;
      AXIS_Y:  return AXIS_Z;
      default: return AXIS_X;
    endcase
  endfunction

  function automatic fp32_t pick_axis(vec3_t value, axis_e axis);
    case (axis)
      AXIS_X:  return value.x;
      AXIS_Y:  return value.y;
      default: return value.z;
    endcase
  endfunction

  // Register the request

  logic     in_q_valid;
  ray_req_t in_q;
  vec3_t    in_q_dir;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_q_valid <= 1'b0;
    end else begin
      in_q_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      in_q_dir        <= in_dir;
      in_q.slot       <= in_slot;
      in_q.org        <= in_org;
      in_q.tmin       <= in_tmin;
      in_q.ray_flags  <= in_ray_flags;
      in_q.inst_id    <= in_inst_id;
      in_q.inst_flags <= in_inst_flags;
    end
  end

  // Pick the dominant axis and the shear axes

  logic     [FP_W-2:0] mag_x;
  logic     [FP_W-2:0] mag_y;
  logic     [FP_W-2:0] mag_z;
  axis_e               kz;
  axis_e               kx;
  axis_e               ky;
  fp32_t               dir_kz;
  ray_ctl_t            ctl;

  assign mag_x = in_q_dir.x[FP_W-2:0];
  assign mag_y = in_q_dir.y[FP_W-2:0];
  assign mag_z = in_q_dir.z[FP_W-2:0];

  always_comb begin
    if (mag_z > ((mag_y > mag_x) ? mag_y : mag_x)) begin
      kz = AXIS_Z;
    end else if (mag_y > mag_x) begin
      kz = AXIS_Y;
    end else begin
      kz = AXIS_X;
    end

    // Swap the shear axes of a negative dominant component to keep the winding
    case (kz)
      AXIS_X:  dir_kz = in_q_dir.x;
      AXIS_Y:  dir_kz = in_q_dir.y;
      default: dir_kz = in_q_dir.z;
    endcase
    kx = next_axis(kz);
    ky = next_axis(kx);
    if (dir_kz[FP_W-1]) begin
      {kx, ky} = {ky, kx};
    end

    ctl.req      = in_q;
    ctl.kx       = kx;
    ctl.ky       = ky;
    ctl.kz       = kz;
    ctl.dir_kx   = pick_axis(in_q_dir, kx);
    ctl.dir_ky   = pick_axis(in_q_dir, ky);
    ctl.dir_zero = {fp_is_zero(in_q_dir.z), fp_is_zero(in_q_dir.y), fp_is_zero(in_q_dir.x)};
  end

  // Take the reciprocal of every direction component

  vec3_t       rcp;
  logic  [2:0] rcp_overflow_raw;

  bhr_fp_rcp u_rcp_x (
      .clk     (clk),
      .a       (in_q_dir.x),
      .y       (rcp.x),
      .overflow(rcp_overflow_raw[0])
  );

  bhr_fp_rcp u_rcp_y (
      .clk     (clk),
      .a       (in_q_dir.y),
      .y       (rcp.y),
      .overflow(rcp_overflow_raw[1])
  );

  bhr_fp_rcp u_rcp_z (
      .clk     (clk),
      .a       (in_q_dir.z),
      .y       (rcp.z),
      .overflow(rcp_overflow_raw[2])
  );

  logic     rcp_valid;
  ray_ctl_t rcp_ctl;

  bhr_pipe #(
      .T     (ray_ctl_t),
      .STAGES(FP_RCP_LAT)
  ) u_rcp_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_q_valid),
      .in_data  (ctl),
      .out_valid(rcp_valid),
      .out_data (rcp_ctl)
  );

  // Select the reciprocal of the dominant axis

  logic     sel_valid;
  ray_rcp_t sel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else begin
      sel_valid <= rcp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rcp_valid) begin
      sel.ctl          <= rcp_ctl;
      sel.rcp          <= rcp;
      sel.rcp_overflow <= rcp_overflow_raw & ~rcp_ctl.dir_zero;
      sel.rz           <= pick_axis(rcp, rcp_ctl.kz);
    end
  end

  // Scale the shear components

  fp32_t shear_x;
  fp32_t shear_y;

  bhr_fp_mul u_shear_x (
      .clk(clk),
      .a  (sel.ctl.dir_kx),
      .b  (sel.rz),
      .y  (shear_x)
  );

  bhr_fp_mul u_shear_y (
      .clk(clk),
      .a  (sel.ctl.dir_ky),
      .b  (sel.rz),
      .y  (shear_y)
  );

  logic     mul_valid;
  ray_rcp_t mul_ray;

  bhr_pipe #(
      .T     (ray_rcp_t),
      .STAGES(FP_MUL_LAT)
  ) u_mul_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sel_valid),
      .in_data  (sel),
      .out_valid(mul_valid),
      .out_data (mul_ray)
  );

  // Pack the box and triangle rays

  assign out_valid = mul_valid;

  always_comb begin
    out_data                      = '0;
    out_data.slot                 = mul_ray.ctl.req.slot;
    out_data.box_ray.org          = mul_ray.ctl.req.org;
    out_data.box_ray.tmin         = mul_ray.ctl.req.tmin;
    out_data.box_ray.rcp          = mul_ray.rcp;
    out_data.box_ray.rcp_overflow = mul_ray.rcp_overflow;
    out_data.tri_ray.org          = mul_ray.ctl.req.org;
    out_data.tri_ray.tmin         = mul_ray.ctl.req.tmin;
    out_data.tri_ray.kx           = mul_ray.ctl.kx;
    out_data.tri_ray.ky           = mul_ray.ctl.ky;
    out_data.tri_ray.kz           = mul_ray.ctl.kz;
    out_data.tri_ray.shear_x      = shear_x;
    out_data.tri_ray.shear_y      = shear_y;
    out_data.tri_ray.shear_z      = mul_ray.rz;
    out_data.tri_ray.ray_flags    = mul_ray.ctl.req.ray_flags;
    out_data.tri_ray.inst_id      = mul_ray.ctl.req.inst_id;
    out_data.tri_ray.inst_flags   = mul_ray.ctl.req.inst_flags;
  end

endmodule
