// Triangle tester
module bhr_tri
  import bhr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          bhr_credit_if.dst     tri_in,
          bhr_pipe_if.dst       world_ray_wr,
          bhr_pipe_if.dst       inst_ray_wr,
    input fp32_t                closest_t   [NUM_SLOTS],
          bhr_pipe_if.src       result,
    input logic                 hold,
          bhr_evt_if.tri_tester evt
);

  localparam int TESTER_QUEUE_DEPTH = 16;

  localparam int LATENCY = TRI_LAT;
  localparam int DECODE_LAT = 2 + FP_ADD_LAT;

  // The depth numerator runs beside the determinant and its reciprocal and waits for them
  localparam int DEPTH_WAIT = FP_RCP_LAT - FP_MUL_LAT;

  localparam int TRI_RAY_W = $bits(tri_ray_t);
  localparam int QUEUE_COUNT_W = $clog2(TESTER_QUEUE_DEPTH + 1);

  typedef fp32_t [2:0] tri3_t;

  // The queue keeps only the fields that the tester reads. The reserved bits and the other flags of
  // the record would fill four register file macros whose outputs nothing reads, which synthesis
  // removes and the equivalence checker then cannot pair.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              level;
    logic              opaque;
    logic [31:0]       prim_id;
    vec3_t             v2;
    vec3_t             v1;
    vec3_t             v0;
  } queue_entry_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [31:0]       prim_id;
    logic [31:0]       inst_id;
    fp32_t             tmin;
    logic              opaque;
    logic              cull_back;
    logic              cull_front;
    logic              flip;
  } tri_meta_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [31:0]       prim_id;
    logic [31:0]       inst_id;
    fp32_t             tmin;
    logic              opaque;
    logic              front;
    logic              reject;
  } hit_meta_t;

  function automatic fp32_t pick_axis(vec3_t value, axis_e axis);
    case (axis)
      AXIS_X:  return value.x;
      AXIS_Y:  return value.y;
      default: return value.z;
    endcase
  endfunction

  function automatic logic below_zero(fp32_t value);
    return fp_lt(value, FP_POS_ZERO) && !fp_is_nan(value);
  endfunction

  function automatic logic above_zero(fp32_t value);
    return fp_lt(FP_POS_ZERO, value) && !fp_is_nan(value);
  endfunction

  // Input queue

  logic                             in_valid;
  queue_entry_t                     in_data;
  logic                             queue_ready;
  logic                             queue_valid;
  queue_entry_t                     queue_data;
  logic         [QUEUE_COUNT_W-1:0] queue_count;
  logic         [QUEUE_COUNT_W-1:0] queue_free;
  logic                             pop;
  vec3_t        [              2:0] decoded_vertex;

  // Pick and dequantize the triangle, keeping only the fields that the tester reads
  bhr_tri_decode u_decode (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (tri_in.valid),
      .in_data    (tri_in.data),
      .out_valid  (in_valid),
      .out_slot   (in_data.slot),
      .out_level  (in_data.level),
      .out_opaque (in_data.opaque),
      .out_prim_id(in_data.prim_id),
      .out_vertex (decoded_vertex)
  );

  assign in_data.v0 = decoded_vertex[0];
  assign in_data.v1 = decoded_vertex[1];
  assign in_data.v2 = decoded_vertex[2];

  bhr_fifo #(
      .T    (queue_entry_t),
      .DEPTH(TESTER_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (queue_ready),
      .in_data  (in_data),
      .out_valid(queue_valid),
      .out_ready(!hold),
      .out_data (queue_data),
      .count    (queue_count),
      .free     (queue_free)
  );

  // Take one triangle a cycle and return its credit. The hit unit's hold skips one pop, which leaves
  // it a cycle without a result.
  assign pop = queue_valid && !hold;
  assign tri_in.credit = pop;
  assign evt.perf_tri_test = pop;

  // Ray RAMs, world and instance

  logic                     world_we;
  logic                     inst_we;
  logic     [   SLOT_W-1:0] world_waddr;
  logic     [   SLOT_W-1:0] inst_waddr;
  tri_ray_t                 world_wdata;
  tri_ray_t                 inst_wdata;
  logic                     world_re;
  logic                     inst_re;
  logic     [TRI_RAY_W-1:0] world_rdata;
  logic     [TRI_RAY_W-1:0] inst_rdata;

  // Gate the RAM enables with the reset, because the enables must be known from the first edge
  assign world_we    = world_ray_wr.valid && rst_n;
  assign world_waddr = world_ray_wr.data.slot;
  assign world_wdata = world_ray_wr.data.tri_ray;
  assign inst_we     = inst_ray_wr.valid && rst_n;
  assign inst_waddr  = inst_ray_wr.data.slot;
  assign inst_wdata  = inst_ray_wr.data.tri_ray;
  assign world_re    = pop && rst_n && !queue_data.level;
  assign inst_re     = pop && rst_n && queue_data.level;

  bhr_ram_1r1w #(
      .WIDTH(TRI_RAY_W),
      .DEPTH(NUM_SLOTS)
  ) u_world_rays (
      .clk  (clk),
      .re   (world_re),
      .raddr(queue_data.slot),
      .rdata(world_rdata),
      .we   (world_we),
      .waddr(world_waddr),
      .wdata(world_wdata)
  );

  bhr_ram_1r1w #(
      .WIDTH(TRI_RAY_W),
      .DEPTH(NUM_SLOTS)
  ) u_inst_rays (
      .clk  (clk),
      .re   (inst_re),
      .raddr(queue_data.slot),
      .rdata(inst_rdata),
      .we   (inst_we),
      .waddr(inst_waddr),
      .wdata(inst_wdata)
  );

  // Stage 1: permute the vertices and origin into the ray's axes

  logic                  read_valid;
  logic     [SLOT_W-1:0] read_slot;
  logic                  read_level;
  vec3_t    [       2:0] read_vertex;
  logic     [      31:0] read_prim_id;
  logic                  read_opaque_flag;
  tri_ray_t              read_ray;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      read_slot        <= queue_data.slot;
      read_level       <= queue_data.level;
      read_vertex[0]   <= queue_data.v0;
      read_vertex[1]   <= queue_data.v1;
      read_vertex[2]   <= queue_data.v2;
      read_prim_id     <= queue_data.prim_id;
      read_opaque_flag <= queue_data.opaque;
    end
  end

  assign read_ray = read_level ? tri_ray_t'(inst_rdata) : tri_ray_t'(world_rdata);

  logic            perm_valid;
  tri_meta_t       perm_meta;
  tri3_t     [2:0] perm_vertex;
  tri3_t           perm_org;
  tri3_t           perm_shear;
  logic            cull_disable;

  assign cull_disable = read_ray.inst_flags[INST_FLAG_CULL_DISABLE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perm_valid <= 1'b0;
    end else begin
      perm_valid <= read_valid;
    end
  end

  // Resolve the opacity and the cull mode from the ray and instance flags
  always_ff @(posedge clk) begin
    if (read_valid) begin
      for (int v = 0; v < 3; v++) begin
        perm_vertex[v][0] <= pick_axis(read_vertex[v], read_ray.kx);
        perm_vertex[v][1] <= pick_axis(read_vertex[v], read_ray.ky);
        perm_vertex[v][2] <= pick_axis(read_vertex[v], read_ray.kz);
      end
      perm_org[0]          <= pick_axis(read_ray.org, read_ray.kx);
      perm_org[1]          <= pick_axis(read_ray.org, read_ray.ky);
      perm_org[2]          <= pick_axis(read_ray.org, read_ray.kz);
      perm_shear[0]        <= read_ray.shear_x;
      perm_shear[1]        <= read_ray.shear_y;
      perm_shear[2]        <= read_ray.shear_z;
      perm_meta.slot       <= read_slot;
      perm_meta.prim_id    <= read_prim_id;
      perm_meta.inst_id    <= read_ray.inst_id;
      perm_meta.tmin       <= read_ray.tmin;
      perm_meta.cull_back  <= read_ray.ray_flags[RAY_FLAG_CULL_BACK] && !cull_disable;
      perm_meta.cull_front <= read_ray.ray_flags[RAY_FLAG_CULL_FRONT] && !cull_disable;
      perm_meta.flip       <= read_ray.inst_flags[INST_FLAG_FLIP_FACING];
      if (read_ray.ray_flags[RAY_FLAG_FORCE_OPAQUE]) begin
        perm_meta.opaque <= 1'b1;
      end else if (read_ray.ray_flags[RAY_FLAG_FORCE_NON_OPAQUE]) begin
        perm_meta.opaque <= 1'b0;
      end else if (read_ray.inst_flags[INST_FLAG_FORCE_OPAQUE]) begin
        perm_meta.opaque <= 1'b1;
      end else if (read_ray.inst_flags[INST_FLAG_FORCE_NON_OPAQUE]) begin
        perm_meta.opaque <= 1'b0;
      end else begin
        perm_meta.opaque <= read_opaque_flag;
      end
    end
  end

  // Stage 2: move the vertices to the ray origin

  tri3_t [2:0] rel;

  for (genvar v = 0; v < 3; v++) begin : g_rel_vertex
    for (genvar k = 0; k < 3; k++) begin : g_rel_axis
      bhr_fp_add u_sub (
          .clk(clk),
          .a  (perm_vertex[v][k]),
          .b  (fp_neg(perm_org[k])),
          .rm (RM_RNE),
          .y  (rel[v][k])
      );
    end
  end

  typedef struct packed {
    tri_meta_t meta;
    tri3_t     shear;
  } seg_rel_t;

  logic     rel_valid;
  seg_rel_t rel_in;
  seg_rel_t rel_fwd;

  assign rel_in.meta  = perm_meta;
  assign rel_in.shear = perm_shear;

  bhr_pipe #(
      .T     (seg_rel_t),
      .STAGES(FP_ADD_LAT)
  ) u_rel_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (perm_valid),
      .in_data  (rel_in),
      .out_valid(rel_valid),
      .out_data (rel_fwd)
  );

  // Stage 5: form the shear products and the scaled depths

  tri3_t [2:0] shear_prod;

  for (genvar v = 0; v < 3; v++) begin : g_shear_vertex
    for (genvar k = 0; k < 3; k++) begin : g_shear_axis
      bhr_fp_mul u_mul (
          .clk(clk),
          .a  (rel_fwd.shear[k]),
          .b  (rel[v][2]),
          .y  (shear_prod[v][k])
      );
    end
  end

  typedef struct packed {
    tri_meta_t                 meta;
    logic [2:0][1:0][FP_W-1:0] plane;
  } seg_shear_t;

  logic       shear_valid;
  seg_shear_t shear_in;
  seg_shear_t shear_fwd;

  always_comb begin
    shear_in.meta = rel_fwd.meta;
    for (int v = 0; v < 3; v++) begin
      shear_in.plane[v][0] = rel[v][0];
      shear_in.plane[v][1] = rel[v][1];
    end
  end

  bhr_pipe #(
      .T     (seg_shear_t),
      .STAGES(FP_MUL_LAT)
  ) u_shear_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_valid),
      .in_data  (shear_in),
      .out_valid(shear_valid),
      .out_data (shear_fwd)
  );

  // Stage 9: shear the vertices into the ray's plane

  logic [2:0][1:0][FP_W-1:0] sheared;

  for (genvar v = 0; v < 3; v++) begin : g_plane_vertex
    for (genvar k = 0; k < 2; k++) begin : g_plane_axis
      bhr_fp_add u_sub (
          .clk(clk),
          .a  (shear_fwd.plane[v][k]),
          .b  (fp_neg(shear_prod[v][k])),
          .rm (RM_RNE),
          .y  (sheared[v][k])
      );
    end
  end

  typedef struct packed {
    tri_meta_t meta;
    tri3_t     depth;
  } seg_depth_t;

  logic       cross_valid;
  seg_depth_t cross_in;
  seg_depth_t cross_fwd;

  always_comb begin
    cross_in.meta = shear_fwd.meta;
    for (int v = 0; v < 3; v++) begin
      cross_in.depth[v] = shear_prod[v][2];
    end
  end

  bhr_pipe #(
      .T     (seg_depth_t),
      .STAGES(FP_ADD_LAT)
  ) u_cross_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (shear_valid),
      .in_data  (cross_in),
      .out_valid(cross_valid),
      .out_data (cross_fwd)
  );

  // Stage 12: multiply the edge function terms, each edge from its own two vertices

  fp32_t [2:0] edge_left;
  fp32_t [2:0] edge_right;

  // Edge u from C and B, v from A and C, w from B and A
  for (genvar e = 0; e < 3; e++) begin : g_edge_prod
    localparam int FIRST = (e + 2) % 3;
    localparam int SECOND = (e + 1) % 3;

    bhr_fp_mul u_left (
        .clk(clk),
        .a  (sheared[FIRST][0]),
        .b  (sheared[SECOND][1]),
        .y  (edge_left[e])
    );

    bhr_fp_mul u_right (
        .clk(clk),
        .a  (sheared[FIRST][1]),
        .b  (sheared[SECOND][0]),
        .y  (edge_right[e])
    );
  end

  logic       edge_valid;
  seg_depth_t edge_fwd;

  bhr_pipe #(
      .T     (seg_depth_t),
      .STAGES(FP_MUL_LAT)
  ) u_edge_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cross_valid),
      .in_data  (cross_fwd),
      .out_valid(edge_valid),
      .out_data (edge_fwd)
  );

  // Stage 16: subtract the terms into the edge functions

  fp32_t [2:0] edge_fn;

  for (genvar e = 0; e < 3; e++) begin : g_edge_fn
    bhr_fp_add u_sub (
        .clk(clk),
        .a  (edge_left[e]),
        .b  (fp_neg(edge_right[e])),
        .rm (RM_RNE),
        .y  (edge_fn[e])
    );
  end

  logic       sum_valid;
  seg_depth_t sum_fwd;

  bhr_pipe #(
      .T     (seg_depth_t),
      .STAGES(FP_ADD_LAT)
  ) u_sum_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (edge_valid),
      .in_data  (edge_fwd),
      .out_valid(sum_valid),
      .out_data (sum_fwd)
  );

  // Stage 19: test the signs, start the determinant and weight the depths

  fp32_t       det_partial;
  fp32_t [2:0] depth_prod;
  logic        mixed_signs;

  logic  [2:0] edge_below;
  logic  [2:0] edge_above;

  always_comb begin
    for (int e = 0; e < 3; e++) begin
      edge_below[e] = below_zero(edge_fn[e]);
      edge_above[e] = above_zero(edge_fn[e]);
    end
  end

  assign mixed_signs = (|edge_below) && (|edge_above);

  bhr_fp_add u_det_partial (
      .clk(clk),
      .a  (edge_fn[0]),
      .b  (edge_fn[1]),
      .rm (RM_RNE),
      .y  (det_partial)
  );

  for (genvar e = 0; e < 3; e++) begin : g_depth_prod
    bhr_fp_mul u_mul (
        .clk(clk),
        .a  (edge_fn[e]),
        .b  (sum_fwd.depth[e]),
        .y  (depth_prod[e])
    );
  end

  typedef struct packed {
    tri_meta_t meta;
    logic      mixed;
    fp32_t     edge_v;
    fp32_t     edge_w;
  } seg_det_t;

  logic     det_valid;
  seg_det_t det_in;
  seg_det_t det_fwd;

  assign det_in.meta   = sum_fwd.meta;
  assign det_in.mixed  = mixed_signs;
  assign det_in.edge_v = edge_fn[1];
  assign det_in.edge_w = edge_fn[2];

  bhr_pipe #(
      .T     (seg_det_t),
      .STAGES(FP_ADD_LAT)
  ) u_det_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_valid),
      .in_data  (det_in),
      .out_valid(det_valid),
      .out_data (det_fwd)
  );

  // Sum the depth numerator once its products are out, then hold it for the reciprocal

  fp32_t depth_partial;
  fp32_t depth_w[FP_ADD_LAT];
  fp32_t depth_num;
  fp32_t depth_late[DEPTH_WAIT];

  bhr_fp_add u_depth_partial (
      .clk(clk),
      .a  (depth_prod[0]),
      .b  (depth_prod[1]),
      .rm (RM_RNE),
      .y  (depth_partial)
  );

  always_ff @(posedge clk) begin
    depth_w[0] <= depth_prod[2];
    for (int stage = 1; stage < FP_ADD_LAT; stage++) begin
      depth_w[stage] <= depth_w[stage-1];
    end
  end

  bhr_fp_add u_depth_num (
      .clk(clk),
      .a  (depth_partial),
      .b  (depth_w[FP_ADD_LAT-1]),
      .rm (RM_RNE),
      .y  (depth_num)
  );

  always_ff @(posedge clk) begin
    depth_late[0] <= depth_num;
    for (int stage = 1; stage < DEPTH_WAIT; stage++) begin
      depth_late[stage] <= depth_late[stage-1];
    end
  end

  // Finish the determinant

  fp32_t det;

  bhr_fp_add u_det (
      .clk(clk),
      .a  (det_partial),
      .b  (det_fwd.edge_w),
      .rm (RM_RNE),
      .y  (det)
  );

  typedef struct packed {seg_det_t det;} seg_face_t;

  logic      face_valid;
  seg_face_t face_in;
  seg_face_t face_fwd;

  assign face_in.det = det_fwd;

  bhr_pipe #(
      .T     (seg_face_t),
      .STAGES(FP_ADD_LAT)
  ) u_face_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (det_valid),
      .in_data  (face_in),
      .out_valid(face_valid),
      .out_data (face_fwd)
  );

  // Invert the determinant, decide facing and culling

  fp32_t     det_rcp;

  // The distance takes the reciprocal as it is, infinite or not
  /* verilator lint_off UNUSEDSIGNAL */
  logic      det_rcp_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      front;
  tri_meta_t face_meta;
  hit_meta_t hit_meta;

  assign face_meta = face_fwd.det.meta;
  assign front = fp_lt(FP_POS_ZERO, det) ^ face_meta.flip;

  always_comb begin
    hit_meta.slot = face_meta.slot;
    hit_meta.prim_id = face_meta.prim_id;
    hit_meta.inst_id = face_meta.inst_id;
    hit_meta.tmin = face_meta.tmin;
    hit_meta.opaque = face_meta.opaque;
    hit_meta.front = front;
    hit_meta.reject = face_fwd.det.mixed || fp_is_zero(det) ||
        (front ? face_meta.cull_front : face_meta.cull_back);
  end

  bhr_fp_rcp u_det_rcp (
      .clk     (clk),
      .a       (det),
      .y       (det_rcp),
      .overflow(det_rcp_overflow)
  );

  typedef struct packed {
    hit_meta_t meta;
    fp32_t     edge_v;
    fp32_t     edge_w;
  } seg_rcp_t;

  logic     num_valid;
  seg_rcp_t num_in;
  seg_rcp_t num_fwd;

  assign num_in.meta   = hit_meta;
  assign num_in.edge_v = face_fwd.det.edge_v;
  assign num_in.edge_w = face_fwd.det.edge_w;

  bhr_pipe #(
      .T     (seg_rcp_t),
      .STAGES(FP_ADD_LAT)
  ) u_num_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (face_valid),
      .in_data  (num_in),
      .out_valid(num_valid),
      .out_data (num_fwd)
  );

  typedef struct packed {seg_rcp_t rcp;} seg_wait_t;

  logic      scale_valid;
  seg_wait_t wait_in;
  seg_wait_t scale_fwd;

  assign wait_in.rcp = num_fwd;

  bhr_pipe #(
      .T     (seg_wait_t),
      .STAGES(FP_RCP_LAT - FP_ADD_LAT)
  ) u_wait_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (num_valid),
      .in_data  (wait_in),
      .out_valid(scale_valid),
      .out_data (scale_fwd)
  );

  // Scale the distance and barycentrics, fetch the closest hit distance of the slot

  fp32_t hit_dist;
  fp32_t hit_bary_u;
  fp32_t hit_bary_v;

  bhr_fp_mul u_hit_t (
      .clk(clk),
      .a  (depth_late[DEPTH_WAIT-1]),
      .b  (det_rcp),
      .y  (hit_dist)
  );

  bhr_fp_mul u_hit_u (
      .clk(clk),
      .a  (scale_fwd.rcp.edge_v),
      .b  (det_rcp),
      .y  (hit_bary_u)
  );

  bhr_fp_mul u_hit_v (
      .clk(clk),
      .a  (scale_fwd.rcp.edge_w),
      .b  (det_rcp),
      .y  (hit_bary_v)
  );

  typedef struct packed {
    hit_meta_t meta;
    fp32_t     closest;
  } seg_range_t;

  logic       range_valid;
  seg_range_t range_in;
  seg_range_t range_fwd;

  assign range_in.meta    = scale_fwd.rcp.meta;
  assign range_in.closest = closest_t[scale_fwd.rcp.meta.slot];

  bhr_pipe #(
      .T     (seg_range_t),
      .STAGES(FP_MUL_LAT)
  ) u_range_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale_valid),
      .in_data  (range_in),
      .out_valid(range_valid),
      .out_data (range_fwd)
  );

  // Check the range on the way out, because the hit unit registers the result as it arrives

  logic     hit;
  tri_res_t range_res;

  assign hit = !range_fwd.meta.reject && fp_le(
      range_fwd.meta.tmin, hit_dist
  ) && fp_le(
      hit_dist, range_fwd.closest
  );

  always_comb begin
    range_res         = '0;
    range_res.slot    = range_fwd.meta.slot;
    range_res.prim_id = range_fwd.meta.prim_id;
    range_res.inst_id = range_fwd.meta.inst_id;
    range_res.hit     = hit;
    if (hit) begin
      range_res.opaque     = range_fwd.meta.opaque;
      range_res.front_face = range_fwd.meta.front;
      range_res.t          = hit_dist;
      range_res.u          = hit_bary_u;
      range_res.v          = hit_bary_v;
    end
  end

  assign result.valid = range_valid;
  assign result.data  = range_res;

endmodule
