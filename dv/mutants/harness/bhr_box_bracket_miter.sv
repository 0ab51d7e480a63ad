// Box bracket and fold equivalence miter
module bhr_box_bracket_miter
  import bhr_pkg::*;
  import bhr_box_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 span_valid,
    input to_span_full_t                        span_fwd,
    input plane_set_t                           slab_t,
    input fp32_t         [                 2:0] slab_limit_t,
    input fp32_t         [       NUM_SLOTS-1:0] closest_flat
);

  // Cycles unrolled by the proof. The result port is eight registers from the bracket's inputs (merge,
  // widen, reduce, fold, clip and three sort layers), so its valid bit, and its data while valid, depend
  // only on the inputs of the last eight cycles, whatever state the two designs start from.
  localparam int PROOF_WINDOW = 10;

  // Map a NaN tmin or closest distance to +0. The inputs then take every value but these NaNs, which
  // the key generator turns away and the hit unit never keeps, and the miter needs no assumption.
  to_span_full_t span_clean;
  fp32_t         closest_t   [NUM_SLOTS];

  always_comb begin
    span_clean = span_fwd;
    if (fp_is_nan(span_fwd.fwd.ray.tmin)) begin
      span_clean.fwd.ray.tmin = FP_POS_ZERO;
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_closest
    assign closest_t[slot] = fp_is_nan(closest_flat[slot]) ? FP_POS_ZERO : closest_flat[slot];
  end

  // Bracket and sort of each design, as the box tester connects them
  logic      gold_reduce_valid;
  to_span_t  gold_reduce_fwd;
  axis_set_t gold_reduce_near;
  axis_set_t gold_reduce_far;
  fp32_t     gold_reduce_closest;
  logic      gold_result_valid;
  box_res_t  gold_result_data;
  logic      gate_reduce_valid;
  to_span_t  gate_reduce_fwd;
  axis_set_t gate_reduce_near;
  axis_set_t gate_reduce_far;
  fp32_t     gate_reduce_closest;
  logic      gate_result_valid;
  box_res_t  gate_result_data;
  logic      reset_n;

  bhr_box_bracket_gold u_gold_bracket (
      .clk           (clk),
      .rst_n         (reset_n),
      .span_valid    (span_valid),
      .span_fwd      (span_clean),
      .slab_t        (slab_t),
      .slab_limit_t  (slab_limit_t),
      .closest_t     (closest_t),
      .reduce_valid  (gold_reduce_valid),
      .reduce_fwd    (gold_reduce_fwd),
      .reduce_near   (gold_reduce_near),
      .reduce_far    (gold_reduce_far),
      .reduce_closest(gold_reduce_closest)
  );

  bhr_box_sort u_gold_sort (
      .clk           (clk),
      .rst_n         (reset_n),
      .reduce_valid  (gold_reduce_valid),
      .reduce_fwd    (gold_reduce_fwd),
      .reduce_near   (gold_reduce_near),
      .reduce_far    (gold_reduce_far),
      .reduce_closest(gold_reduce_closest),
      .result_valid  (gold_result_valid),
      .result_data   (gold_result_data)
  );

  bhr_box_bracket_gate u_gate_bracket (
      .clk           (clk),
      .rst_n         (reset_n),
      .span_valid    (span_valid),
      .span_fwd      (span_clean),
      .slab_t        (slab_t),
      .slab_limit_t  (slab_limit_t),
      .closest_t     (closest_t),
      .reduce_valid  (gate_reduce_valid),
      .reduce_fwd    (gate_reduce_fwd),
      .reduce_near   (gate_reduce_near),
      .reduce_far    (gate_reduce_far),
      .reduce_closest(gate_reduce_closest)
  );

  bhr_box_sort u_gate_sort (
      .clk           (clk),
      .rst_n         (reset_n),
      .reduce_valid  (gate_reduce_valid),
      .reduce_fwd    (gate_reduce_fwd),
      .reduce_near   (gate_reduce_near),
      .reduce_far    (gate_reduce_far),
      .reduce_closest(gate_reduce_closest),
      .result_valid  (gate_result_valid),
      .result_data   (gate_result_data)
  );

  // Reset both in the first cycle, then as the input asks
  // verilator lint_off PROCASSINIT
  logic started = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) started <= 1'b1;
  assign reset_n = rst_n && started;

  // Compare the box tester's result port, its data where the valid bit is set
  a_result :
  assert property (@(posedge clk) !reset_n || (gold_result_valid == gate_result_valid &&
                   (!gold_result_valid || gold_result_data == gate_result_data)));

endmodule
