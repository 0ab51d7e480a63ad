// Time interpolation of one matrix row
module bhr_inst_lerp
  import bhr_pkg::*;
(
    input  logic                       clk,
    input  fp32_t                      ray_time,
    input  fp32_t  [XFORM_COLS-1:0]    end_row,
    input  logic                       end_zero,
    input  fp32_t  [XFORM_COLS-1:0]    start_row,
    output fp32_t  [XFORM_COLS-1:0]    row
);

  // Weight of the time-0 matrix

  fp32_t weight;

  bhr_fp_add u_weight (
      .clk(clk),
      .a  (FP_ONE),
      .b  (fp_neg(ray_time)),
      .rm (RM_RNE),
      .y  (weight)
  );

  // Products of both rows

  fp32_t [XFORM_COLS-1:0] end_product;
  fp32_t [XFORM_COLS-1:0] start_product;

  for (genvar c = 0; c < XFORM_COLS; c++) begin : g_column
    bhr_fp_mul u_end_mul (
        .clk(clk),
        .a  (ray_time),
        .b  (end_row[c]),
        .y  (end_product[c])
    );

    bhr_fp_mul u_start_mul (
        .clk(clk),
        .a  (weight),
        .b  (start_row[c]),
        .y  (start_product[c])
    );
  end

  // Replace the time-1 products by -0 at t = 0 and delay them to meet the time-0 products.
  // The replacement sits in the delay line, so that no select is placed in front of a multiplier.

  logic  [FP_MUL_LAT-1:0]                  end_zero_late;
  fp32_t [ FP_ADD_LAT-1:0][XFORM_COLS-1:0] end_delay;

  always_ff @(posedge clk) begin
    end_zero_late <= {end_zero_late[FP_MUL_LAT-2:0], end_zero};
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < XFORM_COLS; c++) begin
      end_delay[0][c] <= end_zero_late[FP_MUL_LAT-1] ? FP_NEG_ZERO : end_product[c];
    end
    for (int stage = 1; stage < FP_ADD_LAT; stage++) begin
      end_delay[stage] <= end_delay[stage-1];
    end
  end

  // Sum the two products

  for (genvar c = 0; c < XFORM_COLS; c++) begin : g_sum
    bhr_fp_add u_sum (
        .clk(clk),
        .a  (start_product[c]),
        .b  (end_delay[FP_ADD_LAT-1][c]),
        .rm (RM_RNE),
        .y  (row[c])
    );
  end

endmodule
