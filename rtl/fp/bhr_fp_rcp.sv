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
  localparam int HALF_W = SIG_W / 2;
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
  localparam int D1_LO_W = 12;
  localparam int D1_HI_W = D1_W - D1_LO_W;
  localparam int D2_W = 16;
  localparam int D2_LO_W = 8;
  localparam int FIRST_W = SEED_SHIFT + D1_W + 1;
  localparam int SECOND_W = P_SHIFT + D2_W;
  localparam int Y_LO_W = 12;
  localparam int Y_MID_W = 12;
  localparam int Y_TOP_W = Y_W - Y_LO_W - Y_MID_W;
  localparam int TOP_KEEP_W = SECOND_W - HALF_W - Y_LO_W - Y_MID_W;

  // Pipeline depth after the first stage, holding sign, exponent and special cases
  localparam int CTL_STAGES = FP_RCP_LAT - 1;
  localparam logic [FP_EXP_W-1:0] EXP_MAX = '1;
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

  // Multiply m by the seed, y0 being the seed shifted up by 16 (stage 2)

  logic [SIG_W-1:0] s2_sig;
  logic [TABLE_W-1:0] s2_seed;
  logic [HALF_W+TABLE_W-1:0] s2_seed_hi;
  logic [HALF_W+TABLE_W-1:0] s2_seed_lo;

  always_ff @(posedge clk) begin
    s2_sig     <= s1_sig;
    s2_seed    <= s1_seed;
    s2_seed_hi <= s1_sig[SIG_W-1:HALF_W] * s1_seed;
    s2_seed_lo <= s1_sig[HALF_W-1:0] * s1_seed;
  end

  // Form d1 = 2^32 - floor(m y0 / 2^23) as the floor of (2^7 - 1 - m T) / 2^7 (stage 3)

  logic [SIG_W-1:0] s3_sig;
  logic [TABLE_W-1:0] s3_seed;
  logic [D1_W-1:0] s3_d1;

  always_ff @(posedge clk) begin
    s3_sig <= s2_sig;
    s3_seed <= s2_seed;
    s3_d1 <= D1_W'((FIRST_W'((1 << SEED_SHIFT) - 1) - (FIRST_W'(s2_seed_hi) << HALF_W) -
        FIRST_W'(s2_seed_lo)) >> SEED_SHIFT);
  end

  // Multiply the seed by d1, whose upper part carries the sign (stage 4)

  logic        [          SIG_W-1:0] s4_sig;
  logic        [        TABLE_W-1:0] s4_seed;
  logic signed [  TABLE_W+D1_HI_W:0] s4_first_hi;
  logic        [TABLE_W+D1_LO_W-1:0] s4_first_lo;

  always_ff @(posedge clk) begin
    s4_sig      <= s3_sig;
    s4_seed     <= s3_seed;
    s4_first_hi <= $signed({1'b0, s3_seed}) * $signed(s3_d1[D1_W-1:D1_LO_W]);
    s4_first_lo <= s3_seed * s3_d1[D1_LO_W-1:0];
  end

  // Sum y1 = T 2^16 + floor(T d1 / 2^16), below 2^32 for every significand (stage 5)

  localparam int FIRST_SUM_W = TABLE_W + Y_SHIFT;

  logic [FIRST_SUM_W-1:0] first_hi_wide;
  logic [SIG_W-1:0] s5_sig;
  logic [Y_W-1:0] s5_est;

  always_comb begin
    first_hi_wide = {
      {(FIRST_SUM_W - $bits(s4_first_hi)) {s4_first_hi[$bits(s4_first_hi)-1]}}, s4_first_hi
    };
  end

  always_ff @(posedge clk) begin
    s5_sig <= s4_sig;
    s5_est <= Y_W'(((FIRST_SUM_W'(s4_seed) << Y_SHIFT) + (first_hi_wide << D1_LO_W) +
        FIRST_SUM_W'(s4_first_lo)) >> (FIRST_SUM_W - Y_W));
  end

  // Form the partial products of m * y1 that reach bit 38 (stage 6)

  logic [Y_W-1:0] s6_est;
  logic [HALF_W+Y_LO_W-1:0] s6_prod_ll;
  logic [HALF_W+Y_MID_W-1:0] s6_prod_lm;
  logic [HALF_W+Y_TOP_W-1:0] s6_prod_lt;
  logic [HALF_W+Y_LO_W-1:0] s6_prod_hl;
  logic [HALF_W+Y_MID_W-1:0] s6_prod_hm;
  logic [TOP_KEEP_W-1:0] s6_prod_ht;

  always_ff @(posedge clk) begin
    s6_est     <= s5_est;
    s6_prod_ll <= s5_sig[HALF_W-1:0] * s5_est[Y_LO_W-1:0];
    s6_prod_lm <= s5_sig[HALF_W-1:0] * s5_est[Y_LO_W+:Y_MID_W];
    s6_prod_lt <= s5_sig[HALF_W-1:0] * s5_est[Y_W-1-:Y_TOP_W];
    s6_prod_hl <= s5_sig[SIG_W-1:HALF_W] * s5_est[Y_LO_W-1:0];
    s6_prod_hm <= s5_sig[SIG_W-1:HALF_W] * s5_est[Y_LO_W+:Y_MID_W];
    s6_prod_ht <= TOP_KEEP_W'(s5_sig[HALF_W+:TOP_KEEP_W] * s5_est[Y_LO_W+Y_MID_W+:TOP_KEEP_W]);
  end

  // Form d2 = 2^32 - floor(m y1 / 2^23) from the low bits of m y1 (stage 7)

  logic [ Y_W-1:0] s7_est;
  logic [D2_W-1:0] s7_d2;

  always_ff @(posedge clk) begin
    s7_est <= s6_est;
    s7_d2 <= D2_W'((SECOND_W'((1 << P_SHIFT) - 1) - SECOND_W'(s6_prod_ll) -
        (SECOND_W'(s6_prod_lm) << Y_LO_W) - (SECOND_W'(s6_prod_hl) << HALF_W) -
        (SECOND_W'(s6_prod_lt) << (Y_LO_W + Y_MID_W)) -
        (SECOND_W'(s6_prod_hm) << (HALF_W + Y_LO_W)) -
        (SECOND_W'(s6_prod_ht) << (HALF_W + Y_LO_W + Y_MID_W))) >> P_SHIFT);
  end

  // Form the partial products of y1 * d2 (stage 8)

  logic [Y_W-1:0] s8_est;
  logic [Y_LO_W+D2_LO_W-1:0] s8_prod_ll;
  logic [Y_LO_W+D2_LO_W-1:0] s8_prod_lh;
  logic [Y_MID_W+D2_LO_W-1:0] s8_prod_ml;
  logic [Y_MID_W+D2_LO_W-1:0] s8_prod_mh;
  logic [Y_TOP_W+D2_LO_W-1:0] s8_prod_tl;
  logic [Y_TOP_W+D2_LO_W-1:0] s8_prod_th;

  always_ff @(posedge clk) begin
    s8_est     <= s7_est;
    s8_prod_ll <= s7_est[Y_LO_W-1:0] * s7_d2[D2_LO_W-1:0];
    s8_prod_lh <= s7_est[Y_LO_W-1:0] * s7_d2[D2_W-1:D2_LO_W];
    s8_prod_ml <= s7_est[Y_LO_W+:Y_MID_W] * s7_d2[D2_LO_W-1:0];
    s8_prod_mh <= s7_est[Y_LO_W+:Y_MID_W] * s7_d2[D2_W-1:D2_LO_W];
    s8_prod_tl <= s7_est[Y_W-1-:Y_TOP_W] * s7_d2[D2_LO_W-1:0];
    s8_prod_th <= s7_est[Y_W-1-:Y_TOP_W] * s7_d2[D2_W-1:D2_LO_W];
  end

  // Sum y2 = y1 + floor(y1 d2 / 2^32), which lies in [2^31, 2^32) (stage 9)

  localparam int SECOND_SUM_W = Y_W + Y_SHIFT;

  logic [Y_W-1:0] s9_est;

  always_ff @(posedge clk) begin
    s9_est <= Y_W'(((SECOND_SUM_W'(s8_est) << Y_SHIFT) + SECOND_SUM_W'(s8_prod_ll) +
        (SECOND_SUM_W'(s8_prod_lh) << D2_LO_W) + (SECOND_SUM_W'(s8_prod_ml) << Y_LO_W) +
        (SECOND_SUM_W'(s8_prod_mh) << (Y_LO_W + D2_LO_W)) +
        (SECOND_SUM_W'(s8_prod_tl) << (Y_LO_W + Y_MID_W)) +
        (SECOND_SUM_W'(s8_prod_th) << (Y_LO_W + Y_MID_W + D2_LO_W))) >> Y_SHIFT);
  end

  // Shift a denormal result, round to nearest even and pack (stage 10)

  localparam int ROUND_POS = Y_W - SIG_W;

  ctl_t                 ctl;
  logic  [   Y_W+2-1:0] denorm_wide;
  logic  [     Y_W-1:0] est_final;
  logic  [FP_EXP_W-1:0] exp_field;
  logic                 round_up;
  logic  [    FP_W-2:0] rounded;
  logic                 too_big;
  fp32_t                result;
  logic                 result_overflow;

  always_comb begin
    ctl = ctl_pipe[CTL_STAGES-1];

    denorm_wide = {s9_est, 2'b00} >> ctl.denorm_shift;
    est_final = denorm_wide[Y_W+1:2];
    exp_field = est_final[Y_W-1] ? ctl.exp[FP_EXP_W-1:0] : '0;

    round_up = est_final[ROUND_POS-1] &&
        (est_final[ROUND_POS] || (|est_final[ROUND_POS-2:0]) || (|denorm_wide[1:0]));
    rounded = {exp_field, est_final[Y_W-2:ROUND_POS]} + (FP_W - 1)'(round_up);
    too_big = ctl.exp_over || (rounded[FP_W-2:FP_MAN_W] == EXP_MAX);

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
