// Lint harness of the FP32 library
module bhr_fp_lint
  import bhr_pkg::*;
(
    input  logic        clk,
    input  fp32_t       a,
    input  fp32_t       b,
    input  logic  [2:0] bits,
    input  logic        down,
    output fp32_t [3:0] sum,
    output fp32_t       product,
    output fp32_t       reciprocal,
    output logic        overflow,
    output logic  [3:0] fraction,
    output fp32_t       widened
);

  // Add in every rounding mode
  for (genvar mode = 0; mode < 4; mode++) begin : g_add
    bhr_fp_add u_add (
        .clk(clk),
        .a  (a),
        .b  (b),
        .rm (round_mode_e'(mode)),
        .y  (sum[mode])
    );
  end

  bhr_fp_mul u_mul (
      .clk(clk),
      .a  (a),
      .b  (b),
      .y  (product)
  );

  bhr_fp_rcp u_rcp (
      .clk     (clk),
      .a       (a),
      .y       (reciprocal),
      .overflow(overflow)
  );

  bhr_fp_to_fixed u_fix (
      .clk (clk),
      .a   (a),
      .bits(bits),
      .q   (fraction)
  );

  bhr_fp_widen u_widen (
      .a   (a),
      .down(down),
      .y   (widened)
  );

endmodule
