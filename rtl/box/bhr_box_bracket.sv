// Box tester bracket and widening
module bhr_box_bracket
  import bhr_pkg::*;
  import bhr_box_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                span_valid,
    input  to_span_full_t       span_fwd,
    input  plane_set_t          slab_t,
    input  fp32_t         [2:0] slab_limit_t,
    input  fp32_t               closest_t     [NUM_SLOTS],
    output logic                reduce_valid,
    output to_span_t            reduce_fwd,
    output axis_set_t           reduce_near,
    output axis_set_t           reduce_far,
    output fp32_t               reduce_closest
);

  // Widening of an axis whose reciprocal is a denormal, whose error reaches 2^-21 relative
  localparam int DENORMAL_WIDEN_ULPS = 16;

  // Both widenings are powers of two, so that a widening is an increment above its low bits
  localparam int NARROW_SHIFT = $clog2(SLAB_WIDEN_ULPS);
  localparam int WIDE_SHIFT = $clog2(DENORMAL_WIDEN_ULPS);
  localparam int STEP_W = WIDE_SHIFT + 1;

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
    if (fp_is_inf(a) || fp_is_nan(a)) begin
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

endmodule
