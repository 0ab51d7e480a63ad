// FP32 adder
module bhr_fp_add
  import bhr_pkg::*;
(
    input  logic        clk,
    input  fp32_t       a,
    input  fp32_t       b,
    // Tied to a constant by every instance, so the stages read it without a copy and no stage
    // holds an unknown mode before the first operation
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
  localparam int MAG_W = FP_W - 1;
  localparam logic [FP_EXP_W-1:0] EXP_MAX = '1;

  typedef struct packed {
    logic                sign;
    logic [FP_EXP_W-1:0] exp;
    logic [FP_MAN_W-1:0] man;
  } fields_t;

  // A shift drops a set bit exactly when it exceeds the trailing zeros of the extended significand,
  // so the sticky bit is a compare that runs beside the shifter
  function automatic logic [EXT_W-1:0] align(logic [SIG_W-1:0] sig, logic [ALIGN_W-1:0] shift);
    logic [ALIGN_W+1:0] trailing;
    logic               sticky;
    trailing = (ALIGN_W + 2)'(ALIGN_MAX + 1);
    for (int i = SIG_W - 1; i >= 0; i--) begin
      if (sig[i]) trailing = (ALIGN_W + 2)'(i + 3);
    end
    sticky = trailing < (ALIGN_W + 2)'(shift);

    // Fold the bits shifted out into the least significant bit
    align  = ({sig, 3'b000} >> shift) | EXT_W'(sticky);
  endfunction

  function automatic logic [ALIGN_W-1:0] align_limit(logic [FP_EXP_W-1:0] diff);
    align_limit = (diff > FP_EXP_W'(ALIGN_MAX)) ? ALIGN_W'(ALIGN_MAX) : diff[ALIGN_W-1:0];
  endfunction

  // Order the operands by magnitude and align the smaller one (stage 1)

  fields_t                a_fields;
  fields_t                b_fields;
  logic                   swap;
  logic                   a_nan;
  logic                   b_nan;
  logic                   a_inf;
  logic                   b_inf;
  logic    [FP_EXP_W-1:0] a_exp;
  logic    [FP_EXP_W-1:0] b_exp;
  logic    [   SIG_W-1:0] a_sig;
  logic    [   SIG_W-1:0] b_sig;
  logic    [   SIG_W-1:0] a_shift_sig;
  logic    [   SIG_W-1:0] b_shift_sig;
  logic    [FP_EXP_W-1:0] exp_ab;
  logic    [FP_EXP_W-1:0] exp_ba;
  // Only the borrows and the low bits of the differences are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [     MAG_W:0] mag_diff;
  logic    [  FP_EXP_W:0] exp_diff_ab;
  logic    [  FP_EXP_W:0] exp_diff_ba;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   exp_ge;
  logic                   exp_eq;
  logic    [   EXT_W-1:0] shifted;

  logic                   s1_sign;
  logic                   s1_sub;
  logic                   s1_zero_sign;
  logic    [FP_EXP_W-1:0] s1_exp;
  logic    [   SIG_W-1:0] s1_larger_sig;
  logic    [   EXT_W-1:0] s1_aligned;
  logic                   s1_nan;
  logic                   s1_inf;
  logic                   s1_inf_sign;

  always_comb begin
    a_fields = a;
    b_fields = b;
    a_nan = fp_is_nan(a);
    b_nan = fp_is_nan(b);
    a_inf = fp_is_inf(a);
    b_inf = fp_is_inf(b);

    // Treat denormals as exponent 1 without the hidden bit
    a_exp = (a_fields.exp == '0) ? FP_EXP_W'(1) : a_fields.exp;
    b_exp = (b_fields.exp == '0) ? FP_EXP_W'(1) : b_fields.exp;
    a_sig = {a_fields.exp != '0, a_fields.man};
    b_sig = {b_fields.exp != '0, b_fields.man};

    // Align the operand of the lower exponent while the magnitudes are compared. Only equal
    // exponents need the full compare, and they need no shift. The shifts come straight from the
    // exponent fields, so a denormal is shifted with its significand doubled.
    a_shift_sig = (a_fields.exp != '0) ? a_sig : {a_fields.man, 1'b0};
    b_shift_sig = (b_fields.exp != '0) ? b_sig : {b_fields.man, 1'b0};
    swap = mag_diff[MAG_W];
    exp_ab = exp_diff_ab[FP_EXP_W-1:0];
    exp_ba = exp_diff_ba[FP_EXP_W-1:0];
    exp_ge = !exp_diff_ab[FP_EXP_W];
    exp_eq = a_exp == b_exp;
    shifted = exp_ge ? align(b_shift_sig, align_limit(exp_ab)) :
        align(a_shift_sig, align_limit(exp_ba));
  end

  // Subtract in prefix adders, whose borrows order the magnitudes and the exponents early
  bhr_fp_prefix_add #(
      .WIDTH(MAG_W + 1)
  ) u_mag_sub (
      .a       ({1'b0, a[MAG_W-1:0]}),
      .b       ({1'b1, ~b[MAG_W-1:0]}),
      .carry_in(1'b1),
      .sum     (mag_diff)
  );

  bhr_fp_prefix_add #(
      .WIDTH(EXP_WIDE_W)
  ) u_exp_sub_ab (
      .a       ({1'b0, a_fields.exp}),
      .b       ({1'b1, ~b_fields.exp}),
      .carry_in(1'b1),
      .sum     (exp_diff_ab)
  );

  bhr_fp_prefix_add #(
      .WIDTH(EXP_WIDE_W)
  ) u_exp_sub_ba (
      .a       ({1'b0, b_fields.exp}),
      .b       ({1'b1, ~a_fields.exp}),
      .carry_in(1'b1),
      .sum     (exp_diff_ba)
  );

  always_ff @(posedge clk) begin
    s1_sign <= swap ? b_fields.sign : a_fields.sign;
    s1_sub <= a_fields.sign ^ b_fields.sign;
    s1_zero_sign <= (a_fields.sign == b_fields.sign) ? a_fields.sign : (rm == RM_RDN);
    s1_exp <= exp_ge ? a_exp : b_exp;
    s1_larger_sig <= swap ? b_sig : a_sig;
    s1_aligned <= exp_eq ? {swap ? a_sig : b_sig, 3'b000} : shifted;
    s1_nan <= a_nan || b_nan || (a_inf && b_inf && (a_fields.sign != b_fields.sign));
    s1_inf <= a_inf || b_inf;
    s1_inf_sign <= a_inf ? a_fields.sign : b_fields.sign;
  end

  // Add and count the leading zeros of the sum (stage 2)

  logic [   SUM_W-1:0] sum;
  logic [   SUM_W-1:0] marked;
  logic [    LZ_W-1:0] lead_zeros;

  logic [   SUM_W-1:0] s2_sum;
  logic [    LZ_W-1:0] s2_shift;
  logic                s2_sign;
  logic                s2_zero_sign;
  logic [FP_EXP_W-1:0] s2_exp;
  logic                s2_nan;
  logic                s2_inf;
  logic                s2_inf_sign;

  always_comb begin
    if (s1_sub) begin
      sum = {1'b0, s1_larger_sig, 3'b000} - {1'b0, s1_aligned};
    end else begin
      sum = {1'b0, s1_larger_sig, 3'b000} + {1'b0, s1_aligned};
    end

    // Stop the shift at the smallest exponent so that tiny results stay denormal. A marker
    // bit at the exponent limits the count to the exponent.
    marked = sum | ({1'b1, (SUM_W - 1)'(0)} >> s1_exp);
    lead_zeros = LZ_W'(SUM_W);
    for (int i = 0; i < SUM_W; i++) begin
      if (marked[i]) lead_zeros = LZ_W'(SUM_W - 1 - i);
    end
  end

  always_ff @(posedge clk) begin
    s2_sum       <= sum;
    s2_shift     <= lead_zeros;
    s2_sign      <= s1_sign;
    s2_zero_sign <= s1_zero_sign;
    s2_exp       <= s1_exp;
    s2_nan       <= s1_nan;
    s2_inf       <= s1_inf;
    s2_inf_sign  <= s1_inf_sign;
  end

  // Normalize, round and pack (stage 3)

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
    norm = s2_sum << s2_shift;
    norm_exp = EXP_WIDE_W'(s2_exp) + EXP_WIDE_W'(1) - EXP_WIDE_W'(s2_shift);
    exp_field = norm[SUM_W-1] ? norm_exp[FP_EXP_W-1:0] : '0;

    // Round at bit 4 with guard bit 3 and sticky bits 2:0
    round_lsb = norm[4];
    round_guard = norm[3];
    round_sticky = |norm[2:0];
    unique case (rm)
      RM_RNE: round_up = round_guard && (round_sticky || round_lsb);
      RM_RTZ: round_up = 1'b0;
      RM_RDN: round_up = s2_sign && (round_guard || round_sticky);
      RM_RUP: round_up = !s2_sign && (round_guard || round_sticky);
    endcase

    // Rounding overflows only from the largest finite exponent with an all-ones fraction, which is
    // checked beside the increment
    overflow = (norm_exp >= EXP_WIDE_W'(EXP_MAX)) || (norm[SUM_W-1] &&
        (norm_exp == EXP_WIDE_W'(EXP_MAX - 1)) && (&norm[SUM_W-2:4]) && round_up);
    overflow_to_inf = (rm == RM_RNE) || ((rm == RM_RUP) && !s2_sign) || ((rm == RM_RDN) && s2_sign);
  end

  // Let the rounding carry ripple into the exponent field
  bhr_fp_prefix_add #(
      .WIDTH(FP_W - 1)
  ) u_round_add (
      .a       ({exp_field, norm[SUM_W-2:4]}),
      .b       ('0),
      .carry_in(round_up),
      .sum     (rounded)
  );

  always_comb begin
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
