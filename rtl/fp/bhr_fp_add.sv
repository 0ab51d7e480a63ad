// FP32 adder
module bhr_fp_add
  import bhr_pkg::*;
(
    input  logic        clk,
    input  fp32_t       a,
    input  fp32_t       b,
    input  round_mode_e rm,
    output fp32_t       y
);

  localparam int SIG_W = FP_MAN_W + 1;
  localparam int EXT_W = SIG_W + 3;
  localparam int SUM_W = EXT_W + 1;
  localparam int ALIGN_W = 5;
  localparam int ALIGN_MAX = (1 << ALIGN_W) - 1;
  localparam int LZ_W = 5;
  localparam int EXP_WIDE_W = FP_EXP_W + 1;
  localparam logic [FP_EXP_W-1:0] EXP_MAX = '1;

  typedef struct packed {
    logic                sign;
    logic [FP_EXP_W-1:0] exp;
    logic [FP_MAN_W-1:0] man;
  } fields_t;

  // Order the operands by magnitude (stage 1)

  fields_t                    a_fields;
  fields_t                    b_fields;
  fields_t                    larger;
  fields_t                    smaller;
  logic                       swap;
  logic                       a_nan;
  logic                       b_nan;
  logic                       a_inf;
  logic                       b_inf;
  logic        [FP_EXP_W-1:0] larger_exp;
  logic        [FP_EXP_W-1:0] smaller_exp;
  logic        [FP_EXP_W-1:0] exp_diff;

  logic                       s1_sign;
  logic                       s1_sub;
  logic                       s1_zero_sign;
  logic        [FP_EXP_W-1:0] s1_exp;
  logic        [ ALIGN_W-1:0] s1_align;
  logic        [   SIG_W-1:0] s1_larger_sig;
  logic        [   SIG_W-1:0] s1_smaller_sig;
  round_mode_e                s1_rm;
  logic                       s1_nan;
  logic                       s1_inf;
  logic                       s1_inf_sign;

  always_comb begin
    a_fields    = a;
    b_fields    = b;
    a_nan       = fp_is_nan(a);
    b_nan       = fp_is_nan(b);
    a_inf       = fp_is_inf(a);
    b_inf       = fp_is_inf(b);

    // Pick the larger magnitude
    swap        = a[FP_W-2:0] < b[FP_W-2:0];
    larger      = swap ? b_fields : a_fields;
    smaller     = swap ? a_fields : b_fields;

    // Treat denormals as exponent 1 without the hidden bit
    larger_exp  = (larger.exp == '0) ? FP_EXP_W'(1) : larger.exp;
    smaller_exp = (smaller.exp == '0) ? FP_EXP_W'(1) : smaller.exp;
    exp_diff    = larger_exp - smaller_exp;
  end

  always_ff @(posedge clk) begin
    s1_sign <= larger.sign;
    s1_sub <= larger.sign ^ smaller.sign;
    s1_zero_sign <= (a_fields.sign == b_fields.sign) ? a_fields.sign : (rm == RM_RDN);
    s1_exp <= larger_exp;
    s1_align <= (exp_diff > FP_EXP_W'(ALIGN_MAX)) ? ALIGN_W'(ALIGN_MAX) : exp_diff[ALIGN_W-1:0];
    s1_larger_sig <= {larger.exp != '0, larger.man};
    s1_smaller_sig <= {smaller.exp != '0, smaller.man};
    s1_rm <= rm;
    s1_nan <= a_nan || b_nan || (a_inf && b_inf && (a_fields.sign != b_fields.sign));
    s1_inf <= a_inf || b_inf;
    s1_inf_sign <= a_inf ? a_fields.sign : b_fields.sign;
  end

  // Align the smaller operand and add (stage 2)

  logic        [EXT_W+ALIGN_MAX-1:0] aligned_wide;
  logic        [          EXT_W-1:0] aligned;
  logic                              align_sticky;
  logic        [          SUM_W-1:0] sum;

  logic        [          SUM_W-1:0] s2_sum;
  logic                              s2_sign;
  logic                              s2_zero_sign;
  logic        [       FP_EXP_W-1:0] s2_exp;
  round_mode_e                       s2_rm;
  logic                              s2_nan;
  logic                              s2_inf;
  logic                              s2_inf_sign;

  always_comb begin
    aligned_wide = {s1_smaller_sig, 3'b000, ALIGN_MAX'(0)} >> s1_align;
    align_sticky = |aligned_wide[ALIGN_MAX-1:0];

    // Fold the bits shifted out into the least significant bit
    aligned = aligned_wide[EXT_W+ALIGN_MAX-1:ALIGN_MAX] | EXT_W'(align_sticky);

    if (s1_sub) begin
      sum = {1'b0, s1_larger_sig, 3'b000} - {1'b0, aligned};
    end else begin
      sum = {1'b0, s1_larger_sig, 3'b000} + {1'b0, aligned};
    end
  end

  always_ff @(posedge clk) begin
    s2_sum       <= sum;
    s2_sign      <= s1_sign;
    s2_zero_sign <= s1_zero_sign;
    s2_exp       <= s1_exp;
    s2_rm        <= s1_rm;
    s2_nan       <= s1_nan;
    s2_inf       <= s1_inf;
    s2_inf_sign  <= s1_inf_sign;
  end

  // Normalize, round and pack (stage 3)

  logic  [      LZ_W-1:0] lead_zeros;
  logic  [  FP_EXP_W-1:0] norm_shift;
  logic  [     SUM_W-1:0] norm;
  logic  [EXP_WIDE_W-1:0] norm_exp;
  logic  [  FP_EXP_W-1:0] exp_field;
  logic                   round_lsb;
  logic                   round_guard;
  logic                   round_sticky;
  logic                   round_up;
  logic  [      FP_W-2:0] rounded;
  logic                   overflow;
  logic                   overflow_to_inf;
  fp32_t                  result;

  always_comb begin
    // Count leading zeros of the sum
    lead_zeros = LZ_W'(SUM_W);
    for (int i = 0; i < SUM_W; i++) begin
      if (s2_sum[i]) lead_zeros = LZ_W'(SUM_W - 1 - i);
    end

    // Stop the shift at the smallest exponent so that tiny results stay denormal
    norm_shift = (FP_EXP_W'(lead_zeros) > s2_exp) ? s2_exp : FP_EXP_W'(lead_zeros);
    norm = s2_sum << norm_shift;
    norm_exp = EXP_WIDE_W'(s2_exp) + EXP_WIDE_W'(1) - EXP_WIDE_W'(norm_shift);
    exp_field = norm[SUM_W-1] ? norm_exp[FP_EXP_W-1:0] : '0;

    // Round at bit 4 with guard bit 3 and sticky bits 2:0
    round_lsb = norm[4];
    round_guard = norm[3];
    round_sticky = |norm[2:0];
    unique case (s2_rm)
      RM_RNE: round_up = round_guard && (round_sticky || round_lsb);
      RM_RTZ: round_up = 1'b0;
      RM_RDN: round_up = s2_sign && (round_guard || round_sticky);
      RM_RUP: round_up = !s2_sign && (round_guard || round_sticky);
    endcase

    // Let the rounding carry ripple into the exponent field
    rounded = {exp_field, norm[SUM_W-2:4]} + (FP_W - 1)'(round_up);
    overflow = (norm_exp >= EXP_WIDE_W'(EXP_MAX)) || (rounded[FP_W-2:FP_MAN_W] == EXP_MAX);
    overflow_to_inf = (s2_rm == RM_RNE) || ((s2_rm == RM_RUP) && !s2_sign) ||
        ((s2_rm == RM_RDN) && s2_sign);

    if (s2_nan) begin
      result = FP_QNAN;
    end else if (s2_inf) begin
      result = {s2_inf_sign, FP_POS_INF[FP_W-2:0]};
    end else if (s2_sum == '0) begin
      result = {s2_zero_sign, {(FP_W - 1) {1'b0}}};
    end else if (overflow) begin
      result = overflow_to_inf ? {s2_sign, FP_POS_INF[FP_W-2:0]} : {s2_sign, FP_MAX[FP_W-2:0]};
    end else begin
      result = {s2_sign, rounded[FP_W-2:0]};
    end
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

endmodule
