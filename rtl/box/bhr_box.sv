// Box tester
module bhr_box
  import bhr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          bhr_credit_if.dst     node_in,
          bhr_pipe_if.dst       world_ray_wr,
          bhr_pipe_if.dst       inst_ray_wr,
    input fp32_t                closest_t   [NUM_SLOTS],
          bhr_pipe_if.src       result,
          bhr_evt_if.box_tester evt
);

  localparam int TESTER_QUEUE_DEPTH = 16;
  localparam int SORT_LAYERS = 3;

  // Cycles from the pop to the result: scale, place, subtract, multiply, bracket, merge, widen, two
  // folds, sort
  localparam int LATENCY = 2 + 2 * FP_ADD_LAT + FP_MUL_LAT + 5 + SORT_LAYERS;

  // Widening of an axis whose reciprocal is a denormal, whose error reaches 2^-21 relative
  localparam int DENORMAL_WIDEN_ULPS = 16;

  // Both widenings are powers of two, so that a widening is an increment above its low bits
  localparam int NARROW_SHIFT = $clog2(SLAB_WIDEN_ULPS);
  localparam int WIDE_SHIFT = $clog2(DENORMAL_WIDEN_ULPS);
  localparam int STEP_W = WIDE_SHIFT + 1;

  localparam int BOX_RAY_W = $bits(box_ray_t);
  localparam int CHILD_IDX_W = $clog2(CHILDREN);
  localparam int COUNT_QUEUE_W = $clog2(TESTER_QUEUE_DEPTH + 1);

  // Lanes are indexed [child][axis][side], side 0 the lower plane
  typedef fp32_t [CHILDREN-1:0][2:0][1:0] plane_set_t;
  typedef fp32_t [CHILDREN-1:0][2:0] axis_set_t;

  typedef struct packed {
    logic [SLOT_W-1:0]         slot;
    logic                      level;
    child_ref_t [CHILDREN-1:0] child;
    logic [CHILDREN-1:0]       live;
  } node_meta_t;

  typedef struct packed {
    logic [2:0] overflow;
    logic [2:0] rcp_sign;
    logic [2:0] rcp_denormal;
    fp32_t      tmin;
  } ray_slab_t;

  typedef struct packed {
    node_meta_t meta;
    ray_slab_t  ray;
    vec3_t      rcp_op;
  } to_slab_t;

  typedef struct packed {
    node_meta_t meta;
    ray_slab_t  ray;
  } to_span_t;

  typedef struct packed {
    logic                   hit;
    logic [CHILD_IDX_W-1:0] index;
    child_ref_t             child;
    fp32_t                  entry;
  } sort_item_t;

  typedef sort_item_t [CHILDREN-1:0] sort_set_t;

  // Helpers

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

  function automatic logic fp_is_finite(fp32_t a);
    return !fp_is_inf(a) && !fp_is_nan(a);
  endfunction

  // Add one at a bit position, or take one away, as a chain of two-input gates. Written out this way,
  // the smallest netlist is an and-chain, where an adder of the full width became a ripple carry
  // chain that filled the cycle.
  function automatic logic [FP_W-2:0] step_up(logic [FP_W-2:0] mag, int shift);
    logic [FP_W-2:0] sum;
    logic            carry;
    sum   = mag;
    carry = 1'b1;
    for (int i = shift; i < FP_W - 1; i++) begin
      sum[i] = mag[i] ^ carry;
      carry  = carry & mag[i];
    end
    return sum;
  endfunction

  function automatic logic [FP_W-2:0] step_down(logic [FP_W-2:0] mag, int shift);
    logic [FP_W-2:0] difference;
    logic            borrow;
    difference = mag;
    borrow     = 1'b1;
    for (int i = shift; i < FP_W - 1; i++) begin
      difference[i] = mag[i] ^ borrow;
      borrow        = borrow & !mag[i];
    end
    return difference;
  endfunction

  // Move a value by 2^shift ulps in the order of FP32 values, down or up. The saturation and zero
  // crossing are compared with constants beside the step, and a crossing below the step needs only
  // the low bits.
  function automatic fp32_t widen_by(fp32_t a, logic down, int shift);
    logic [  FP_W-2:0] mag;
    logic [  FP_W-2:0] step;
    logic [  FP_W-2:0] limit;
    logic              away;
    logic [STEP_W-1:0] across;
    mag = a[FP_W-2:0];
    step = (FP_W - 1)'(1) << shift;
    limit = FP_POS_INF[FP_W-2:0] - step;
    away = a[FP_W-1] == down;

    // Cross zero from below the step
    across = step[STEP_W-1:0] - mag[STEP_W-1:0];
    if (!fp_is_finite(a)) begin
      return a;
    end else if (away) begin
      return (mag >= limit) ? {a[FP_W-1], FP_POS_INF[FP_W-2:0]} : {a[FP_W-1], step_up(mag, shift)};
    end else if (mag > step) begin
      return {a[FP_W-1], step_down(mag, shift)};
    end else if (mag == step) begin
      return FP_POS_ZERO;
    end
    return {!a[FP_W-1], (FP_W - 1)'(across)};
  endfunction

  // Widen both ways and pick, so that the denormal flag selects late instead of feeding the add
  function automatic fp32_t widen(fp32_t a, logic down, logic denormal);
    fp32_t narrow;
    fp32_t wide;
    narrow = widen_by(a, down, NARROW_SHIFT);
    wide   = widen_by(a, down, WIDE_SHIFT);
    return denormal ? wide : narrow;
  endfunction

  function automatic fp32_t pick_axis(vec3_t value, int axis);
    case (axis)
      0:       return value.x;
      1:       return value.y;
      default: return value.z;
    endcase
  endfunction

  // Swap two places when the later item belongs first
  function automatic sort_set_t order_pair(sort_set_t items, int first, int second);
    sort_item_t early;
    sort_item_t late;
    sort_set_t  ordered;
    logic       nearer;
    logic       tied_lower;
    early      = items[first];
    late       = items[second];
    ordered    = items;
    nearer     = fp_lt(late.entry, early.entry);
    tied_lower = !fp_lt(early.entry, late.entry) && (late.index < early.index);
    if (late.hit && (!early.hit || nearer || tied_lower)) begin
      ordered[first]  = late;
      ordered[second] = early;
    end
    return ordered;
  endfunction

  function automatic logic [2:0] count_hits(sort_set_t items);
    logic [2:0] count;
    count = '0;
    for (int c = 0; c < CHILDREN; c++) begin
      count = count + 3'(items[c].hit);
    end
    return count;
  endfunction

  // Input queue

  logic                        in_valid;
  box_in_t                     in_data;
  logic                        queue_ready;
  logic                        queue_valid;
  box_in_t                     queue_data;
  logic    [COUNT_QUEUE_W-1:0] queue_count;
  logic    [COUNT_QUEUE_W-1:0] queue_free;
  logic                        pop;

  assign in_valid = node_in.valid;
  assign in_data  = node_in.data;

  bhr_fifo #(
      .T    (box_in_t),
      .DEPTH(TESTER_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (queue_ready),
      .in_data  (in_data),
      .out_valid(queue_valid),
      .out_ready(1'b1),
      .out_data (queue_data),
      .count    (queue_count),
      .free     (queue_free)
  );

  // Take one node a cycle and return its credit
  assign pop = queue_valid;
  assign node_in.credit = pop;
  assign evt.perf_box_node = pop;

  // Ray RAMs, world and instance

  logic                     world_we;
  logic                     inst_we;
  logic     [   SLOT_W-1:0] world_waddr;
  logic     [   SLOT_W-1:0] inst_waddr;
  box_ray_t                 world_wdata;
  box_ray_t                 inst_wdata;
  logic                     world_re;
  logic                     inst_re;
  logic     [BOX_RAY_W-1:0] world_rdata;
  logic     [BOX_RAY_W-1:0] inst_rdata;

  // Gate the RAM enables with the reset, because the enables must be known from the first edge
  assign world_we    = world_ray_wr.valid && rst_n;
  assign world_waddr = world_ray_wr.data.slot;
  assign world_wdata = world_ray_wr.data.box_ray;
  assign inst_we     = inst_ray_wr.valid && rst_n;
  assign inst_waddr  = inst_ray_wr.data.slot;
  assign inst_wdata  = inst_ray_wr.data.box_ray;
  assign world_re    = pop && rst_n && !queue_data.level;
  assign inst_re     = pop && rst_n && queue_data.level;

  bhr_ram_1r1w #(
      .WIDTH(BOX_RAY_W),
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
      .WIDTH(BOX_RAY_W),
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

  // Stage 1: scale the quantized planes

  typedef struct packed {
    child_ref_t [CHILDREN-1:0]    child;
    child_planes_t [CHILDREN-1:0] planes;
    logic signed [7:0]            exp_z;
    logic signed [7:0]            exp_y;
    logic signed [7:0]            exp_x;
    vec3_t                        org;
  } node_fields_t;

  logic                      scale_valid;
  node_fields_t              scale_node;
  logic         [SLOT_W-1:0] scale_slot;
  logic                      scale_level;
  box_ray_t                  scale_ray;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_valid <= 1'b0;
    end else begin
      scale_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      scale_node.child  <= queue_data.node.child;
      scale_node.planes <= queue_data.node.planes;
      scale_node.exp_z  <= queue_data.node.exp_z;
      scale_node.exp_y  <= queue_data.node.exp_y;
      scale_node.exp_x  <= queue_data.node.exp_x;
      scale_node.org    <= queue_data.node.org;
      scale_slot  <= queue_data.slot;
      scale_level <= queue_data.level;
    end
  end

  assign scale_ray = scale_level ? box_ray_t'(inst_rdata) : box_ray_t'(world_rdata);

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
                                                                  CHILD_INST, CHILD_PROC};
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

  plane_set_t                          diff;
  logic       [CHILDREN-1:0][2:0][1:0] diff_plane_finite;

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
    to_slab_t                      fwd;
    logic [CHILDREN-1:0][2:0][1:0] plane_finite;
    logic [2:0]                    org_finite;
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

  plane_set_t                          slab_t;
  fp32_t      [         2:0]           slab_limit_t;
  logic       [CHILDREN-1:0][2:0][1:0] slab_inf_nan;
  logic       [CHILDREN-1:0][2:0][1:0] slab_inf_sign;
  logic       [CHILDREN-1:0][2:0][1:0] slab_far;
  logic       [CHILDREN-1:0][2:0][1:0] slab_diff_finite;
  logic       [CHILDREN-1:0][2:0][1:0] slab_diff_sign;
  logic       [         2:0]           slab_factor_finite;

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

  typedef struct packed {
    to_span_t                      fwd;
    logic [CHILDREN-1:0][2:0][1:0] inf_nan;
    logic [CHILDREN-1:0][2:0][1:0] inf_sign;
    logic [CHILDREN-1:0][2:0][1:0] far_plane;
    logic [CHILDREN-1:0][2:0][1:0] diff_finite;
    logic [CHILDREN-1:0][2:0][1:0] diff_sign;
    logic [2:0]                    factor_finite;
  } to_span_full_t;

  logic          span_valid;
  to_span_full_t span_in;
  to_span_full_t span_fwd;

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

  // Stage 12: bracket each product and form each plane's interval

  plane_set_t plane_near;
  plane_set_t plane_far;

  // Take an overflowed reciprocal as the infinity it is, whose product follows from the signs. A
  // product that overflowed keeps the largest finite value on its side of zero, and a far plane
  // opens its interval to the infinity of its sign, so that both still contain the exact distance.
  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      for (int a = 0; a < 3; a++) begin
        for (int s = 0; s < 2; s++) begin
          logic  overflow;
          logic  far_plane;
          logic  undefined;
          logic  operands_finite;
          fp32_t value;
          fp32_t low;
          fp32_t high;
          overflow  = span_fwd.fwd.ray.overflow[a];
          far_plane = span_fwd.far_plane[c][a][s];
          if (far_plane) begin
            value = {
              span_fwd.diff_sign[c][a][s] ^ slab_limit_t[a][FP_W-1], slab_limit_t[a][FP_W-2:0]
            };
          end else begin
            value = slab_t[c][a][s];
          end
          operands_finite = (far_plane || span_fwd.diff_finite[c][a][s]) && span_fwd.factor_finite[a];
          undefined = fp_is_nan(value) || (overflow && span_fwd.inf_nan[c][a][s]);

          // Bracket the product
          low = value;
          high = value;
          if (fp_is_inf(value) && operands_finite) begin
            if (value[FP_W-1]) begin
              high = {1'b1, FP_MAX[FP_W-2:0]};
            end else begin
              low = FP_MAX;
            end
          end
          if (far_plane) begin
            if (value[FP_W-1]) begin
              low = FP_NEG_INF;
            end else begin
              high = FP_POS_INF;
            end
          end

          // Join the bracket of the infinite reciprocal
          if (undefined) begin
            plane_near[c][a][s] = FP_NEG_INF;
            plane_far[c][a][s]  = FP_POS_INF;
          end else if (overflow && span_fwd.inf_sign[c][a][s]) begin
            plane_near[c][a][s] = FP_NEG_INF;
            plane_far[c][a][s]  = high;
          end else if (overflow) begin
            plane_near[c][a][s] = low;
            plane_far[c][a][s]  = FP_POS_INF;
          end else begin
            plane_near[c][a][s] = low;
            plane_far[c][a][s]  = high;
          end
        end
      end
    end
  end

  logic       merge_valid;
  to_span_t   merge_fwd;
  plane_set_t merge_near;
  plane_set_t merge_far;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_valid <= 1'b0;
    end else begin
      merge_valid <= span_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (span_valid) begin
      merge_fwd  <= span_fwd.fwd;
      merge_near <= plane_near;
      merge_far  <= plane_far;
    end
  end

  // Stage 13: take the near and far distance of each axis from its two planes

  axis_set_t axis_near;
  axis_set_t axis_far;

  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      for (int a = 0; a < 3; a++) begin
        axis_near[c][a] = fp_min(merge_near[c][a][0], merge_near[c][a][1]);
        axis_far[c][a]  = fp_max(merge_far[c][a][0], merge_far[c][a][1]);
      end
    end
  end

  logic      widen_valid;
  to_span_t  widen_fwd;
  axis_set_t widen_near_in;
  axis_set_t widen_far_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      widen_valid <= 1'b0;
    end else begin
      widen_valid <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      widen_fwd     <= merge_fwd;
      widen_near_in <= axis_near;
      widen_far_in  <= axis_far;
    end
  end

  // Stage 14: widen outward, further on an axis with a denormal reciprocal, and read the closest
  // hit distance

  axis_set_t widen_near;
  axis_set_t widen_far;

  always_comb begin
    for (int a = 0; a < 3; a++) begin
      for (int c = 0; c < CHILDREN; c++) begin
        widen_near[c][a] = widen(widen_near_in[c][a], 1'b1, widen_fwd.ray.rcp_denormal[a]);
        widen_far[c][a]  = widen(widen_far_in[c][a], 1'b0, widen_fwd.ray.rcp_denormal[a]);
      end
    end
  end

  logic      reduce_valid;
  to_span_t  reduce_fwd;
  axis_set_t reduce_near;
  axis_set_t reduce_far;
  fp32_t     reduce_closest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reduce_valid <= 1'b0;
    end else begin
      reduce_valid <= widen_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (widen_valid) begin
      reduce_fwd     <= widen_fwd;
      reduce_near    <= widen_near;
      reduce_far     <= widen_far;
      reduce_closest <= closest_t[widen_fwd.meta.slot];
    end
  end

  // Stage 15: fold the axes in pairs, x with y and z with the ray interval. fp_max and fp_min keep
  // the first operand on a tie, as a chain max(max(max(a, b), c), d) keeps the first of its largest
  // operands, so the pairs match the chain to the sign of a zero.

  fp32_t [CHILDREN-1:0][1:0] pair_near;
  fp32_t [CHILDREN-1:0][1:0] pair_far;

  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      pair_near[c][0] = fp_max(reduce_near[c][0], reduce_near[c][1]);
      pair_near[c][1] = fp_max(reduce_near[c][2], reduce_fwd.ray.tmin);
      pair_far[c][0]  = fp_min(reduce_far[c][0], reduce_far[c][1]);
      pair_far[c][1]  = fp_min(reduce_far[c][2], reduce_closest);
    end
  end

  logic                           fold_valid;
  node_meta_t                     fold_fwd;
  fp32_t      [CHILDREN-1:0][1:0] fold_near;
  fp32_t      [CHILDREN-1:0][1:0] fold_far;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fold_valid <= 1'b0;
    end else begin
      fold_valid <= reduce_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (reduce_valid) begin
      fold_fwd  <= reduce_fwd.meta;
      fold_near <= pair_near;
      fold_far  <= pair_far;
    end
  end

  // Stage 16: fold the pairs into the entry and exit

  fp32_t [CHILDREN-1:0] fold_entry;
  fp32_t [CHILDREN-1:0] fold_exit;

  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      fold_entry[c] = fp_max(fold_near[c][0], fold_near[c][1]);
      fold_exit[c]  = fp_min(fold_far[c][0], fold_far[c][1]);
    end
  end

  logic                      clip_valid;
  node_meta_t                clip_fwd;
  fp32_t      [CHILDREN-1:0] clip_entry;
  fp32_t      [CHILDREN-1:0] clip_exit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_valid <= 1'b0;
    end else begin
      clip_valid <= fold_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fold_valid) begin
      clip_fwd   <= fold_fwd;
      clip_entry <= fold_entry;
      clip_exit  <= fold_exit;
    end
  end

  // Stage 17: decide which children are hit

  sort_set_t clip_items;

  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      clip_items[c].hit   = clip_fwd.live[c] && fp_le(clip_entry[c], clip_exit[c]);
      clip_items[c].index = CHILD_IDX_W'(c);
      clip_items[c].child = clip_fwd.child[c];
      clip_items[c].entry = clip_entry[c];
    end
  end

  // Stages 17 to 19: sort the hit children by entry, lower index first on ties

  logic      [2:0]             sort_valid;
  sort_set_t [2:0]             sort_items;
  logic      [2:0][SLOT_W-1:0] sort_slot;
  logic      [2:0]             sort_level;
  logic      [2:0][       2:0] sort_count;
  sort_set_t                   layer_one;
  sort_set_t                   layer_two;
  sort_set_t                   layer_three;

  always_comb begin
    layer_one   = order_pair(order_pair(clip_items, 0, 1), 2, 3);
    layer_two   = order_pair(order_pair(sort_items[0], 0, 2), 1, 3);
    layer_three = order_pair(sort_items[1], 1, 2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sort_valid <= '0;
    end else begin
      sort_valid <= {sort_valid[1:0], clip_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (clip_valid) begin
      sort_items[0] <= layer_one;
      sort_slot[0]  <= clip_fwd.slot;
      sort_level[0] <= clip_fwd.level;
      sort_count[0] <= count_hits(clip_items);
    end
    if (sort_valid[0]) begin
      sort_items[1] <= layer_two;
      sort_slot[1]  <= sort_slot[0];
      sort_level[1] <= sort_level[0];
      sort_count[1] <= sort_count[0];
    end
    if (sort_valid[1]) begin
      sort_items[2] <= layer_three;
      sort_slot[2]  <= sort_slot[1];
      sort_level[2] <= sort_level[1];
      sort_count[2] <= sort_count[1];
    end
  end

  // Stage 20: clear the places past the hit children

  box_res_t result_data;

  always_comb begin
    result_data         = '0;
    result_data.slot    = sort_slot[2];
    result_data.level   = sort_level[2];
    result_data.num_hit = sort_count[2];
    for (int c = 0; c < CHILDREN; c++) begin
      if (sort_items[2][c].hit) begin
        result_data.child[c] = sort_items[2][c].child;
        result_data.entry[c] = sort_items[2][c].entry;
      end
    end
  end

  assign result.valid = sort_valid[2];
  assign result.data  = result_data;

endmodule
