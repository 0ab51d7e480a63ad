// FP32 reciprocal
module bhr_fp_rcp
  import bhr_pkg::*;
(
    input  logic  clk,
    input  fp32_t a,
    output fp32_t y,
    output logic  overflow
);

  localparam int SIG_W = FP_MAN_W + 1;
  localparam int LZ_W = 5;
  localparam int EXP_S_W = FP_EXP_W + 2;
  localparam int TABLE_SIZE = 1 << RCP_TABLE_BITS;
  localparam int TABLE_W = 16;
  localparam int TABLE_BASE = 257;

  // Each step is y' = y + floor(y d / 2^32) with d = e - 2^32. d stays small (d1 fits 25 bits with
  // its sign, d2 is below 2^16), so only the low bits of m y are formed.
  localparam int Y_W = 32;
  localparam int P_SHIFT = 23;
  localparam int Y_SHIFT = 32;
  localparam int SEED_SHIFT = P_SHIFT - TABLE_W;
  localparam int D1_W = 25;
  localparam int D2_W = 16;
  localparam int FIRST_W = SEED_SHIFT + D1_W + 1;
  localparam int SECOND_W = P_SHIFT + D2_W;

  // Pipeline depth after the first stage, holding sign, exponent and special cases
  localparam int CTL_STAGES = FP_RCP_LAT - 1;
  localparam logic signed [EXP_S_W-1:0] EXP_BASE = EXP_S_W'(2 * 127 - 1);
  localparam logic signed [EXP_S_W-1:0] EXP_INF = EXP_S_W'(255);

  typedef struct packed {
    logic                sign;
    logic [FP_EXP_W-1:0] exp;
    logic [FP_MAN_W-1:0] man;
  } fields_t;

  typedef enum logic [1:0] {
    KIND_FINITE = 2'd0,
    KIND_NAN    = 2'd1,
    KIND_ZERO   = 2'd2,
    KIND_INF    = 2'd3
  } kind_e;

  typedef struct packed {
    kind_e                     kind;
    logic                      sign;
    logic signed [EXP_S_W-1:0] exp;
    logic [1:0]                denorm_shift;
    logic                      exp_over;
  } ctl_t;

  // Seed table entry: 2^24 / (257 + 2i) rounded half up, evaluated at elaboration
  function automatic logic [TABLE_SIZE-1:0][TABLE_W-1:0] build_table();
    longint divisor;
    for (int i = 0; i < TABLE_SIZE; i++) begin
      divisor = longint'(TABLE_BASE) + longint'(2 * i);
      build_table[i] = TABLE_W'(((longint'(1) << 25) + divisor) / (2 * divisor));
    end
  endfunction

  localparam logic [TABLE_SIZE-1:0][TABLE_W-1:0] RCP_TABLE = build_table();

  ctl_t                      ctl_pipe  [CTL_STAGES];

  // Normalize the significand and look up the seed (stage 1)

  fields_t                   a_fields;
  logic        [   LZ_W-1:0] man_zeros;
  logic        [  SIG_W-1:0] sig;
  logic signed [EXP_S_W-1:0] rcp_exp;
  ctl_t                      ctl_in;

  logic        [  SIG_W-1:0] s1_sig;
  logic        [TABLE_W-1:0] s1_seed;

  always_comb begin
    a_fields  = a;

    // Count leading zeros of a denormal's fraction
    man_zeros = '0;
    for (int i = 0; i < FP_MAN_W; i++) begin
      if (a_fields.man[i]) man_zeros = LZ_W'(FP_MAN_W - 1 - i);
    end

    // Biased result exponent when the estimate lies in [0.5, 1)
    if (a_fields.exp == '0) begin
      sig     = {a_fields.man, 1'b0} << man_zeros;
      rcp_exp = EXP_BASE + EXP_S_W'(man_zeros);
    end else begin
      sig     = {1'b1, a_fields.man};
      rcp_exp = EXP_BASE - EXP_S_W'(a_fields.exp);
    end

    ctl_in.sign = a_fields.sign;
    ctl_in.exp = rcp_exp;
    ctl_in.exp_over = rcp_exp >= EXP_INF;

    // y2 lies in [2^31, 2^32), so the exponent before rounding is rcp_exp, never below -1, and a
    // denormal result needs a shift of one or two places
    if (rcp_exp < EXP_S_W'(1)) begin
      ctl_in.denorm_shift = (rcp_exp < EXP_S_W'(0)) ? 2'd2 : 2'd1;
    end else begin
      ctl_in.denorm_shift = 2'd0;
    end

    if (fp_is_nan(a)) begin
      ctl_in.kind = KIND_NAN;
    end else if (fp_is_zero(a)) begin
      ctl_in.kind = KIND_ZERO;
    end else if (fp_is_inf(a)) begin
      ctl_in.kind = KIND_INF;
    end else begin
      ctl_in.kind = KIND_FINITE;
    end
  end

  always_ff @(posedge clk) begin
    s1_sig      <= sig;
    s1_seed     <= RCP_TABLE[sig[SIG_W-2-:RCP_TABLE_BITS]];
    ctl_pipe[0] <= ctl_in;
    for (int i = 1; i < CTL_STAGES; i++) begin
      ctl_pipe[i] <= ctl_pipe[i-1];
    end
  end

  // Reduce the rows of m T to a sum and a carry word, y0 being T shifted up by 16 (stage 2)

  logic [TABLE_W-1:0][FIRST_W-1:0] seed_rows;
  logic [FIRST_W-1:0] seed_sum;
  logic [FIRST_W-1:0] seed_carry;

  logic [SIG_W-1:0] s2_sig;
  logic [TABLE_W-1:0] s2_seed;
  logic [FIRST_W-1:0] s2_seed_sum;
  logic [FIRST_W-1:0] s2_seed_carry;

  always_comb begin
    for (int i = 0; i < TABLE_W; i++) begin
      seed_rows[i] = s1_seed[i] ? FIRST_W'(s1_sig) << i : '0;
    end
  end

  bhr_fp_csa #(
      .ROWS (TABLE_W),
      .WIDTH(FIRST_W)
  ) u_seed_csa (
      .rows (seed_rows),
      .sum  (seed_sum),
      .carry(seed_carry)
  );

  always_ff @(posedge clk) begin
    s2_sig        <= s1_sig;
    s2_seed       <= s1_seed;
    s2_seed_sum   <= seed_sum;
    s2_seed_carry <= seed_carry;
  end

  // Form d1 = 2^32 - floor(m y0 / 2^23) as the floor of (2^7 - 1 - m T) / 2^7 (stage 3)

  logic [SIG_W-1:0] s3_sig;
  logic [TABLE_W-1:0] s3_seed;
  logic [D1_W-2:0] s3_seed_neg;
  logic [D1_W-1:0] s3_d1;

  // Negate T here for the row of the sign bit of d1
  always_ff @(posedge clk) begin
    s3_sig <= s2_sig;
    s3_seed <= s2_seed;
    s3_seed_neg <= (D1_W - 1)'(0) - (D1_W - 1)'(s2_seed);
    s3_d1 <= D1_W'((FIRST_W'((1 << SEED_SHIFT) - 1) - s2_seed_sum - s2_seed_carry) >> SEED_SHIFT);
  end

  // Reduce y0 and the rows of T d1 to a sum and a carry word, the sign bit of d1 weighing -2^24
  // (stage 4)

  localparam int FIRST_SUM_W = TABLE_W + Y_SHIFT;
  localparam int FIRST_ROWS = D1_W + 1;

  logic [FIRST_ROWS-1:0][FIRST_SUM_W-1:0] first_rows;
  logic [FIRST_SUM_W-1:0] first_sum_word;
  logic [FIRST_SUM_W-1:0] first_carry_word;

  logic [SIG_W-1:0] s4_sig;
  logic [FIRST_SUM_W-1:0] s4_sum;
  logic [FIRST_SUM_W-1:0] s4_carry;

  always_comb begin
    for (int i = 0; i < D1_W - 1; i++) begin
      first_rows[i] = s3_d1[i] ? FIRST_SUM_W'(s3_seed) << i : '0;
    end
    first_rows[D1_W-1] = s3_d1[D1_W-1] ? FIRST_SUM_W'(s3_seed_neg) << (D1_W - 1) : '0;
    first_rows[D1_W] = FIRST_SUM_W'(s3_seed) << Y_SHIFT;
  end

  bhr_fp_csa #(
      .ROWS (FIRST_ROWS),
      .WIDTH(FIRST_SUM_W)
  ) u_first_csa (
      .rows (first_rows),
      .sum  (first_sum_word),
      .carry(first_carry_word)
  );

  always_ff @(posedge clk) begin
    s4_sig   <= s3_sig;
    s4_sum   <= first_sum_word;
    s4_carry <= first_carry_word;
  end

  // Add y1 = T 2^16 + floor(T d1 / 2^16), below 2^32 for every significand (stage 5)

  // The low bits of the sum only carry into the estimate
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIRST_SUM_W-1:0] first_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SIG_W-1:0] s5_sig;
  logic [Y_W-1:0] s5_est;

  // The sum stays below 2^48, so the words may wrap at that width
  bhr_fp_prefix_add #(
      .WIDTH(FIRST_SUM_W)
  ) u_first_add (
      .a       (s4_sum),
      .b       (s4_carry),
      .carry_in(1'b0),
      .sum     (first_sum)
  );

  always_ff @(posedge clk) begin
    s5_sig <= s4_sig;
    s5_est <= first_sum[FIRST_SUM_W-1-:Y_W];
  end

  // Reduce the rows of m y1 below bit 39 to a sum and a carry word (stage 6)

  logic [SIG_W-1:0][SECOND_W-1:0] check_rows;
  logic [SECOND_W-1:0] check_sum;
  logic [SECOND_W-1:0] check_carry;

  logic [Y_W-1:0] s6_est;
  logic [SECOND_W-1:0] s6_check_sum;
  logic [SECOND_W-1:0] s6_check_carry;

  always_comb begin
    for (int i = 0; i < SIG_W; i++) begin
      check_rows[i] = s5_sig[i] ? SECOND_W'(s5_est) << i : '0;
    end
  end

  bhr_fp_csa #(
      .ROWS (SIG_W),
      .WIDTH(SECOND_W)
  ) u_check_csa (
      .rows (check_rows),
      .sum  (check_sum),
      .carry(check_carry)
  );

  always_ff @(posedge clk) begin
    s6_est         <= s5_est;
    s6_check_sum   <= check_sum;
    s6_check_carry <= check_carry;
  end

  // Form d2 = 2^32 - floor(m y1 / 2^23) from the low bits of m y1 (stage 7)

  logic [ Y_W-1:0] s7_est;
  logic [D2_W-1:0] s7_d2;

  always_ff @(posedge clk) begin
    s7_est <= s6_est;
    s7_d2 <= D2_W'((SECOND_W'((1 << P_SHIFT) - 1) - s6_check_sum - s6_check_carry) >> P_SHIFT);
  end

  // Reduce y1 2^32 and the rows of y1 * d2 to a sum and a carry word (stage 8)

  localparam int SECOND_SUM_W = Y_W + Y_SHIFT;
  localparam int ROWS = D2_W + 1;

  logic [ROWS-1:0][SECOND_SUM_W-1:0] second_rows;
  logic [SECOND_SUM_W-1:0] second_sum_word;
  logic [SECOND_SUM_W-1:0] second_carry_word;

  logic [SECOND_SUM_W-1:0] s8_sum;
  logic [SECOND_SUM_W-1:0] s8_carry;

  always_comb begin
    second_rows[D2_W] = SECOND_SUM_W'(s7_est) << Y_SHIFT;
    for (int bit_index = 0; bit_index < D2_W; bit_index++) begin
      second_rows[bit_index] = s7_d2[bit_index] ? SECOND_SUM_W'(s7_est) << bit_index : '0;
    end
  end

  bhr_fp_csa #(
      .ROWS (ROWS),
      .WIDTH(SECOND_SUM_W)
  ) u_second_csa (
      .rows (second_rows),
      .sum  (second_sum_word),
      .carry(second_carry_word)
  );

  always_ff @(posedge clk) begin
    s8_sum   <= second_sum_word;
    s8_carry <= second_carry_word;
  end

  // Add y2 = y1 + floor(y1 d2 / 2^32), which lies in [2^31, 2^32) (stage 9)

  // The low half of the sum only carries into the estimate
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SECOND_SUM_W-1:0] second_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Y_W-1:0] s9_est;

  // The sum stays below 2^64, so the words may wrap at that width
  bhr_fp_prefix_add #(
      .WIDTH(SECOND_SUM_W)
  ) u_second_add (
      .a       (s8_sum),
      .b       (s8_carry),
      .carry_in(1'b0),
      .sum     (second_sum)
  );

  always_ff @(posedge clk) begin
    s9_est <= second_sum[SECOND_SUM_W-1-:Y_W];
  end

  // Shift a denormal result, round to nearest even and pack (stage 10)

  localparam int ROUND_POS = Y_W - SIG_W;
  localparam int SHIFTS = 3;

  ctl_t                 ctl;
  logic  [   Y_W+2-1:0] denorm_wide;
  logic  [     Y_W-1:0] est_final;
  logic  [FP_EXP_W-1:0] exp_field;
  logic                 round_up;
  logic                 round_up_normal;
  logic  [    FP_W-2:0] rounded_by_shift[SHIFTS];
  logic  [    FP_W-2:0] rounded;
  logic                 too_big;
  fp32_t                result;
  logic                 result_overflow;

  // Round for every denormal shift at once, so that the shift selects a rounded word last
  always_comb begin
    ctl = ctl_pipe[CTL_STAGES-1];

    for (int shift = 0; shift < SHIFTS; shift++) begin
      denorm_wide = {s9_est, 2'b00} >> shift;
      est_final = denorm_wide[Y_W+1:2];
      exp_field = est_final[Y_W-1] ? ctl.exp[FP_EXP_W-1:0] : '0;
      round_up = est_final[ROUND_POS-1] &&
          (est_final[ROUND_POS] || (|est_final[ROUND_POS-2:0]) || (|denorm_wide[1:0]));
      rounded_by_shift[shift] = {exp_field, est_final[Y_W-2:ROUND_POS]} + (FP_W - 1)'(round_up);
      if (shift == 0) round_up_normal = round_up;
    end

    unique case (ctl.denorm_shift)
      2'd1:    rounded = rounded_by_shift[1];
      2'd2:    rounded = rounded_by_shift[2];
      default: rounded = rounded_by_shift[0];
    endcase

    // Rounding overflows only from the largest finite exponent with an all-ones fraction, and a
    // denormal result rounds up to the smallest normal at most
    too_big = ctl.exp_over || ((ctl.denorm_shift == 2'd0) && s9_est[Y_W-1] &&
        (ctl.exp == EXP_INF - 1) && (&s9_est[Y_W-2:ROUND_POS]) && round_up_normal);

    result_overflow = 1'b0;
    unique case (ctl.kind)
      KIND_NAN:  result = FP_QNAN;
      KIND_ZERO: result = {ctl.sign, FP_POS_INF[FP_W-2:0]};
      KIND_INF:  result = {ctl.sign, {(FP_W - 1) {1'b0}}};
      default: begin
        if (too_big) begin
          result = {ctl.sign, FP_POS_INF[FP_W-2:0]};
          result_overflow = 1'b1;
        end else begin
          result = {ctl.sign, rounded[FP_W-2:0]};
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    y        <= result;
    overflow <= result_overflow;
  end

endmodule
