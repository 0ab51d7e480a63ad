// FP32 outward widening by ulps
module bhr_fp_widen
  import bhr_pkg::*;
(
    input  fp32_t a,
    input  logic  down,
    output fp32_t y
);

  localparam int MAG_W = FP_W - 1;
  localparam logic [MAG_W-1:0] STEP = MAG_W'(SLAB_WIDEN_ULPS);
  localparam logic [MAG_W-1:0] INF_MAG = FP_POS_INF[MAG_W-1:0];

  logic             sign;
  logic [MAG_W-1:0] mag;
  logic             away;
  logic [  MAG_W:0] grown;

  always_comb begin
    sign  = a[FP_W-1];
    mag   = a[MAG_W-1:0];

    // Moving away from zero grows the magnitude, toward zero shrinks it or crosses zero
    away  = sign == down;
    grown = {1'b0, mag} + {1'b0, STEP};

    if (fp_is_nan(a) || fp_is_inf(a)) begin
      y = a;
    end else if (away) begin
      y = (grown >= {1'b0, INF_MAG}) ? {sign, INF_MAG} : {sign, grown[MAG_W-1:0]};
    end else if (mag > STEP) begin
      y = {sign, mag - STEP};
    end else if (mag == STEP) begin
      y = FP_POS_ZERO;
    end else begin
      y = {!sign, STEP - mag};
    end
  end

endmodule
