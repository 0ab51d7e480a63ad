// FP32 multiplier
module bhr_fp_mul
  import bhr_pkg::*;
(
    input  logic  clk,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t y
);

  localparam int SIG_W = FP_MAN_W + 1;
  localparam int PROD_W = 2 * SIG_W;
  localparam int LZ_W = 5;
  localparam int SHIFT_W = 6;
  localparam int SHIFT_MAX = (1 << SHIFT_W) - 1;
  localparam int EXP_S_W = FP_EXP_W + 2;
  localparam int EXP_BIAS = 127;
  localparam logic signed [EXP_S_W-1:0] EXP_INF = EXP_S_W'(255);

  typedef struct packed {
    logic                sign;
    logic [FP_EXP_W-1:0] exp;
    logic [FP_MAN_W-1:0] man;
  } fields_t;

  function automatic logic [LZ_W-1:0] lead_zeros(logic [SIG_W-1:0] value);
    lead_zeros = LZ_W'(SIG_W);
    for (int i = 0; i < SIG_W; i++) begin
      if (value[i]) lead_zeros = LZ_W'(SIG_W - 1 - i);
    end
  endfunction

  // Reduce the partial products to a sum and a carry word, and add the exponents (stage 1)

  fields_t                   a_fields;
  fields_t                   b_fields;
  logic        [  SIG_W-1:0] a_sig;
  logic        [  SIG_W-1:0] b_sig;
  logic        [  SIG_W-1:0][PROD_W-1:0] rows;
  logic        [ PROD_W-1:0] part_sum;
  logic        [ PROD_W-1:0] part_carry;
  logic                      a_zero;
  logic                      b_zero;
  logic                      a_inf;
  logic                      b_inf;

  logic        [ PROD_W-1:0] s1_sum;
  logic        [ PROD_W-1:0] s1_carry;
  logic        [     LZ_W:0] s1_lz_sum;
  logic signed [EXP_S_W-1:0] s1_exp;
  logic                      s1_sign;
  logic                      s1_nan;
  logic                      s1_inf;
  logic                      s1_zero;

  always_comb begin
    a_fields = a;
    b_fields = b;
    a_sig    = {a_fields.exp != '0, a_fields.man};
    b_sig    = {b_fields.exp != '0, b_fields.man};
    a_zero   = fp_is_zero(a);
    b_zero   = fp_is_zero(b);
    a_inf    = fp_is_inf(a);
    b_inf    = fp_is_inf(b);
    for (int i = 0; i < SIG_W; i++) begin
      rows[i] = b_sig[i] ? PROD_W'(a_sig) << i : '0;
    end
  end

  bhr_fp_csa #(
      .ROWS (SIG_W),
      .WIDTH(PROD_W)
  ) u_csa (
      .rows (rows),
      .sum  (part_sum),
      .carry(part_carry)
  );

  always_ff @(posedge clk) begin
    s1_sum   <= part_sum;
    s1_carry <= part_carry;
    s1_lz_sum <= {1'b0, lead_zeros(a_sig)} + {1'b0, lead_zeros(b_sig)};

    // Biased exponent of the product when its leading one sits at the top bit
    s1_exp <= EXP_S_W'((a_fields.exp == '0) ? 1 : a_fields.exp) +
        EXP_S_W'((b_fields.exp == '0) ? 1 : b_fields.exp) - EXP_S_W'(EXP_BIAS - 1);

    s1_sign <= a_fields.sign ^ b_fields.sign;
    s1_nan <= fp_is_nan(a) || fp_is_nan(b) || (a_inf && b_zero) || (a_zero && b_inf);
    s1_inf <= a_inf || b_inf;
    s1_zero <= a_zero || b_zero;
  end

  // Add the two words and choose the shift (stage 2)

  logic        [ PROD_W-1:0] product;
  logic                      right;
  logic        [SHIFT_W-1:0] left_shift;
  logic        [SHIFT_W-1:0] right_shift;
  logic signed [EXP_S_W-1:0] shifted_exp;
  logic signed [EXP_S_W-1:0] lz_sum;

  logic        [ PROD_W-1:0] s2_product;
  logic                      s2_right;
  logic        [SHIFT_W-1:0] s2_shift;
  logic signed [EXP_S_W-1:0] s2_exp;
  logic                      s2_sign;
  logic                      s2_nan;
  logic                      s2_inf;
  logic                      s2_zero;

  bhr_fp_prefix_add #(
      .WIDTH(PROD_W)
  ) u_product_add (
      .a       (s1_sum),
      .b       (s1_carry),
      .carry_in(1'b0),
      .sum     (product)
  );

  always_comb begin

    // Shift left by the operands' leading zeros, but never below the smallest exponent
    lz_sum = EXP_S_W'(s1_lz_sum);
    right  = s1_exp < EXP_S_W'(1);
    if (right) begin
      left_shift = '0;
      right_shift = (s1_exp < EXP_S_W'(1 - SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) :
          SHIFT_W'(EXP_S_W'(1) - s1_exp);
      shifted_exp = EXP_S_W'(1);
    end else begin
      right_shift = '0;
      left_shift = (lz_sum > s1_exp - EXP_S_W'(1)) ? SHIFT_W'(s1_exp - EXP_S_W'(1)) :
          SHIFT_W'(s1_lz_sum);
      shifted_exp = s1_exp - EXP_S_W'(left_shift);
    end
  end

  always_ff @(posedge clk) begin
    s2_product <= product;
    s2_right   <= right;
    s2_shift   <= right ? right_shift : left_shift;
    s2_exp     <= shifted_exp;
    s2_sign    <= s1_sign;
    s2_nan     <= s1_nan;
    s2_inf     <= s1_inf;
    s2_zero    <= s1_zero;
  end

  // Shift the product and normalize it (stage 3)

  logic        [PROD_W+SHIFT_MAX-1:0] right_wide;
  logic        [          PROD_W-1:0] shifted;
  logic                               shift_sticky;
  logic        [          PROD_W-1:0] norm;
  logic signed [         EXP_S_W-1:0] norm_exp;

  logic        [          PROD_W-1:0] s3_norm;
  logic signed [         EXP_S_W-1:0] s3_exp;
  logic                               s3_sticky;
  logic                               s3_sign;
  logic                               s3_nan;
  logic                               s3_inf;
  logic                               s3_zero;

  always_comb begin
    right_wide = {s2_product, SHIFT_MAX'(0)} >> s2_shift;
    if (s2_right) begin
      shifted = right_wide[PROD_W+SHIFT_MAX-1:SHIFT_MAX];
      shift_sticky = |right_wide[SHIFT_MAX-1:0];
    end else begin
      shifted = s2_product << s2_shift;
      shift_sticky = 1'b0;
    end

    // The operands' leading zeros can miss the product's by one
    if (!shifted[PROD_W-1] && (s2_exp > EXP_S_W'(1))) begin
      norm = shifted << 1;
      norm_exp = s2_exp - EXP_S_W'(1);
    end else begin
      norm = shifted;
      norm_exp = s2_exp;
    end
  end

  always_ff @(posedge clk) begin
    s3_norm   <= norm;
    s3_exp    <= norm_exp;
    s3_sticky <= shift_sticky;
    s3_sign   <= s2_sign;
    s3_nan    <= s2_nan;
    s3_inf    <= s2_inf;
    s3_zero   <= s2_zero;
  end

  // Round and pack (stage 4)

  logic  [FP_EXP_W-1:0] exp_field;
  logic                 round_up;
  logic  [    FP_W-2:0] rounded;
  logic                 overflow;
  fp32_t                result;

  always_comb begin
    exp_field = s3_norm[PROD_W-1] ? s3_exp[FP_EXP_W-1:0] : '0;

    // Round to nearest even at bit 24. Rounding overflows only from the largest finite exponent
    // with an all-ones fraction, which is checked beside the increment.
    round_up  = s3_norm[SIG_W-1] && (s3_norm[SIG_W] || (|s3_norm[SIG_W-2:0]) || s3_sticky);
    rounded   = {exp_field, s3_norm[PROD_W-2:SIG_W]} + (FP_W - 1)'(round_up);
    overflow  = s3_norm[PROD_W-1] && ((s3_exp >= EXP_INF) ||
        ((s3_exp == EXP_INF - 1) && (&s3_norm[PROD_W-2:SIG_W]) && round_up));

    if (s3_nan) begin
      result = FP_QNAN;
    end else if (s3_inf) begin
      result = {s3_sign, FP_POS_INF[FP_W-2:0]};
    end else if (s3_zero) begin
      result = {s3_sign, {(FP_W - 1) {1'b0}}};
    end else if (overflow) begin
      result = {s3_sign, FP_POS_INF[FP_W-2:0]};
    end else begin
      result = {s3_sign, rounded[FP_W-2:0]};
    end
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

endmodule
