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

  // Newton-Raphson widths: estimate y, product p = m*y >> 23, error term e = 2^33 - p
  localparam int Y_W = 33;
  localparam int P_W = 34;
  localparam int E_W = 34;
  localparam int P_SHIFT = 23;
  localparam int Y_SHIFT = 32;
  localparam logic [E_W-1:0] TWO = E_W'(1) << (Y_SHIFT + 1);

  // Operand splits for the partial products
  localparam int M_LO_W = SIG_W / 2;
  localparam int M_HI_W = SIG_W - M_LO_W;
  localparam int Y_LO_W = 16;
  localparam int Y_HI_W = Y_W - Y_LO_W;
  localparam int E_LO_W = 17;
  localparam int E_HI_W = E_W - E_LO_W;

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
    ctl_in.exp  = rcp_exp;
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
  logic [M_HI_W+TABLE_W-1:0] s2_seed_hi;
  logic [M_LO_W+TABLE_W-1:0] s2_seed_lo;

  always_ff @(posedge clk) begin
    s2_sig     <= s1_sig;
    s2_seed    <= s1_seed;
    s2_seed_hi <= s1_sig[SIG_W-1:M_LO_W] * s1_seed;
    s2_seed_lo <= s1_sig[M_LO_W-1:0] * s1_seed;
  end

  // Form the first error term, 2^33 - (m * y0 >> 23) (stage 3)

  localparam int SEED_SHIFT = P_SHIFT - TABLE_W;

  logic [SIG_W-1:0] s3_sig;
  logic [TABLE_W-1:0] s3_seed;
  logic [E_W-1:0] s3_err;

  always_ff @(posedge clk) begin
    s3_sig  <= s2_sig;
    s3_seed <= s2_seed;
    s3_err  <= TWO - (E_W'(s2_seed_hi) << (M_LO_W - SEED_SHIFT)) - E_W'(s2_seed_lo >> SEED_SHIFT);
  end

  // Multiply y0 by e (stage 4)

  logic [SIG_W-1:0] s4_sig;
  logic [TABLE_W+E_HI_W-1:0] s4_first_hi;
  logic [TABLE_W+E_LO_W-1:0] s4_first_lo;

  always_ff @(posedge clk) begin
    s4_sig      <= s3_sig;
    s4_first_hi <= s3_seed * s3_err[E_W-1:E_LO_W];
    s4_first_lo <= s3_seed * s3_err[E_LO_W-1:0];
  end

  // Sum y1 = y0 * e >> 32, below 2^32 for every significand (stage 5)

  localparam int FIRST_SHIFT = Y_SHIFT - TABLE_W;

  logic [SIG_W-1:0] s5_sig;
  logic [  Y_W-1:0] s5_est;

  always_ff @(posedge clk) begin
    s5_sig <= s4_sig;
    s5_est <= (Y_W'(s4_first_hi) << (E_LO_W - FIRST_SHIFT)) + Y_W'(s4_first_lo >> FIRST_SHIFT);
  end

  // Form the partial products of m * y1 (stage 6)

  logic [Y_W-1:0] s6_est;
  logic [M_HI_W+Y_HI_W-1:0] s6_prod_hh;
  logic [M_HI_W+Y_LO_W-1:0] s6_prod_hl;
  logic [M_LO_W+Y_HI_W-1:0] s6_prod_lh;
  logic [M_LO_W+Y_LO_W-1:0] s6_prod_ll;

  always_ff @(posedge clk) begin
    s6_est     <= s5_est;
    s6_prod_hh <= s5_sig[SIG_W-1:M_LO_W] * s5_est[Y_W-1:Y_LO_W];
    s6_prod_hl <= s5_sig[SIG_W-1:M_LO_W] * s5_est[Y_LO_W-1:0];
    s6_prod_lh <= s5_sig[M_LO_W-1:0] * s5_est[Y_W-1:Y_LO_W];
    s6_prod_ll <= s5_sig[M_LO_W-1:0] * s5_est[Y_LO_W-1:0];
  end

  // Add the bits that the shift by 23 drops, keeping their carry (stage 7)

  localparam int LOW_P_W = P_SHIFT + 2;

  logic [LOW_P_W-1:0] low_p;
  logic [Y_W-1:0] s7_est;
  logic [M_HI_W+Y_HI_W-1:0] s7_prod_hh;
  logic [M_HI_W+Y_LO_W-1:0] s7_prod_hl;
  logic [M_LO_W+Y_HI_W-1:0] s7_prod_lh;
  logic [M_LO_W+Y_LO_W-1:0] s7_prod_ll;
  logic [1:0] s7_low_carry;

  always_comb begin
    low_p = LOW_P_W'(s6_prod_hl[P_SHIFT-M_LO_W-1:0]) << M_LO_W;
    low_p = low_p + (LOW_P_W'(s6_prod_lh[P_SHIFT-Y_LO_W-1:0]) << Y_LO_W);
    low_p = low_p + LOW_P_W'(s6_prod_ll[P_SHIFT-1:0]);
  end

  always_ff @(posedge clk) begin
    s7_est       <= s6_est;
    s7_prod_hh   <= s6_prod_hh;
    s7_prod_hl   <= s6_prod_hl;
    s7_prod_lh   <= s6_prod_lh;
    s7_prod_ll   <= s6_prod_ll;
    s7_low_carry <= low_p[LOW_P_W-1:P_SHIFT];
  end

  // Form the second error term, 2^33 - (m * y1 >> 23) (stage 8)

  logic [P_W-1:0] second_p;
  logic [Y_W-1:0] s8_est;
  logic [E_W-1:0] s8_err;

  always_comb begin
    second_p = (P_W'(s7_prod_hh) << (M_LO_W + Y_LO_W - P_SHIFT)) +
        P_W'(s7_prod_hl >> (P_SHIFT - M_LO_W)) + P_W'(s7_prod_lh >> (P_SHIFT - Y_LO_W)) +
        P_W'(s7_prod_ll >> P_SHIFT) + P_W'(s7_low_carry);
  end

  always_ff @(posedge clk) begin
    s8_est <= s7_est;
    s8_err <= TWO - E_W'(second_p);
  end

  // Form the partial products of y1 * e (stage 9)

  logic [Y_HI_W+E_HI_W-1:0] s9_prod_hh;
  logic [Y_HI_W+E_LO_W-1:0] s9_prod_hl;
  logic [Y_LO_W+E_HI_W-1:0] s9_prod_lh;
  logic [Y_LO_W+E_LO_W-1:0] s9_prod_ll;

  always_ff @(posedge clk) begin
    s9_prod_hh <= s8_est[Y_W-1:Y_LO_W] * s8_err[E_W-1:E_LO_W];
    s9_prod_hl <= s8_est[Y_W-1:Y_LO_W] * s8_err[E_LO_W-1:0];
    s9_prod_lh <= s8_est[Y_LO_W-1:0] * s8_err[E_W-1:E_LO_W];
    s9_prod_ll <= s8_est[Y_LO_W-1:0] * s8_err[E_LO_W-1:0];
  end

  // Add the bits that the shift by 32 drops, keeping their carry (stage 10)

  localparam int LOW_Y_W = Y_SHIFT + 2;

  logic [LOW_Y_W-1:0] low_y;
  // verilator lint_off UNUSEDSIGNAL
  // Bit 33 of this product is always clear, because y1 is below 2^32 and e below 2^33
  logic [Y_HI_W+E_HI_W-1:0] s10_prod_hh;
  // verilator lint_on UNUSEDSIGNAL
  logic [Y_HI_W+E_LO_W-1:0] s10_prod_hl;
  logic [Y_LO_W+E_HI_W-1:0] s10_prod_lh;
  logic [Y_LO_W+E_LO_W-1:0] s10_prod_ll;
  logic [1:0] s10_low_carry;

  always_comb begin
    low_y = LOW_Y_W'(s9_prod_hl[Y_SHIFT-Y_LO_W-1:0]) << Y_LO_W;
    low_y = low_y + (LOW_Y_W'(s9_prod_lh[Y_SHIFT-E_LO_W-1:0]) << E_LO_W);
    low_y = low_y + LOW_Y_W'(s9_prod_ll[Y_SHIFT-1:0]);
  end

  always_ff @(posedge clk) begin
    s10_prod_hh   <= s9_prod_hh;
    s10_prod_hl   <= s9_prod_hl;
    s10_prod_lh   <= s9_prod_lh;
    s10_prod_ll   <= s9_prod_ll;
    s10_low_carry <= low_y[LOW_Y_W-1:Y_SHIFT];
  end

  // Sum y2 = y1 * e >> 32, below 2^32 for every significand (stage 11)

  logic [Y_W-1:0] s11_est;

  always_ff @(posedge clk) begin
    s11_est <= (Y_W'(s10_prod_hh) << (Y_LO_W + E_LO_W - Y_SHIFT)) +
        Y_W'(s10_prod_hl >> (Y_SHIFT - Y_LO_W)) + Y_W'(s10_prod_lh >> (Y_SHIFT - E_LO_W)) +
        Y_W'(s10_prod_ll >> Y_SHIFT) + Y_W'(s10_low_carry);
  end

  // Normalize, round to nearest even and pack (stage 12)

  localparam int ROUND_POS = Y_W - SIG_W;

  ctl_t                       ctl;
  logic                       lead_top;
  logic        [     Y_W-1:0] est_norm;
  logic signed [ EXP_S_W-1:0] exp_pre;
  logic        [         1:0] denorm_shift;
  logic        [   Y_W+2-1:0] denorm_wide;
  logic        [     Y_W-1:0] est_final;
  logic        [FP_EXP_W-1:0] exp_field;
  logic                       round_up;
  logic        [    FP_W-2:0] rounded;
  logic                       too_big;
  fp32_t                      result;
  logic                       result_overflow;

  always_comb begin
    ctl      = ctl_pipe[CTL_STAGES-1];

    // Put the leading one at the top bit
    lead_top = s11_est[Y_W-1];
    est_norm = lead_top ? s11_est : {s11_est[Y_W-2:0], 1'b0};
    exp_pre  = ctl.exp + EXP_S_W'(lead_top);

    // An operand exponent of at most 127 keeps exp_pre at or above -1, so a denormal
    // result needs a shift of one or two places, done before the single rounding
    if (exp_pre < EXP_S_W'(1)) begin
      denorm_shift = (exp_pre < EXP_S_W'(0)) ? 2'd2 : 2'd1;
    end else begin
      denorm_shift = 2'd0;
    end
    denorm_wide = {est_norm, 2'b00} >> denorm_shift;
    est_final = denorm_wide[Y_W+1:2];
    exp_field = est_final[Y_W-1] ? exp_pre[FP_EXP_W-1:0] : '0;

    round_up = est_final[ROUND_POS-1] &&
        (est_final[ROUND_POS] || (|est_final[ROUND_POS-2:0]) || (|denorm_wide[1:0]));
    rounded = {exp_field, est_final[Y_W-2:ROUND_POS]} + (FP_W - 1)'(round_up);
    too_big = (exp_pre >= EXP_INF) || (rounded[FP_W-2:FP_MAN_W] == EXP_MAX);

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
