// Box tester dequantization and slab distances
module bhr_box_slab
  import bhr_pkg::*;
  import bhr_box_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       scale_valid,
    input  node_fields_t               scale_node,
    input  logic          [SLOT_W-1:0] scale_slot,
    input  logic                       scale_level,
    input  box_ray_t                   scale_ray,
    output logic                       span_valid,
    output to_span_full_t              span_fwd,
    output plane_set_t                 slab_t,
    output fp32_t         [       2:0] slab_limit_t
);

  typedef struct packed {
    node_meta_t meta;
    ray_slab_t  ray;
    vec3_t      rcp_op;
  } to_slab_t;

  // Scale a plane by bit manipulation. An 8-bit integer times a normal power of two is never
  // rounded, so the multiply reduces to an exponent add and only its overflow is left, which
  // rounds down to the largest finite value for a lower plane and up to infinity for an upper one.
  function automatic fp32_t scale_plane(logic [7:0] q, logic signed [7:0] exp, logic up);
    logic signed [9:0] scale;
    logic signed [9:0] biased;
    logic [2:0] lead;
    logic [7:0] rest;
    if (exp < -8'sd126) begin
      scale = -10'sd126;
    end else begin
      scale = 10'(exp);
    end
    lead = '0;
    for (int bit_index = 1; bit_index < 8; bit_index++) begin
      if (q[bit_index]) begin
        lead = 3'(bit_index);
      end
    end
    rest   = q << (4'd8 - {1'b0, lead});
    biased = scale + 10'sd127 + 10'(lead);
    if (q == '0) begin
      return FP_POS_ZERO;
    end
    if (biased >= 10'sd255) begin
      return up ? FP_POS_INF : FP_MAX;
    end
    return {1'b0, biased[7:0], rest, 15'd0};
  endfunction

  function automatic fp32_t slab_factor(fp32_t rcp, logic overflow);
    return overflow ? {rcp[FP_W-1], FP_MAX[FP_W-2:0]} : rcp;
  endfunction

  function automatic fp32_t pick_axis(vec3_t value, int axis);
    case (axis)
      0:       return value.x;
      1:       return value.y;
      default: return value.z;
    endcase
  endfunction

  function automatic logic fp_is_finite(fp32_t a);
    return !fp_is_inf(a) && !fp_is_nan(a);
  endfunction

  // Stage 1: scale the quantized planes

  logic       plane_valid;
  plane_set_t plane_scaled;
  vec3_t      plane_ray_org;
  to_slab_t   plane_fwd;

  // Give each child its own copy of the node origin, so that one register drives two adders instead
  // of eight. The copies are kept because synthesis would otherwise join them.
  (* keep *)
  vec3_t      plane_org     [CHILDREN];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plane_valid <= 1'b0;
    end else begin
      plane_valid <= scale_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid) begin
      for (int c = 0; c < CHILDREN; c++) begin
        plane_scaled[c][0][0] <= scale_plane(scale_node.planes[c].lo_x, scale_node.exp_x, 1'b0);
        plane_scaled[c][0][1] <= scale_plane(scale_node.planes[c].hi_x, scale_node.exp_x, 1'b1);
        plane_scaled[c][1][0] <= scale_plane(scale_node.planes[c].lo_y, scale_node.exp_y, 1'b0);
        plane_scaled[c][1][1] <= scale_plane(scale_node.planes[c].hi_y, scale_node.exp_y, 1'b1);
        plane_scaled[c][2][0] <= scale_plane(scale_node.planes[c].lo_z, scale_node.exp_z, 1'b0);
        plane_scaled[c][2][1] <= scale_plane(scale_node.planes[c].hi_z, scale_node.exp_z, 1'b1);
        plane_fwd.meta.live[c] <= scale_node.child[c].kind inside {CHILD_BOX, CHILD_TRI,
                                                                  CHILD_INST, CHILD_PROC,
                                                                  CHILD_MINST, CHILD_QTRI};
      end
      for (int c = 0; c < CHILDREN; c++) begin
        plane_org[c] <= scale_node.org;
      end
      plane_ray_org <= scale_ray.org;
      plane_fwd.meta.slot <= scale_slot;
      plane_fwd.meta.level <= scale_level;
      plane_fwd.meta.child <= scale_node.child;
      plane_fwd.ray.overflow <= scale_ray.rcp_overflow;
      plane_fwd.ray.rcp_sign <= {
        scale_ray.rcp.z[FP_W-1], scale_ray.rcp.y[FP_W-1], scale_ray.rcp.x[FP_W-1]
      };
      plane_fwd.ray.rcp_denormal <= {
        fp_is_denormal(scale_ray.rcp.z),
        fp_is_denormal(scale_ray.rcp.y),
        fp_is_denormal(scale_ray.rcp.x)
      };
      plane_fwd.ray.tmin <= scale_ray.tmin;
      plane_fwd.rcp_op.x <= slab_factor(scale_ray.rcp.x, scale_ray.rcp_overflow[0]);
      plane_fwd.rcp_op.y <= slab_factor(scale_ray.rcp.y, scale_ray.rcp_overflow[1]);
      plane_fwd.rcp_op.z <= slab_factor(scale_ray.rcp.z, scale_ray.rcp_overflow[2]);
    end
  end

  // Stage 2: place the planes, rounding outward

  plane_set_t plane;

  for (genvar c = 0; c < CHILDREN; c++) begin : g_place_child
    for (genvar a = 0; a < 3; a++) begin : g_place_axis
      bhr_fp_add u_lo (
          .clk(clk),
          .a  (pick_axis(plane_org[c], a)),
          .b  (plane_scaled[c][a][0]),
          .rm (RM_RDN),
          .y  (plane[c][a][0])
      );

      bhr_fp_add u_hi (
          .clk(clk),
          .a  (pick_axis(plane_org[c], a)),
          .b  (plane_scaled[c][a][1]),
          .rm (RM_RUP),
          .y  (plane[c][a][1])
      );
    end
  end

  typedef struct packed {
    to_slab_t fwd;
    vec3_t    ray_org;
  } to_diff_t;

  logic     late_valid;
  to_diff_t diff_in;
  to_diff_t late_fwd;

  assign diff_in.fwd     = plane_fwd;
  assign diff_in.ray_org = plane_ray_org;

  bhr_pipe #(
      .T     (to_diff_t),
      .STAGES(FP_ADD_LAT - 1)
  ) u_diff_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (plane_valid),
      .in_data  (diff_in),
      .out_valid(late_valid),
      .out_data (late_fwd)
  );

  logic           diff_valid;
  to_slab_t       diff_fwd;
  logic     [2:0] diff_org_finite;

  // Hand each child its own copy of the negated ray origin, so that one register drives two
  // subtractors instead of eight. The copies are kept because synthesis would otherwise join them.
  (* keep *)
  vec3_t          diff_neg_org    [CHILDREN];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid <= 1'b0;
    end else begin
      diff_valid <= late_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (late_valid) begin
      diff_fwd <= late_fwd.fwd;
      for (int a = 0; a < 3; a++) begin
        diff_org_finite[a] <= fp_is_finite(pick_axis(late_fwd.ray_org, a));
      end
      for (int c = 0; c < CHILDREN; c++) begin
        diff_neg_org[c].x <= fp_neg(late_fwd.ray_org.x);
        diff_neg_org[c].y <= fp_neg(late_fwd.ray_org.y);
        diff_neg_org[c].z <= fp_neg(late_fwd.ray_org.z);
      end
    end
  end

  // Stage 5: subtract the ray origin, noting which planes are finite

  plane_set_t   diff;
  plane_flags_t diff_plane_finite;

  always_comb begin
    for (int a = 0; a < 3; a++) begin
      for (int c = 0; c < CHILDREN; c++) begin
        for (int s = 0; s < 2; s++) begin
          diff_plane_finite[c][a][s] = fp_is_finite(plane[c][a][s]);
        end
      end
    end
  end

  for (genvar c = 0; c < CHILDREN; c++) begin : g_diff_child
    for (genvar a = 0; a < 3; a++) begin : g_diff_axis
      for (genvar s = 0; s < 2; s++) begin : g_diff_side
        bhr_fp_add u_sub (
            .clk(clk),
            .a  (plane[c][a][s]),
            .b  (pick_axis(diff_neg_org[c], a)),
            .rm (RM_RNE),
            .y  (diff[c][a][s])
        );
      end
    end
  end

  typedef struct packed {
    to_slab_t     fwd;
    plane_flags_t plane_finite;
    logic [2:0]   org_finite;
  } to_slab_full_t;

  logic          slab_valid;
  to_slab_full_t slab_in;
  to_slab_full_t slab_full;
  to_slab_t      slab_fwd;

  assign slab_in.fwd          = diff_fwd;
  assign slab_in.plane_finite = diff_plane_finite;
  assign slab_in.org_finite   = diff_org_finite;
  assign slab_fwd             = slab_full.fwd;

  bhr_pipe #(
      .T     (to_slab_full_t),
      .STAGES(FP_ADD_LAT)
  ) u_slab_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (diff_valid),
      .in_data  (slab_in),
      .out_valid(slab_valid),
      .out_data (slab_full)
  );

  // Stage 8: scale by the reciprocal, or by the largest finite value on an overflowed axis

  plane_flags_t       slab_inf_nan;
  plane_flags_t       slab_inf_sign;
  plane_flags_t       slab_far;
  plane_flags_t       slab_diff_finite;
  plane_flags_t       slab_diff_sign;
  logic         [2:0] slab_factor_finite;

  // Keep what the product with the infinite reciprocal needs: a zero or NaN difference and the sign.
  // A difference that overflowed from finite operands marks a far plane, and its product is taken
  // from the largest finite difference of its sign, the per-axis product below.
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      slab_factor_finite[a] = fp_is_finite(pick_axis(slab_fwd.rcp_op, a));
      for (int c = 0; c < CHILDREN; c++) begin
        for (int s = 0; s < 2; s++) begin
          slab_inf_nan[c][a][s] = fp_is_nan(diff[c][a][s]) || fp_is_zero(diff[c][a][s]);
          slab_inf_sign[c][a][s] = diff[c][a][s][FP_W-1] ^ slab_fwd.ray.rcp_sign[a];
          slab_far[c][a][s] = fp_is_inf(diff[c][a][s]) && slab_full.plane_finite[c][a][s] &&
              slab_full.org_finite[a];
          slab_diff_finite[c][a][s] = fp_is_finite(diff[c][a][s]);
          slab_diff_sign[c][a][s] = diff[c][a][s][FP_W-1];
        end
      end
    end
  end

  for (genvar c = 0; c < CHILDREN; c++) begin : g_slab_child
    for (genvar a = 0; a < 3; a++) begin : g_slab_axis
      for (genvar s = 0; s < 2; s++) begin : g_slab_side
        bhr_fp_mul u_mul (
            .clk(clk),
            .a  (diff[c][a][s]),
            .b  (pick_axis(slab_fwd.rcp_op, a)),
            .y  (slab_t[c][a][s])
        );
      end
    end
  end

  for (genvar a = 0; a < 3; a++) begin : g_limit_axis
    bhr_fp_mul u_limit (
        .clk(clk),
        .a  (FP_MAX),
        .b  (pick_axis(slab_fwd.rcp_op, a)),
        .y  (slab_limit_t[a])
    );
  end

  // Hand the flags on beside the products

  to_span_full_t span_in;

  assign span_in.fwd.meta      = slab_fwd.meta;
  assign span_in.fwd.ray       = slab_fwd.ray;
  assign span_in.inf_nan       = slab_inf_nan;
  assign span_in.inf_sign      = slab_inf_sign;
  assign span_in.far_plane     = slab_far;
  assign span_in.diff_finite   = slab_diff_finite;
  assign span_in.diff_sign     = slab_diff_sign;
  assign span_in.factor_finite = slab_factor_finite;

  bhr_pipe #(
      .T     (to_span_full_t),
      .STAGES(FP_MUL_LAT)
  ) u_span_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slab_valid),
      .in_data  (span_in),
      .out_valid(span_valid),
      .out_data (span_fwd)
  );

endmodule
