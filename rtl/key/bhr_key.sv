// Bharal-RTU intake and sort key
module bhr_key
  import bhr_pkg::*;
#(
    parameter build_e BUILD = BUILD_FULL
) (
    input logic clk,
    input logic rst_n,

    bhr_vr_if.dst   ray_in,
    bhr_vr_if.src   keyed_out,
    bhr_vr_if.src   invalid_out,
    bhr_cfg_if.unit cfg,
    bhr_evt_if.key  evt
);

  // Cycles after acceptance at which each step starts
  localparam int CHECK_STAGE = 1;
  localparam int ADD_STAGE = 2;
  localparam int SELECT_STAGE = CHECK_STAGE + 1;
  localparam int SCALE_STAGE = SELECT_STAGE + 1;
  localparam int COMPARE_STAGE = SCALE_STAGE + 1;
  localparam int COORD_STAGE = COMPARE_STAGE + 1;
  localparam int MUL_STAGE = ADD_STAGE + FP_ADD_LAT;
  localparam int FIX_STAGE = MUL_STAGE + FP_MUL_LAT;
  localparam int KEY_STAGE = FIX_STAGE + FP_FIX_LAT;
  localparam int FOLD_STAGE = KEY_STAGE + 1;
  localparam int LAST_STAGE = FOLD_STAGE;

  // A ray holds its intake credit from acceptance until bin pops it, LAST_STAGE + 2 cycles at
  // the least, so 16 entries keep one ray per cycle flowing with four to spare for store stalls.
  localparam int INTAKE_DEPTH = 16;
  localparam int INVALID_DEPTH = 4;
  localparam int INTAKE_COUNT_W = $clog2(INTAKE_DEPTH + 1);
  localparam int INVALID_COUNT_W = $clog2(INVALID_DEPTH + 1);

  localparam int BINS = num_bins(BUILD);
  localparam int BIN_SEL_W = $clog2(BINS);
  localparam int FOLD_W = 7;

  // Widths of a significand and of the face coordinate operands, which reach 4 x M
  localparam int SIG_W = FP_MAN_W + 1;
  localparam int COORD_OPERAND_W = SIG_W + 2;

  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic                    epoch;
    logic [FACE_W-1:0]       face;
    logic [OCTANT_W-1:0]     octant;
    logic [FACE_COORD_W-1:0] u;
    logic [FACE_COORD_W-1:0] v;
  } tag_t;

  typedef struct packed {
    logic [SIG_W-1:0] significand;
    logic [7:0]       exponent;
  } magnitude_t;

  function automatic logic [GRID_FIELD_W-1:0] clamp_grid(logic [GRID_FIELD_W-1:0] bits);
    if (bits < GRID_FIELD_W'(GRID_BITS_MIN)) return GRID_FIELD_W'(GRID_BITS_MIN);
    if (bits > GRID_FIELD_W'(GRID_BITS_MAX)) return GRID_FIELD_W'(GRID_BITS_MAX);
    return bits;
  endfunction

  // Split bits 30:0 into M and E, with E = 1 for a subnormal so that M x 2^E stays exact
  function automatic magnitude_t split_magnitude(logic [30:0] bits);
    magnitude_t result;
    result.significand = {bits[30:FP_MAN_W] != '0, bits[FP_MAN_W-1:0]};
    result.exponent = (bits[30:FP_MAN_W] == '0) ? 8'd1 : bits[30:FP_MAN_W];
    return result;
  endfunction

  // Count the steps k in 1 to 3 with scaled >= k x M_m
  function automatic logic [FACE_COORD_W-1:0] count_steps(
      logic [COORD_OPERAND_W-1:0] scaled, logic [COORD_OPERAND_W-1:0] once,
      logic [COORD_OPERAND_W-1:0] twice, logic [COORD_OPERAND_W-1:0] thrice);
    if (scaled >= thrice) return 2'd3;
    if (scaled >= twice) return 2'd2;
    if (scaled >= once) return 2'd1;
    return 2'd0;
  endfunction

  // XOR of the width-bit fields of the key, the last one zero-extended
  function automatic logic [FOLD_W-1:0] fold_key(logic [KEY_W-1:0] key,
                                                 logic [BIN_LOG2_W-1:0] width);
    logic [FOLD_W-1:0] result;
    result = '0;
    for (int w = 1; w <= FOLD_W; w++) begin
      if (width == BIN_LOG2_W'(w)) begin
        for (int b = 0; b < KEY_W; b++) result[b%w] ^= key[b];
      end
    end
    return result;
  endfunction

  // Credits of the intake and invalid queues
  logic all_init;
  logic accept;
  logic [INTAKE_COUNT_W-1:0] intake_used_q;
  logic [INVALID_COUNT_W-1:0] invalid_used_q;
  logic intake_pop;
  logic invalid_pop;
  logic checked_valid;
  logic checked_invalid;

  // Gate the port with the reset itself, so it is closed from the first cycle of a reset
  assign all_init = &cfg.init_done;
  assign ray_in.ready = rst_n && all_init && (intake_used_q < INTAKE_COUNT_W'(INTAKE_DEPTH)) &&
      (invalid_used_q < INVALID_COUNT_W'(INVALID_DEPTH));
  assign accept = ray_in.valid && ray_in.ready;

  // Every accepted ray takes a credit of each queue and gives one back once its check decides
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_used_q  <= '0;
      invalid_used_q <= '0;
    end else begin
      intake_used_q <= intake_used_q + INTAKE_COUNT_W'(accept) - INTAKE_COUNT_W'(checked_invalid) -
          INTAKE_COUNT_W'(intake_pop);
      invalid_used_q <= invalid_used_q + INVALID_COUNT_W'(accept) - INVALID_COUNT_W'(checked_valid) -
          INVALID_COUNT_W'(invalid_pop);
    end
  end

  // Stamp the epoch and report the acceptance
  logic accept_epoch;

  assign accept_epoch = cfg.epoch[ray_in.data.ctx];
  assign evt.accept_valid = accept;
  assign evt.accept_ctx = ray_in.data.ctx;
  assign evt.accept_epoch = accept_epoch;
  assign evt.perf_intake_stall = ray_in.valid && !ray_in.ready;

  // Stage 1: the accepted ray
  logic s1_valid;
  ray_t s1_ray;
  logic s1_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= accept;
  end

  // Load the ray in every cycle, and let s1_valid alone mark it. As a port of the top, ray_valid is
  // timed from the clock port and needs hold delay to its registers, and as the enable of every ray
  // bit it carried that delay into its setup paths.
  always_ff @(posedge clk) begin
    s1_ray   <= ray_in.data;
    s1_epoch <= accept_epoch;
  end

  // Check the ray
  vec3_t s1_scene_min;
  logic [8:0] field_nan;
  logic [2:0] dir_zero;
  logic any_nan;
  logic reversed;
  logic zero_dir;
  logic s1_invalid;

  assign s1_scene_min = cfg.bank[s1_ray.ctx][s1_epoch].scene_min;
  assign field_nan[0] = fp_is_nan(s1_ray.org.x);
  assign field_nan[1] = fp_is_nan(s1_ray.org.y);
  assign field_nan[2] = fp_is_nan(s1_ray.org.z);
  assign field_nan[3] = fp_is_nan(s1_ray.tmin);
  assign field_nan[4] = fp_is_nan(s1_ray.dir.x);
  assign field_nan[5] = fp_is_nan(s1_ray.dir.y);
  assign field_nan[6] = fp_is_nan(s1_ray.dir.z);
  assign field_nan[7] = fp_is_nan(s1_ray.tmax);

  // Check the time in the full build only, because the sort-only build keeps these bits as user bits
  assign field_nan[8] = (BUILD == BUILD_FULL) && fp_is_nan(s1_ray.ray_time);

  assign dir_zero[0] = fp_is_zero(s1_ray.dir.x);
  assign dir_zero[1] = fp_is_zero(s1_ray.dir.y);
  assign dir_zero[2] = fp_is_zero(s1_ray.dir.z);
  assign any_nan = |field_nan;
  assign reversed = fp_lt(s1_ray.tmax, s1_ray.tmin);
  assign zero_dir = &dir_zero;
  assign s1_invalid = any_nan || reversed || zero_dir;
  assign checked_valid = s1_valid && !s1_invalid;
  assign checked_invalid = s1_valid && s1_invalid;

  // Direction octant and dominant axis, ties to the lower axis
  logic [30:0] mag_x;
  logic [30:0] mag_y;
  logic [30:0] mag_z;
  tag_t s1_tag;

  assign mag_x = s1_ray.dir.x[30:0];
  assign mag_y = s1_ray.dir.y[30:0];
  assign mag_z = s1_ray.dir.z[30:0];

  always_comb begin
    s1_tag.ctx = s1_ray.ctx;
    s1_tag.epoch = s1_epoch;
    s1_tag.octant = {s1_ray.dir.z[31], s1_ray.dir.y[31], s1_ray.dir.x[31]};
    s1_tag.u = '0;
    s1_tag.v = '0;
    if ((mag_x >= mag_y) && (mag_x >= mag_z)) s1_tag.face = 2'd0;
    else if (mag_y >= mag_z) s1_tag.face = 2'd1;
    else s1_tag.face = 2'd2;
  end

  // Format invalid rays as results
  hit_t invalid_result;

  always_comb begin
    invalid_result = '0;
    invalid_result.inst_id = INST_NONE;
    invalid_result.tag = s1_ray.tag;
    invalid_result.ctx = s1_ray.ctx;
    invalid_result.status = ST_INVALID;
    invalid_result.epoch = s1_epoch;
  end

  bhr_fifo #(
      .T(hit_t),
      .DEPTH(INVALID_DEPTH)
  ) u_invalid_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(checked_invalid),
      // The credits keep room for every push, so the queue's ready is not needed
      // verilator lint_off PINCONNECTEMPTY
      .in_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .in_data(invalid_result),
      .out_valid(invalid_out.valid),
      .out_ready(invalid_out.ready),
      .out_data(invalid_out.data),
      // verilator lint_off PINCONNECTEMPTY
      .count(),
      .free()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign invalid_pop = invalid_out.valid && invalid_out.ready;

  // Carry the ray and its tag down the pipeline
  logic ray_last_valid;
  ray_t ray_last;
  tag_t stage_tag[ADD_STAGE:LAST_STAGE];

  bhr_pipe #(
      .T(ray_t),
      .STAGES(LAST_STAGE - CHECK_STAGE)
  ) u_ray_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(checked_valid),
      .in_data(s1_ray),
      .out_valid(ray_last_valid),
      .out_data(ray_last)
  );

  logic [FACE_COORD_W-1:0] coord_u;
  logic [FACE_COORD_W-1:0] coord_v;

  always_ff @(posedge clk) begin
    stage_tag[ADD_STAGE] <= s1_tag;
    for (int s = ADD_STAGE + 1; s <= LAST_STAGE; s++) stage_tag[s] <= stage_tag[s-1];

    // Load u and v over the copied tag once they are compared; earlier stages carry zeros
    stage_tag[COORD_STAGE].u <= coord_u;
    stage_tag[COORD_STAGE].v <= coord_v;
  end

  // Select the dominant axis m and the face axes a and b
  logic [2:0][30:0] select_mag;
  logic [30:0] select_m;
  logic [30:0] select_a;
  logic [30:0] select_b;
  logic [FACE_W-1:0] select_face;

  always_ff @(posedge clk) begin
    select_mag <= {s1_ray.dir.z[30:0], s1_ray.dir.y[30:0], s1_ray.dir.x[30:0]};
  end

  assign select_face = stage_tag[SELECT_STAGE].face;

  always_comb begin
    case (select_face)
      2'd0: begin
        select_m = select_mag[0];
        select_a = select_mag[1];
        select_b = select_mag[2];
      end
      2'd1: begin
        select_m = select_mag[1];
        select_a = select_mag[2];
        select_b = select_mag[0];
      end
      default: begin
        select_m = select_mag[2];
        select_a = select_mag[0];
        select_b = select_mag[1];
      end
    endcase
  end

  // Split into significand and exponent
  magnitude_t scale_m;
  magnitude_t scale_a;
  magnitude_t scale_b;

  always_ff @(posedge clk) begin
    scale_m <= split_magnitude(select_m);
    scale_a <= split_magnitude(select_a);
    scale_b <= split_magnitude(select_b);
  end

  // Form k x M_m and shift M_a and M_b by 2 - (E_m - E_a); a gap of 3 or more gives 0
  logic [7:0] gap_a;
  logic [7:0] gap_b;
  logic [COORD_OPERAND_W-1:0] scaled_a;
  logic [COORD_OPERAND_W-1:0] scaled_b;
  logic [COORD_OPERAND_W-1:0] m_once;
  logic [COORD_OPERAND_W-1:0] m_twice;
  logic [COORD_OPERAND_W-1:0] m_thrice;

  assign gap_a = scale_m.exponent - scale_a.exponent;
  assign gap_b = scale_m.exponent - scale_b.exponent;

  always_comb begin
    scaled_a = '0;
    if (gap_a < 8'd3) scaled_a = COORD_OPERAND_W'(scale_a.significand) << (2'd2 - gap_a[1:0]);
    scaled_b = '0;
    if (gap_b < 8'd3) scaled_b = COORD_OPERAND_W'(scale_b.significand) << (2'd2 - gap_b[1:0]);
    m_once   = COORD_OPERAND_W'(scale_m.significand);
    m_twice  = m_once << 1;
    m_thrice = m_once + m_twice;
  end

  // Compare against the three steps
  logic [COORD_OPERAND_W-1:0] compare_a;
  logic [COORD_OPERAND_W-1:0] compare_b;
  logic [COORD_OPERAND_W-1:0] compare_once;
  logic [COORD_OPERAND_W-1:0] compare_thrice;

  always_ff @(posedge clk) begin
    compare_a <= scaled_a;
    compare_b <= scaled_b;
    compare_once <= m_once;
    compare_thrice <= m_thrice;
  end

  assign coord_u = count_steps(compare_a, compare_once, compare_once << 1, compare_thrice);
  assign coord_v = count_steps(compare_b, compare_once, compare_once << 1, compare_thrice);

  // Subtract the scene minimum
  vec3_t add_org;
  vec3_t add_neg_min;
  vec3_t offset;

  always_ff @(posedge clk) begin
    add_org <= s1_ray.org;
    add_neg_min <= {fp_neg(s1_scene_min.z), fp_neg(s1_scene_min.y), fp_neg(s1_scene_min.x)};
  end

  for (genvar a = 0; a < 3; a++) begin : g_add
    bhr_fp_add u_add (
        .clk(clk),
        .a  (add_org[a*FP_W+:FP_W]),
        .b  (add_neg_min[a*FP_W+:FP_W]),
        .rm (RM_RNE),
        .y  (offset[a*FP_W+:FP_W])
    );
  end

  // Scale by the reciprocal extent, read one cycle ahead
  vec3_t mul_rcp;
  vec3_t scaled;

  always_ff @(posedge clk) begin
    mul_rcp <= cfg.bank[stage_tag[MUL_STAGE-1].ctx][stage_tag[MUL_STAGE-1].epoch].rcp_extent;
  end

  for (genvar a = 0; a < 3; a++) begin : g_mul
    bhr_fp_mul u_mul (
        .clk(clk),
        .a  (offset[a*FP_W+:FP_W]),
        .b  (mul_rcp[a*FP_W+:FP_W]),
        .y  (scaled[a*FP_W+:FP_W])
    );
  end

  // Quantize to the grid
  logic [2:0][GRID_FIELD_W-1:0] fix_grid;
  logic [2:0][3:0] quantized;

  always_ff @(posedge clk) begin
    for (int a = 0; a < 3; a++) begin
      fix_grid[a] <= clamp_grid(
          cfg.bank[stage_tag[FIX_STAGE-1].ctx][stage_tag[FIX_STAGE-1].epoch].grid_bits[a]);
    end
  end

  for (genvar a = 0; a < 3; a++) begin : g_fix
    bhr_fp_to_fixed u_fix (
        .clk(clk),
        .a(scaled[a*FP_W+:FP_W]),
        .bits(fix_grid[a]),
        .q(quantized[a])
    );
  end

  // Read the hash and bin settings alongside the conversion; bin bits above the count are dropped
  logic [CTX_W-1:0] hash_ctx;
  logic hash_epoch;
  logic [2:0][GRID_FIELD_W-1:0] key_grid;
  logic [KEY_W-1:0] key_mask;
  logic key_bypass;
  logic [BIN_SEL_W-1:0] key_base;
  logic [BIN_LOG2_W-1:0] key_log2;

  assign hash_ctx   = stage_tag[FIX_STAGE].ctx;
  assign hash_epoch = stage_tag[FIX_STAGE].epoch;

  always_ff @(posedge clk) begin
    key_grid   <= fix_grid;
    key_mask   <= cfg.bank[hash_ctx][hash_epoch].hash_mask;
    key_bypass <= cfg.bank[hash_ctx][hash_epoch].bypass;
    key_base   <= cfg.bank[hash_ctx][hash_epoch].bin_base[BIN_SEL_W-1:0];
    key_log2   <= cfg.bank[hash_ctx][hash_epoch].bin_log2;
  end

  // Interleave the grid coordinates and apply the mask
  logic [2:0][3:0] aligned;
  logic [MORTON_W-1:0] morton;
  logic [KEY_W-1:0] key;
  logic [KEY_W-1:0] fold_masked;
  logic [BIN_SEL_W-1:0] fold_base;
  logic [BIN_LOG2_W-1:0] fold_log2;

  always_comb begin
    for (int a = 0; a < 3; a++) aligned[a] = quantized[a] << (3'(GRID_BITS_MAX) - key_grid[a]);
    for (int i = 0; i < GRID_BITS_MAX; i++) begin
      morton[3*i+2] = aligned[0][i];
      morton[3*i+1] = aligned[1][i];
      morton[3*i]   = aligned[2][i];
    end
    key = {
      stage_tag[KEY_STAGE].v,
      stage_tag[KEY_STAGE].u,
      stage_tag[KEY_STAGE].face,
      stage_tag[KEY_STAGE].octant,
      morton
    };
  end

  always_ff @(posedge clk) begin
    fold_masked <= key_bypass ? '0 : (key & key_mask);
    fold_base   <= key_base;
    fold_log2   <= key_log2;
  end

  // Fold into the bin range, modulo the bin count
  logic [BIN_SEL_W-1:0] fold;
  logic [BIN_SEL_W-1:0] bin_index;
  keyed_ray_t keyed;

  assign fold = BIN_SEL_W'(fold_key(fold_masked, fold_log2));
  assign bin_index = fold_base + fold;

  always_comb begin
    keyed.ray   = ray_last;
    keyed.bin   = BIN_W'(bin_index);
    keyed.epoch = stage_tag[LAST_STAGE].epoch;
  end

  // Intake queue toward the bin manager
  bhr_fifo #(
      .T(keyed_ray_t),
      .DEPTH(INTAKE_DEPTH)
  ) u_intake_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ray_last_valid),
      // verilator lint_off PINCONNECTEMPTY
      .in_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .in_data(keyed),
      .out_valid(keyed_out.valid),
      .out_ready(keyed_out.ready),
      .out_data(keyed_out.data),
      // verilator lint_off PINCONNECTEMPTY
      .count(),
      .free()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign intake_pop = keyed_out.valid && keyed_out.ready;

endmodule
