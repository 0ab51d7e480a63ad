// One row of the instance transform
module bhr_inst_row
  import bhr_pkg::*;
(
    input  logic  clk,
    input  fp32_t row_m0,
    input  fp32_t row_m1,
    input  fp32_t row_m2,
    input  fp32_t row_m3,
    input  vec3_t org,
    input  vec3_t dir,
    output fp32_t org_out,
    output fp32_t dir_out
);

  // Products of the three columns with origin and direction

  fp32_t org_product[3];
  fp32_t dir_product[3];
  fp32_t org_in[3];
  fp32_t dir_in[3];
  fp32_t column[3];

  assign org_in = '{org.x, org.y, org.z};
  assign dir_in = '{dir.x, dir.y, dir.z};
  assign column = '{row_m0, row_m1, row_m2};

  for (genvar c = 0; c < 3; c++) begin : g_product
    bhr_fp_mul u_org_mul (
        .clk(clk),
        .a  (column[c]),
        .b  (org_in[c]),
        .y  (org_product[c])
    );

    bhr_fp_mul u_dir_mul (
        .clk(clk),
        .a  (column[c]),
        .b  (dir_in[c]),
        .y  (dir_product[c])
    );
  end

  // Delay the late operands to the adds that take them

  fp32_t org_third[FP_ADD_LAT];
  fp32_t dir_third[FP_ADD_LAT];
  fp32_t offset[FP_MUL_LAT+2*FP_ADD_LAT];

  always_ff @(posedge clk) begin
    org_third[0] <= org_product[2];
    dir_third[0] <= dir_product[2];
    for (int stage = 1; stage < FP_ADD_LAT; stage++) begin
      org_third[stage] <= org_third[stage-1];
      dir_third[stage] <= dir_third[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    offset[0] <= row_m3;
    for (int stage = 1; stage < FP_MUL_LAT + 2 * FP_ADD_LAT; stage++) begin
      offset[stage] <= offset[stage-1];
    end
  end

  // Add the first two products

  fp32_t org_pair;
  fp32_t dir_pair;

  bhr_fp_add u_org_pair (
      .clk(clk),
      .a  (org_product[0]),
      .b  (org_product[1]),
      .rm (RM_RNE),
      .y  (org_pair)
  );

  bhr_fp_add u_dir_pair (
      .clk(clk),
      .a  (dir_product[0]),
      .b  (dir_product[1]),
      .rm (RM_RNE),
      .y  (dir_pair)
  );

  // Add the third product

  fp32_t org_triple;
  fp32_t dir_triple;

  bhr_fp_add u_org_triple (
      .clk(clk),
      .a  (org_pair),
      .b  (org_third[FP_ADD_LAT-1]),
      .rm (RM_RNE),
      .y  (org_triple)
  );

  bhr_fp_add u_dir_triple (
      .clk(clk),
      .a  (dir_pair),
      .b  (dir_third[FP_ADD_LAT-1]),
      .rm (RM_RNE),
      .y  (dir_triple)
  );

  // Add the translation to the origin, and hold the direction alongside

  fp32_t dir_late[FP_ADD_LAT];

  bhr_fp_add u_org_offset (
      .clk(clk),
      .a  (org_triple),
      .b  (offset[FP_MUL_LAT+2*FP_ADD_LAT-1]),
      .rm (RM_RNE),
      .y  (org_out)
  );

  always_ff @(posedge clk) begin
    dir_late[0] <= dir_triple;
    for (int stage = 1; stage < FP_ADD_LAT; stage++) begin
      dir_late[stage] <= dir_late[stage-1];
    end
  end

  assign dir_out = dir_late[FP_ADD_LAT-1];

endmodule
