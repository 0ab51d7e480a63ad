// Bharal-RTU reference model
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
// The package holds its classes, its functions take whole records and use some fields, and the
// result members are written by the tracer class, which the lint does not follow.
package bhr_model_pkg;

  import bhr_pkg::*;

  // FP32 arithmetic in integers

  localparam int SF_BIAS_SHIFT = 150;
  localparam int SF_MIN_LSB = -149;

  function automatic logic sf_is_nan(fp32_t a);
    return (a[30:23] == 8'hff) && (a[22:0] != '0);
  endfunction

  function automatic logic sf_is_inf(fp32_t a);
    return (a[30:23] == 8'hff) && (a[22:0] == '0);
  endfunction

  function automatic logic sf_is_zero(fp32_t a);
    return a[30:0] == '0;
  endfunction

  // Significand and exponent with |a| = sig x 2^exp2, for finite a
  function automatic void sf_unpack(input fp32_t a, output logic [23:0] sig, output int exp2);
    sig  = {a[30:23] != 8'h00, a[22:0]};
    exp2 = ((a[30:23] == 8'h00) ? 1 : int'(a[30:23])) - SF_BIAS_SHIFT;
  endfunction

  function automatic fp32_t sf_overflow(logic sign, round_mode_e mode);
    case (mode)
      RM_RTZ:  return {sign, FP_MAX[30:0]};
      RM_RDN:  return sign ? FP_NEG_INF : FP_MAX;
      RM_RUP:  return sign ? {1'b1, FP_MAX[30:0]} : FP_POS_INF;
      default: return {sign, FP_POS_INF[30:0]};
    endcase
  endfunction

  // Round (sig + f) x 2^exp2 once, where f is in (0, 1) when sticky is set.
  // Callers pass at least 26 significant bits whenever sticky is set.
  function automatic fp32_t sf_round(input logic sign, input logic [63:0] sig, input int exp2,
                                     input logic sticky, input round_mode_e mode);
    int lead;
    int lsb;
    int shift;
    logic [63:0] kept;
    logic [63:0] below;
    logic guard;
    logic rest;
    logic inc;
    int biased;

    if (sig == '0) return {sign, 31'b0};

    // find the leading one
    lead = 63;
    while (!sig[lead]) lead--;

    // align the kept LSB, clamped at the denormal LSB
    lsb = exp2 + lead - 23;
    if (lsb < SF_MIN_LSB) lsb = SF_MIN_LSB;
    shift = lsb - exp2;
    if (shift > 64) begin
      kept  = '0;
      guard = 1'b0;
      rest  = 1'b1;
    end else if (shift > 0) begin
      kept  = sig >> shift;
      guard = sig[shift-1];
      below = (64'd1 << (shift - 1)) - 64'd1;
      rest  = ((sig & below) != '0) || sticky;
    end else begin
      kept  = sig << (-shift);
      guard = 1'b0;
      rest  = sticky;
    end

    // round
    case (mode)
      RM_RTZ:  inc = 1'b0;
      RM_RDN:  inc = sign && (guard || rest);
      RM_RUP:  inc = !sign && (guard || rest);
      default: inc = guard && (rest || kept[0]);
    endcase
    kept = kept + 64'(inc);
    if (kept == '0) return {sign, 31'b0};
    if (kept[24]) begin
      kept = kept >> 1;
      lsb++;
    end

    // pack
    if (!kept[23]) return {sign, 8'h00, kept[22:0]};
    biased = lsb + SF_BIAS_SHIFT;
    if (biased >= 255) return sf_overflow(sign, mode);
    return {sign, biased[7:0], kept[22:0]};
  endfunction

  // Nearest FP32 value of a double
  function automatic fp32_t sf_from_real(real x);
    logic [63:0] bits;
    logic [63:0] sig;
    int exp2;
    bits = $realtobits(x);
    if (bits[62:52] == 11'h7ff) return (bits[51:0] != '0) ? FP_QNAN : {bits[63], FP_POS_INF[30:0]};
    sig  = {11'b0, bits[62:52] != 11'h000, bits[51:0]};
    exp2 = ((bits[62:52] == 11'h000) ? 1 : int'(bits[62:52])) - 1075;
    return sf_round(bits[63], sig, exp2, 1'b0, RM_RNE);
  endfunction

  // Exact double of an FP32 value
  function automatic real sf_to_real(fp32_t a);
    logic [23:0] sig;
    int exp2;
    if (sf_is_nan(a)) return $bitstoreal(64'h7ff8_0000_0000_0000);
    if (sf_is_inf(a)) return $bitstoreal({a[31], 63'h7ff0_0000_0000_0000});
    if (sf_is_zero(a)) return $bitstoreal({a[31], 63'b0});
    sf_unpack(a, sig, exp2);
    while (!sig[23]) begin
      sig = sig << 1;
      exp2--;
    end
    return $bitstoreal({a[31], 11'(exp2 + 23 + 1023), sig[22:0], 29'b0});
  endfunction

  function automatic fp32_t sf_add_rm(fp32_t a, fp32_t b, round_mode_e mode);
    fp32_t larger;
    fp32_t smaller;
    logic [23:0] sig_larger;
    logic [23:0] sig_smaller;
    int exp_larger;
    int exp_smaller;
    int diff;
    logic [63:0] wide_larger;
    logic [63:0] wide_smaller;
    logic [63:0] aligned;
    logic [63:0] sum;
    logic sticky;

    // specials
    if (sf_is_nan(a) || sf_is_nan(b)) return FP_QNAN;
    if (sf_is_inf(a) && sf_is_inf(b) && (a[31] != b[31])) return FP_QNAN;
    if (sf_is_inf(a)) return a;
    if (sf_is_inf(b)) return b;
    if (sf_is_zero(a) && sf_is_zero(b)) begin
      return {(mode == RM_RDN) ? (a[31] || b[31]) : (a[31] && b[31]), 31'b0};
    end
    if (sf_is_zero(a)) return b;
    if (sf_is_zero(b)) return a;

    // order by magnitude
    if (a[30:0] >= b[30:0]) begin
      larger  = a;
      smaller = b;
    end else begin
      larger  = b;
      smaller = a;
    end
    sf_unpack(larger, sig_larger, exp_larger);
    sf_unpack(smaller, sig_smaller, exp_smaller);

    // align the smaller operand 32 bits below the larger one's LSB
    diff = exp_larger - exp_smaller;
    wide_larger = {8'b0, sig_larger, 32'b0};
    wide_smaller = {8'b0, sig_smaller, 32'b0};
    if (diff >= 64) begin
      aligned = '0;
      sticky  = 1'b1;
    end else begin
      aligned = wide_smaller >> diff;
      sticky  = (diff > 0) && ((wide_smaller << (64 - diff)) != '0);
    end

    // add or subtract the magnitudes
    if (larger[31] == smaller[31]) begin
      sum = wide_larger + aligned;
    end else begin
      sum = wide_larger - aligned - 64'(sticky);
      if ((sum == '0) && !sticky) return {mode == RM_RDN, 31'b0};
    end
    return sf_round(larger[31], sum, exp_larger - 32, sticky, mode);
  endfunction

  function automatic fp32_t sf_add(fp32_t a, fp32_t b);
    return sf_add_rm(a, b, RM_RNE);
  endfunction

  function automatic fp32_t sf_add_rd(fp32_t a, fp32_t b);
    return sf_add_rm(a, b, RM_RDN);
  endfunction

  function automatic fp32_t sf_add_ru(fp32_t a, fp32_t b);
    return sf_add_rm(a, b, RM_RUP);
  endfunction

  function automatic fp32_t sf_sub(fp32_t a, fp32_t b);
    return sf_add_rm(a, fp_neg(b), RM_RNE);
  endfunction

  function automatic fp32_t sf_mul_rm(fp32_t a, fp32_t b, round_mode_e mode);
    logic sign;
    logic [23:0] sig_a;
    logic [23:0] sig_b;
    int exp_a;
    int exp_b;
    logic [63:0] product;

    sign = a[31] ^ b[31];
    if (sf_is_nan(a) || sf_is_nan(b)) return FP_QNAN;
    if ((sf_is_inf(a) && sf_is_zero(b)) || (sf_is_zero(a) && sf_is_inf(b))) return FP_QNAN;
    if (sf_is_inf(a) || sf_is_inf(b)) return {sign, FP_POS_INF[30:0]};
    if (sf_is_zero(a) || sf_is_zero(b)) return {sign, 31'b0};
    sf_unpack(a, sig_a, exp_a);
    sf_unpack(b, sig_b, exp_b);
    product = 64'(sig_a) * 64'(sig_b);
    return sf_round(sign, product, exp_a + exp_b, 1'b0, mode);
  endfunction

  function automatic fp32_t sf_mul(fp32_t a, fp32_t b);
    return sf_mul_rm(a, b, RM_RNE);
  endfunction

  // Table entry of the reciprocal seed, 2^24 / (257 + 2i) rounded half up
  function automatic logic [16:0] sf_rcp_table(logic [6:0] index);
    logic [31:0] denom;
    denom = 32'd257 + {24'd0, index, 1'b0};
    return 17'((32'd33554432 + denom) / (32'd2 * denom));
  endfunction

  function automatic fp32_t sf_rcp_ovf(input fp32_t a, output logic overflow);
    logic [23:0] m;
    int exp_unbiased;
    logic [127:0] y;
    logic [127:0] p;
    logic [127:0] e;
    fp32_t result;

    overflow = 1'b0;
    if (sf_is_nan(a)) return FP_QNAN;
    if (sf_is_zero(a)) return {a[31], FP_POS_INF[30:0]};
    if (sf_is_inf(a)) return {a[31], 31'b0};

    // normalize to m[23] set
    m = {a[30:23] != 8'h00, a[22:0]};
    exp_unbiased = ((a[30:23] == 8'h00) ? 1 : int'(a[30:23])) - 127;
    while (!m[23]) begin
      m = m << 1;
      exp_unbiased--;
    end

    // seed and two Newton-Raphson steps
    y = 128'(sf_rcp_table(m[22:16])) << 16;
    for (int step = 0; step < 2; step++) begin
      p = (128'(m) * y) >> 23;
      e = (128'd1 << 33) - p;
      y = (y * e) >> 32;
    end

    result   = sf_round(a[31], y[63:0], -32 - exp_unbiased, 1'b0, RM_RNE);
    overflow = sf_is_inf(result);
    return result;
  endfunction

  function automatic fp32_t sf_rcp(fp32_t a);
    logic overflow;
    return sf_rcp_ovf(a, overflow);
  endfunction

  // floor(s x 2^g) limited to 0 .. 2^g - 1
  function automatic int unsigned sf_to_fixed(fp32_t s, int unsigned g);
    logic [23:0] sig;
    int exp2;
    int shift;
    logic [63:0] value;
    int unsigned limit;

    limit = (32'd1 << g) - 1;
    if (sf_is_nan(s) || s[31] || sf_is_zero(s)) return 0;
    if (sf_is_inf(s) || (s[30:0] >= FP_ONE[30:0])) return limit;
    sf_unpack(s, sig, exp2);
    shift = exp2 + int'(g);
    if (shift <= -64) return 0;
    if (shift >= 0) value = 64'(sig) << shift;
    else value = 64'(sig) >> (-shift);
    return (value > 64'(limit)) ? limit : int'(value);
  endfunction

  // Move x by k ulps in the order of FP32 values
  function automatic fp32_t sf_widen(fp32_t x, int k);
    longint ordinal;
    longint magnitude;
    if (sf_is_nan(x) || sf_is_inf(x)) return x;
    ordinal   = x[31] ? -longint'(x[30:0]) : longint'(x[30:0]);
    ordinal   = ordinal + longint'(k);
    magnitude = (ordinal < 0) ? -ordinal : ordinal;
    if (magnitude >= longint'(FP_POS_INF[30:0])) return {ordinal < 0, FP_POS_INF[30:0]};
    if (ordinal == 0) return FP_POS_ZERO;
    return {ordinal < 0, magnitude[30:0]};
  endfunction

  // Compares: zeros are equal, a NaN makes every compare false
  function automatic logic sf_lt(fp32_t a, fp32_t b);
    if (sf_is_nan(a) || sf_is_nan(b)) return 1'b0;
    return fp_lt(a, b);
  endfunction

  function automatic logic sf_le(fp32_t a, fp32_t b);
    if (sf_is_nan(a) || sf_is_nan(b)) return 1'b0;
    return !fp_lt(b, a);
  endfunction

  function automatic logic sf_eq(fp32_t a, fp32_t b);
    if (sf_is_nan(a) || sf_is_nan(b)) return 1'b0;
    return fp_eq(a, b);
  endfunction

  function automatic fp32_t sf_min(fp32_t a, fp32_t b);
    return sf_lt(b, a) ? b : a;
  endfunction

  function automatic fp32_t sf_max(fp32_t a, fp32_t b);
    return sf_lt(a, b) ? b : a;
  endfunction

  // Ray checks, sort key and bin

  // The sort-only build keeps bits 321:290 as user bits, so only the full build checks the time
  function automatic logic ray_is_valid(ray_t ray, build_e build = BUILD_FULL);
    fp32_t fields[9];
    fields = '{
        ray.org.x,
        ray.org.y,
        ray.org.z,
        ray.tmin,
        ray.dir.x,
        ray.dir.y,
        ray.dir.z,
        ray.tmax,
        (build == BUILD_FULL) ? ray.ray_time : FP_POS_ZERO
    };
    foreach (fields[i]) if (sf_is_nan(fields[i])) return 1'b0;
    if (sf_lt(ray.tmax, ray.tmin)) return 1'b0;
    if (sf_is_zero(ray.dir.x) && sf_is_zero(ray.dir.y) && sf_is_zero(ray.dir.z)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic fp32_t vec_get(vec3_t v, int axis);
    case (axis)
      0: return v.x;
      1: return v.y;
      default: return v.z;
    endcase
  endfunction

  function automatic vec3_t vec_make(fp32_t x, fp32_t y, fp32_t z);
    vec3_t v;
    v.x = x;
    v.y = y;
    v.z = z;
    return v;
  endfunction

  // Axis of the largest magnitude, ties to the lower axis
  function automatic int major_axis(vec3_t v);
    logic [30:0] largest;
    int axis;
    axis = 0;
    largest = v.x[30:0];
    if (v.y[30:0] > largest) begin
      axis = 1;
      largest = v.y[30:0];
    end
    if (v.z[30:0] > largest) axis = 2;
    return axis;
  endfunction

  // Bank configuration from the shadow register words
  function automatic ctx_cfg_t cfg_from_regs(
      logic [31:0] scene_min_x, logic [31:0] scene_min_y, logic [31:0] scene_min_z,
      logic [31:0] rcp_ext_x, logic [31:0] rcp_ext_y, logic [31:0] rcp_ext_z, logic [31:0] grid,
      logic [31:0] hash_mask, logic [31:0] bin_range, logic [31:0] release_word,
      logic [31:0] age_limit, logic [31:0] tlas_root_lo, logic [31:0] tlas_root_hi);
    ctx_cfg_t cfg;
    addr_t root;
    cfg.scene_min = vec_make(scene_min_x, scene_min_y, scene_min_z);
    cfg.rcp_extent = vec_make(rcp_ext_x, rcp_ext_y, rcp_ext_z);
    cfg.grid_bits[0] = grid[2:0];
    cfg.grid_bits[1] = grid[6:4];
    cfg.grid_bits[2] = grid[10:8];
    cfg.hash_mask = hash_mask[KEY_W-1:0];
    cfg.bin_base = bin_range[7:0];
    cfg.bin_log2 = bin_range[10:8];
    cfg.threshold16 = release_word[0];
    cfg.bypass = release_word[1];
    cfg.age_limit = age_limit[AGE_W-1:0];
    root = {tlas_root_hi[7:0], tlas_root_lo};
    cfg.tlas_root = root[ADDR_W-1:LINE_OFFSET_W];
    return cfg;
  endfunction

  function automatic ctx_cfg_t cfg_reset();
    return cfg_from_regs(0, 0, 0, FP_ONE, FP_ONE, FP_ONE, 32'h444, 32'h1fffff, 32'h600, 0, 32'h400,
                         0, 0);
  endfunction

  function automatic int unsigned grid_limit(logic [GRID_FIELD_W-1:0] bits);
    if (int'(bits) < GRID_BITS_MIN) return GRID_BITS_MIN;
    if (int'(bits) > GRID_BITS_MAX) return GRID_BITS_MAX;
    return int'(bits);
  endfunction

  // Key width of the specification, kept apart from the design package's KEY_W
  localparam int MODEL_KEY_W = 21;
  typedef logic [MODEL_KEY_W-1:0] model_key_t;

  // Number of k in {1, 2, 3} with 4 |minor| >= k |dominant|, compared exactly
  function automatic logic [1:0] face_step(fp32_t minor, fp32_t dominant);
    logic [23:0] sig_minor;
    logic [23:0] sig_dominant;
    int exp_minor;
    int exp_dominant;
    int shift;
    logic [27:0] lhs;
    logic [1:0] count;
    sig_minor = {minor[30:23] != 8'h00, minor[22:0]};
    sig_dominant = {dominant[30:23] != 8'h00, dominant[22:0]};
    exp_minor = (minor[30:23] == 8'h00) ? 1 : int'(minor[30:23]);
    exp_dominant = (dominant[30:23] == 8'h00) ? 1 : int'(dominant[30:23]);
    shift = exp_minor - exp_dominant + 2;
    if (shift < 0) return 2'd0;
    lhs = 28'(sig_minor) << shift;
    count = 2'd0;
    for (int k = 1; k <= 3; k++) begin
      if (lhs >= 28'(k) * 28'(sig_dominant)) count++;
    end
    return count;
  endfunction

  function automatic model_key_t sort_key(ray_t ray, ctx_cfg_t cfg);
    logic [3:0] cell_index[3];
    logic [MORTON_W-1:0] morton;
    logic [2:0] octant;
    logic [1:0] face;
    logic [1:0] face_u;
    logic [1:0] face_v;
    int unsigned g;
    int dominant;
    fp32_t offset;
    fp32_t scaled;

    // quantize the origin
    for (int axis = 0; axis < 3; axis++) begin
      offset = sf_add(vec_get(ray.org, axis), fp_neg(vec_get(cfg.scene_min, axis)));
      scaled = sf_mul(offset, vec_get(cfg.rcp_extent, axis));
      g = grid_limit(cfg.grid_bits[axis]);
      cell_index[axis] = 4'(sf_to_fixed(scaled, g) << (GRID_BITS_MAX - g));
    end

    // interleave x, y, z from the top bit down
    for (int bit_index = 0; bit_index < GRID_BITS_MAX; bit_index++) begin
      morton[3*bit_index+2] = cell_index[0][bit_index];
      morton[3*bit_index+1] = cell_index[1][bit_index];
      morton[3*bit_index]   = cell_index[2][bit_index];
    end

    octant = {ray.dir.z[31], ray.dir.y[31], ray.dir.x[31]};
    dominant = major_axis(ray.dir);
    face = 2'(dominant);

    // face coordinates from the two other axes in cyclic order
    face_u = face_step(vec_get(ray.dir, (dominant + 1) % 3), vec_get(ray.dir, dominant));
    face_v = face_step(vec_get(ray.dir, (dominant + 2) % 3), vec_get(ray.dir, dominant));
    return {face_v, face_u, face, octant, morton};
  endfunction

  function automatic int unsigned ray_bin(ray_t ray, ctx_cfg_t cfg, build_e build);
    model_key_t masked;
    int unsigned width;
    int unsigned fold;
    int unsigned field;

    if (cfg.bypass) return int'(cfg.bin_base) % num_bins(build);
    masked = sort_key(ray, cfg) & model_key_t'(cfg.hash_mask);
    width  = int'(cfg.bin_log2);
    fold   = 0;
    if (width != 0) begin
      for (int low = 0; low < MODEL_KEY_W; low += width) begin
        field = (int'(masked) >> low) & ((1 << width) - 1);
        fold  = fold ^ field;
      end
    end
    return (int'(cfg.bin_base) + fold) % num_bins(build);
  endfunction

  // Ray setup, box, triangle and instance tests

  function automatic void ray_setup(input vec3_t org, input vec3_t dir, input fp32_t tmin,
                                    input logic [7:0] ray_flags, input logic [31:0] inst_id,
                                    input logic [7:0] inst_flags, output box_ray_t box_ray,
                                    output tri_ray_t tri_ray);
    fp32_t rcp[3];
    logic overflow;
    int kz;
    int kx;
    int ky;
    int swap;
    fp32_t dir_z;
    fp32_t rz;

    // reciprocals with overflow flags
    for (int axis = 0; axis < 3; axis++) begin
      rcp[axis] = sf_rcp_ovf(vec_get(dir, axis), overflow);
      box_ray.rcp_overflow[axis] = overflow && !sf_is_zero(vec_get(dir, axis));
    end
    box_ray.rcp = vec_make(rcp[0], rcp[1], rcp[2]);
    box_ray.tmin = tmin;
    box_ray.org = org;

    // shear axes and constants
    kz = major_axis(dir);
    kx = (kz + 1) % 3;
    ky = (kx + 1) % 3;
    dir_z = vec_get(dir, kz);
    if (dir_z[31]) begin
      swap = kx;
      kx   = ky;
      ky   = swap;
    end
    rz = sf_rcp(dir_z);
    tri_ray.kx = axis_e'(kx);
    tri_ray.ky = axis_e'(ky);
    tri_ray.kz = axis_e'(kz);
    tri_ray.shear_x = sf_mul(vec_get(dir, kx), rz);
    tri_ray.shear_y = sf_mul(vec_get(dir, ky), rz);
    tri_ray.shear_z = rz;
    tri_ray.tmin = tmin;
    tri_ray.org = org;
    tri_ray.ray_flags = ray_flags;
    tri_ray.inst_id = inst_id;
    tri_ray.inst_flags = inst_flags;
  endfunction

  typedef struct {
    int unsigned count;
    int unsigned index[CHILDREN];
    child_ref_t child[CHILDREN];
    fp32_t entry[CHILDREN];
    fp32_t exit[CHILDREN];
  } box_hits_t;

  function automatic logic child_is_testable(child_kind_e kind);
    return (kind == CHILD_BOX) || (kind == CHILD_TRI) || (kind == CHILD_INST) ||
        (kind == CHILD_PROC) || (kind == CHILD_MINST) || (kind == CHILD_QTRI);
  endfunction

  function automatic logic [7:0] plane_of(child_planes_t planes, int axis, logic upper);
    case (axis)
      0: return upper ? planes.hi_x : planes.lo_x;
      1: return upper ? planes.hi_y : planes.lo_y;
      default: return upper ? planes.hi_z : planes.lo_z;
    endcase
  endfunction

  function automatic logic signed [7:0] exp_of(box_node_t node, int axis);
    case (axis)
      0: return node.exp_x;
      1: return node.exp_y;
      default: return node.exp_z;
    endcase
  endfunction

  // Exact FP32 value of an 8-bit integer
  function automatic fp32_t sf_from_byte(logic [7:0] q);
    int lead;
    logic [22:0] frac;
    if (q == 0) return FP_POS_ZERO;
    lead = 7;
    while (!q[lead]) lead--;
    frac = 23'({15'b0, q} << (23 - lead));
    return {1'b0, 8'(127 + lead), frac};
  endfunction

  // Dequantized plane of one child and axis
  function automatic fp32_t box_plane(box_node_t node, int child, int axis, logic upper);
    int scale_exp;
    fp32_t scale;
    fp32_t offset;
    scale_exp = int'(exp_of(node, axis));
    if (scale_exp < -126) scale_exp = -126;
    if (scale_exp > 127) scale_exp = 127;
    scale  = {1'b0, 8'(scale_exp + 127), 23'b0};
    offset = sf_mul_rm(sf_from_byte(plane_of(node.planes[child], axis, upper)), scale,
                       upper ? RM_RUP : RM_RDN);
    return upper ? sf_add_ru(
        vec_get(node.org, axis), offset
    ) : sf_add_rd(
        vec_get(node.org, axis), offset
    );
  endfunction

  // Bounds of one slab product t = mul(a, b), where a far plane stands for a distance of at least
  // its replaced difference
  function automatic void slab_bounds(input fp32_t t, input fp32_t a, input fp32_t b,
                                      input logic far_plane, output fp32_t low, output fp32_t high);
    fp32_t toward_zero;
    fp32_t away;
    if (sf_is_nan(t)) begin
      low  = FP_NEG_INF;
      high = FP_POS_INF;
      return;
    end
    toward_zero = t;
    away = t;
    if (sf_is_inf(t) && !sf_is_inf(a) && !sf_is_inf(b)) toward_zero = {t[31], FP_MAX[30:0]};
    if (far_plane) away = {t[31], FP_POS_INF[30:0]};
    low  = t[31] ? away : toward_zero;
    high = t[31] ? toward_zero : away;
  endfunction

  // Slab interval of one plane value
  function automatic void slab_plane(input fp32_t plane, input fp32_t org, input fp32_t rcp,
                                     input logic overflow, input logic dir_sign, output fp32_t near,
                                     output fp32_t far);
    fp32_t offset;
    fp32_t limit;
    logic far_plane;
    fp32_t t1;
    fp32_t t2;
    fp32_t t1_low;
    fp32_t t1_high;
    fp32_t t2_low;
    fp32_t t2_high;

    // replace an overflowed difference of finite values
    offset = sf_add(plane, fp_neg(org));
    far_plane = sf_is_inf(offset) && !sf_is_inf(plane) && !sf_is_inf(org);
    if (far_plane) offset = {offset[31], FP_MAX[30:0]};

    // bound both products
    limit = {dir_sign, FP_MAX[30:0]};
    t1 = sf_mul(offset, rcp);
    slab_bounds(t1, offset, rcp, far_plane, t1_low, t1_high);
    if (overflow) begin
      t2 = sf_mul(offset, limit);
      slab_bounds(t2, offset, limit, far_plane, t2_low, t2_high);
    end else begin
      t2_low  = t1_low;
      t2_high = t1_high;
    end
    near = sf_min(t1_low, t2_low);
    far  = sf_max(t1_high, t2_high);
  endfunction

  localparam int DENORMAL_WIDEN_ULPS = 16;

  // Widening of an axis, wider where the reciprocal is a denormal
  function automatic int widen_ulps(fp32_t rcp);
    return ((rcp[30:23] == 8'h00) && (rcp[22:0] != '0)) ? DENORMAL_WIDEN_ULPS : SLAB_WIDEN_ULPS;
  endfunction

  // Entry and exit of one child, hit when entry <= exit. The sign of a direction component is
  // the sign of its reciprocal.
  function automatic logic box_child(input box_node_t node, input int child, input box_ray_t ray,
                                     input fp32_t tc, output fp32_t entry, output fp32_t exit);
    fp32_t rcp[3];
    fp32_t near[3];
    fp32_t far[3];
    fp32_t lo_near;
    fp32_t lo_far;
    fp32_t hi_near;
    fp32_t hi_far;
    rcp = '{ray.rcp.x, ray.rcp.y, ray.rcp.z};
    for (int axis = 0; axis < 3; axis++) begin
      slab_plane(box_plane(node, child, axis, 1'b0), vec_get(ray.org, axis), rcp[axis],
                 ray.rcp_overflow[axis], rcp[axis][31], lo_near, lo_far);
      slab_plane(box_plane(node, child, axis, 1'b1), vec_get(ray.org, axis), rcp[axis],
                 ray.rcp_overflow[axis], rcp[axis][31], hi_near, hi_far);
      near[axis] = sf_widen(sf_min(lo_near, hi_near), -widen_ulps(rcp[axis]));
      far[axis]  = sf_widen(sf_max(lo_far, hi_far), widen_ulps(rcp[axis]));
    end
    entry = sf_max(sf_max(sf_max(near[0], near[1]), near[2]), ray.tmin);
    exit  = sf_min(sf_min(sf_min(far[0], far[1]), far[2]), tc);
    return sf_le(entry, exit);
  endfunction

  function automatic box_hits_t box_test(box_node_t node, box_ray_t ray, fp32_t tc);
    box_hits_t hits;
    fp32_t entry;
    fp32_t exit;
    int position;

    hits.count = 0;
    for (int child = 0; child < CHILDREN; child++) begin
      if (!child_is_testable(node.child[child].kind)) continue;
      if (!box_child(node, child, ray, tc, entry, exit)) continue;

      // insert after every hit child with a lower or equal entry
      position = hits.count;
      while ((position > 0) && sf_lt(
          entry, hits.entry[position-1]
      )) begin
        hits.index[position] = hits.index[position-1];
        hits.child[position] = hits.child[position-1];
        hits.entry[position] = hits.entry[position-1];
        hits.exit[position]  = hits.exit[position-1];
        position--;
      end
      hits.index[position] = child;
      hits.child[position] = node.child[child];
      hits.entry[position] = entry;
      hits.exit[position]  = exit;
      hits.count++;
    end
    return hits;
  endfunction

  function automatic logic tri_opaque(logic [7:0] ray_flags, logic [7:0] inst_flags,
                                      logic [7:0] tri_flags);
    if (ray_flags[RAY_FLAG_FORCE_OPAQUE]) return 1'b1;
    if (ray_flags[RAY_FLAG_FORCE_NON_OPAQUE]) return 1'b0;
    if (inst_flags[INST_FLAG_FORCE_OPAQUE]) return 1'b1;
    if (inst_flags[INST_FLAG_FORCE_NON_OPAQUE]) return 1'b0;
    return tri_flags[TRI_FLAG_OPAQUE];
  endfunction

  function automatic logic sf_neg_pos_mix(fp32_t a, fp32_t b, fp32_t c);
    logic any_neg;
    logic any_pos;
    any_neg = sf_lt(a, FP_POS_ZERO) || sf_lt(b, FP_POS_ZERO) || sf_lt(c, FP_POS_ZERO);
    any_pos = sf_lt(FP_POS_ZERO, a) || sf_lt(FP_POS_ZERO, b) || sf_lt(FP_POS_ZERO, c);
    return any_neg && any_pos;
  endfunction

  function automatic tri_res_t tri_test(tri_rec_t rec, tri_ray_t ray, fp32_t tc);
    tri_res_t res;
    vec3_t vertex[3];
    fp32_t rel_x[3];
    fp32_t rel_y[3];
    fp32_t rel_z[3];
    fp32_t sheared_x[3];
    fp32_t sheared_y[3];
    fp32_t scaled_z[3];
    fp32_t edge_u;
    fp32_t edge_v;
    fp32_t edge_w;
    fp32_t det;
    fp32_t numer;
    fp32_t rd;
    logic culled;

    res = '0;
    res.prim_id = rec.prim_id;
    res.inst_id = ray.inst_id;
    res.opaque = tri_opaque(ray.ray_flags, ray.inst_flags, rec.flags);

    // translate and shear the vertices
    vertex = '{rec.v0, rec.v1, rec.v2};
    for (int i = 0; i < 3; i++) begin
      rel_x[i] = sf_sub(vec_get(vertex[i], int'(ray.kx)), vec_get(ray.org, int'(ray.kx)));
      rel_y[i] = sf_sub(vec_get(vertex[i], int'(ray.ky)), vec_get(ray.org, int'(ray.ky)));
      rel_z[i] = sf_sub(vec_get(vertex[i], int'(ray.kz)), vec_get(ray.org, int'(ray.kz)));
      sheared_x[i] = sf_add(rel_x[i], fp_neg(sf_mul(ray.shear_x, rel_z[i])));
      sheared_y[i] = sf_add(rel_y[i], fp_neg(sf_mul(ray.shear_y, rel_z[i])));
    end

    // edge functions
    edge_u = sf_add(sf_mul(sheared_x[2], sheared_y[1]), fp_neg(sf_mul(sheared_y[2], sheared_x[1])));
    edge_v = sf_add(sf_mul(sheared_x[0], sheared_y[2]), fp_neg(sf_mul(sheared_y[0], sheared_x[2])));
    edge_w = sf_add(sf_mul(sheared_x[1], sheared_y[0]), fp_neg(sf_mul(sheared_y[1], sheared_x[0])));
    if (sf_neg_pos_mix(edge_u, edge_v, edge_w)) return res;
    det = sf_add(sf_add(edge_u, edge_v), edge_w);
    if (sf_is_zero(det)) return res;

    // scaled distance and the divide
    for (int i = 0; i < 3; i++) scaled_z[i] = sf_mul(ray.shear_z, rel_z[i]);
    numer = sf_add(
        sf_add(
            sf_mul(edge_u, scaled_z[0]), sf_mul(edge_v, scaled_z[1])
        ),
        sf_mul(
            edge_w, scaled_z[2])
    );
    rd = sf_rcp(det);
    res.t = sf_mul(numer, rd);
    res.u = sf_mul(edge_v, rd);
    res.v = sf_mul(edge_w, rd);

    // facing and culling
    res.front_face = sf_lt(FP_POS_ZERO, det) ^ ray.inst_flags[INST_FLAG_FLIP_FACING];
    culled = !ray.inst_flags[INST_FLAG_CULL_DISABLE] &&
        ((ray.ray_flags[RAY_FLAG_CULL_BACK] && !res.front_face) ||
         (ray.ray_flags[RAY_FLAG_CULL_FRONT] && res.front_face));
    res.hit = !culled && sf_le(ray.tmin, res.t) && sf_le(res.t, tc);
    return res;
  endfunction

  // Quantized triangle lines

  // Exact FP32 value of a 16-bit offset
  function automatic fp32_t sf_from_offset(logic [QTRI_OFFSET_W-1:0] q);
    int lead;
    logic [22:0] frac;
    if (q == 0) return FP_POS_ZERO;
    lead = QTRI_OFFSET_W - 1;
    while (!q[lead]) lead--;
    frac = 23'({7'b0, q} << (23 - lead));
    return {1'b0, 8'(127 + lead), frac};
  endfunction

  // Exact 2^e for -128 <= e <= 127, a denormal below -126
  function automatic fp32_t sf_pow2(logic signed [7:0] e);
    if (int'(e) >= -126) return {1'b0, 8'(int'(e) + 127), 23'b0};
    return {1'b0, 8'h00, 23'(32'd1 << (int'(e) + 149))};
  endfunction

  function automatic fp32_t qtri_deq(fp32_t org, logic [QTRI_OFFSET_W-1:0] q, logic signed [7:0] e);
    return sf_add(org, sf_mul(sf_from_offset(q), sf_pow2(e)));
  endfunction

  function automatic vec3_t qtri_vertex(qtri_line_t line, int k);
    return vec_make(qtri_deq(line.org.x, line.vertex[k].x, line.exp_x),
                    qtri_deq(line.org.y, line.vertex[k].y, line.exp_y),
                    qtri_deq(line.org.z, line.vertex[k].z, line.exp_z));
  endfunction

  // Triangle j of a line as a triangle record; missing is set when an index names vertex 6 or 7
  function automatic tri_rec_t qtri_record(input qtri_line_t line, input int j,
                                           output logic missing);
    tri_rec_t rec;
    qtri_index_t index;
    index = line.index[j];
    missing = (int'(index.v0) >= QTRI_VERTICES) || (int'(index.v1) >= QTRI_VERTICES) ||
        (int'(index.v2) >= QTRI_VERTICES);
    rec = '0;
    if (!missing) begin
      rec.v0 = qtri_vertex(line, int'(index.v0));
      rec.v1 = qtri_vertex(line, int'(index.v1));
      rec.v2 = qtri_vertex(line, int'(index.v2));
    end
    rec.prim_id = line.prim_base + 32'(j);
    rec.flags[TRI_FLAG_OPAQUE] = line.opaque[j];
    return rec;
  endfunction

  function automatic tri_res_t qtri_test(qtri_line_t line, int j, tri_ray_t ray, fp32_t tc);
    tri_res_t res;
    tri_rec_t rec;
    logic missing;
    rec = qtri_record(line, j, missing);
    if (!missing) return tri_test(rec, ray, tc);
    res = '0;
    res.prim_id = rec.prim_id;
    res.inst_id = ray.inst_id;
    res.opaque = tri_opaque(ray.ray_flags, ray.inst_flags, rec.flags);
    return res;
  endfunction

  // Instance-space origin and direction; enter is low when the masks miss
  function automatic logic inst_transform(input inst_rec_t rec, input world_ray_t ray,
                                          output vec3_t org, output vec3_t dir);
    fp32_t org_row[3];
    fp32_t dir_row[3];
    fp32_t m[4];
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 4; col++) m[col] = rec.xform[4*row+col];
      org_row[row] = sf_add(
          sf_add(
              sf_add(sf_mul(m[0], ray.org.x), sf_mul(m[1], ray.org.y)), sf_mul(m[2], ray.org.z)
          ),
          m[3]
      );
      dir_row[row] =
          sf_add(sf_add(sf_mul(m[0], ray.dir.x), sf_mul(m[1], ray.dir.y)), sf_mul(m[2], ray.dir.z));
    end
    org = vec_make(org_row[0], org_row[1], org_row[2]);
    dir = vec_make(dir_row[0], dir_row[1], dir_row[2]);
    return (ray.mask & rec.mask) != 8'h00;
  endfunction

  // Time where it is used: -0 and every negative value act as 0, every value above 1 as 1
  function automatic fp32_t motion_time(fp32_t ray_time);
    if (ray_time[31]) return FP_POS_ZERO;
    if (ray_time[30:0] >= FP_ONE[30:0]) return FP_ONE;
    return ray_time;
  endfunction

  // One matrix element at a clamped time; both ends are selected, not computed
  function automatic fp32_t motion_element(fp32_t m0, fp32_t m1, fp32_t t);
    if (t == FP_POS_ZERO) return m0;
    if (t == FP_ONE) return m1;
    return sf_add(sf_mul(sf_sub(FP_ONE, t), m0), sf_mul(t, m1));
  endfunction

  // Record of line 0 with its matrix interpolated toward the one of line 1
  function automatic inst_rec_t motion_record(inst_rec_t line0, inst_rec_t line1, fp32_t ray_time);
    inst_rec_t rec;
    fp32_t t;
    rec = line0;
    t = motion_time(ray_time);
    for (int e = 0; e < XFORM_ROWS * XFORM_COLS; e++) begin
      rec.xform[e] = motion_element(line0.xform[e], line1.xform[e], t);
    end
    return rec;
  endfunction

  // Closest-hit order: t, then prim_id, then inst_id
  function automatic logic hit_before(fp32_t t_a, logic [31:0] prim_a, logic [31:0] inst_a,
                                      fp32_t t_b, logic [31:0] prim_b, logic [31:0] inst_b);
    if (sf_lt(t_a, t_b)) return 1'b1;
    if (!sf_eq(t_a, t_b)) return 1'b0;
    if (prim_a != prim_b) return prim_a < prim_b;
    return inst_a < inst_b;
  endfunction

  // Memory image

  class bhr_mem_image;
    logic [AXI_DATA_W-1:0] words[bit [ADDR_W-5:0]];

    function void write_word(addr_t addr, logic [AXI_DATA_W-1:0] data,
                             logic [AXI_STRB_W-1:0] strb = '1);
      logic [AXI_DATA_W-1:0] word;
      word = read_word(addr);
      for (int i = 0; i < AXI_STRB_W; i++) if (strb[i]) word[8*i+:8] = data[8*i+:8];
      words[addr[ADDR_W-1:4]] = word;
    endfunction

    // Unwritten memory reads as zero
    function logic [AXI_DATA_W-1:0] read_word(addr_t addr);
      return words.exists(addr[ADDR_W-1:4]) ? words[addr[ADDR_W-1:4]] : '0;
    endfunction

    function bit has_word(addr_t addr);
      return words.exists(addr[ADDR_W-1:4]);
    endfunction

    function void write_line(addr_t addr, line_t data);
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        write_word({addr[ADDR_W-1:LINE_OFFSET_W], 6'(16 * beat)},
                   data[AXI_DATA_W*beat+:AXI_DATA_W]);
      end
    endfunction

    function line_t read_line(addr_t addr);
      line_t data;
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        data[AXI_DATA_W*beat+:AXI_DATA_W] =
            read_word({addr[ADDR_W-1:LINE_OFFSET_W], 6'(16 * beat)});
      end
      return data;
    endfunction

    function line_t read_ptr(line_ptr_t ptr);
      return read_line({ptr, 6'b0});
    endfunction

    // Lines of "address data" in hex; blank lines and lines starting with # are skipped
    function int load_hex(string path);
      int fd;
      int lines;
      string text;
      addr_t addr;
      line_t data;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "memory image %s cannot be opened", path);
      lines = 0;
      while ($fgets(
          text, fd
      ) > 0) begin
        if ((text.len() < 2) || (text[0] == "#")) continue;
        if ($sscanf(text, "%h %h", addr, data) != 2) $fatal(1, "bad line in %s: %s", path, text);
        if (addr[LINE_OFFSET_W-1:0] != '0) $fatal(1, "unaligned line in %s: %s", path, text);
        write_line(addr, data);
        lines++;
      end
      $fclose(fd);
      return lines;
    endfunction
  endclass

  // One hex value per line, for files of rays
  function automatic int load_rays(string path, ref ray_t rays[$]);
    int fd;
    string text;
    ray_t ray;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "ray file %s cannot be opened", path);
    while ($fgets(
        text, fd
    ) > 0) begin
      if ((text.len() < 2) || (text[0] == "#")) continue;
      if ($sscanf(text, "%h", ray) != 1) $fatal(1, "bad line in %s: %s", path, text);
      rays.push_back(ray);
    end
    $fclose(fd);
    return rays.size();
  endfunction

  // Scene description written by the scene generator
  class bhr_scene;
    bhr_mem_image mem;
    ray_t rays[$];
    addr_t tlas_root;
    vec3_t scene_min;
    vec3_t rcp_extent;
    logic [31:0] policy_seed;
    int unsigned accept_percent;
    int unsigned lines;

    function new();
      mem = new();
      policy_seed = 1;
      accept_percent = 100;
    endfunction

    // Scenes written before rays had a time keep user bits in 321:290, and load gives those rays a
    // time of +0 so that they stay valid. A scene whose rays carry times says so with "ray_times 1".
    function void load(string dir);
      int fd;
      string text;
      string key;
      logic timed;
      logic [63:0] first;
      logic [63:0] second;
      logic [63:0] third;
      timed = 1'b0;
      fd = $fopen({dir, "/scene.txt"}, "r");
      if (fd == 0) $fatal(1, "scene file %s/scene.txt cannot be opened", dir);
      while ($fgets(
          text, fd
      ) > 0) begin
        if ((text.len() < 2) || (text[0] == "#")) continue;
        if ($sscanf(text, "%s", key) != 1) $fatal(1, "bad line in %s/scene.txt: %s", dir, text);

        // each key has its own count of values
        case (key)
          "tlas_root": begin
            if ($sscanf(text, "%s %h", key, first) != 2) $fatal(1, "bad line: %s", text);
            tlas_root = first[ADDR_W-1:0];
          end
          "scene_min", "rcp_extent": begin
            if ($sscanf(text, "%s %h %h %h", key, first, second, third) != 4) begin
              $fatal(1, "bad line: %s", text);
            end
            if (key == "scene_min") scene_min = vec_make(first[31:0], second[31:0], third[31:0]);
            else rcp_extent = vec_make(first[31:0], second[31:0], third[31:0]);
          end
          "policy": begin
            if ($sscanf(text, "%s %h %h", key, first, second) != 3) $fatal(1, "bad line: %s", text);
            policy_seed = first[31:0];
            accept_percent = int'(second[31:0]);
          end
          "ray_times": begin
            if ($sscanf(text, "%s %h", key, first) != 2) $fatal(1, "bad line: %s", text);
            timed = first[0];
          end
          default: ;
        endcase
      end
      $fclose(fd);
      lines = mem.load_hex({dir, "/mem.hex"});
      void'(load_rays({dir, "/rays.hex"}, rays));
      if (!timed) foreach (rays[i]) rays[i].ray_time = FP_POS_ZERO;
    endfunction
  endclass

  // Verdicts

  function automatic logic [31:0] mix32(logic [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h85eb_ca6b;
    x = x ^ (x >> 13);
    x = x * 32'hc2b2_ae35;
    x = x ^ (x >> 16);
    return x;
  endfunction

  // Deterministic answer per (tag, prim_id, inst_id), so that the order of candidates does not matter
  class bhr_verdict_policy;
    logic [31:0] seed;
    int unsigned accept_percent;
    int unsigned terminate_percent;
    real proc_t_low;
    real proc_t_high;

    function new(logic [31:0] seed_value = 1, int unsigned accept_value = 100,
                 int unsigned terminate_value = 0);
      seed = seed_value;
      accept_percent = accept_value;
      terminate_percent = terminate_value;
      proc_t_low = 0.0;
      proc_t_high = 100.0;
    endfunction

    function logic [31:0] hash(logic [TAG_W-1:0] tag, logic [31:0] prim_id, logic [31:0] inst_id);
      return mix32(seed ^ mix32({16'b0, tag} ^ mix32(prim_id ^ mix32(inst_id))));
    endfunction

    virtual function verdict_kind_e decide(logic [TAG_W-1:0] tag, logic [31:0] prim_id,
                                           logic [31:0] inst_id);
      int unsigned draw;
      draw = hash(tag, prim_id, inst_id) % 100;
      if (draw < accept_percent) return VERDICT_ACCEPT;
      if (draw < accept_percent + terminate_percent) return VERDICT_TERMINATE;
      return VERDICT_IGNORE;
    endfunction

    virtual function fp32_t procedural_t(logic [TAG_W-1:0] tag, logic [31:0] prim_id,
                                         logic [31:0] inst_id);
      real fraction;
      fraction = real'(mix32(hash(tag, prim_id, inst_id)) >> 8) / 16777216.0;
      return sf_from_real(proc_t_low + (proc_t_high - proc_t_low) * fraction);
    endfunction

    // Verdict for the port
    function verdict_t answer(cand_t cand);
      verdict_t verdict;
      verdict = '0;
      verdict.kind = decide(cand.tag, cand.prim_id, cand.inst_id);
      verdict.slot = cand.slot;
      if (cand.kind == CAND_PROCEDURAL)
        verdict.t = procedural_t(cand.tag, cand.prim_id, cand.inst_id);
      return verdict;
    endfunction
  endclass

  // Traversal

  // One hit that the ray accepts; path_entry is the largest entry distance of the boxes above it
  typedef struct {
    fp32_t t;
    fp32_t u;
    fp32_t v;
    logic [31:0] prim_id;
    logic [31:0] inst_id;
    logic front_face;
    logic procedural;
    logic terminate;
    fp32_t path_entry;
  } model_hit_t;

  class bhr_model_result;
    ray_t ray;
    status_e status;
    model_hit_t closest;
    model_hit_t accepted[$];
    model_hit_t offered[$];
    logic ends_early;
    logic order_safe;
    int unsigned nodes;
    int unsigned triangles;
    int unsigned instances;
    int unsigned motion_records;
    int unsigned unsupported;
    logic lines[line_ptr_t];
    logic unread[line_ptr_t];
    fp32_t second_entry[line_ptr_t];
    int unsigned quantized;
    int unsigned quant_steps[line_ptr_t];
    fp32_t quant_entry[line_ptr_t];
    int unsigned stack_bound;

    function hit_t expected(logic epoch);
      hit_t hit;
      hit = '0;
      hit.inst_id = INST_NONE;
      hit.tag = ray.tag;
      hit.ctx = ray.ctx;
      hit.status = status;
      hit.epoch = epoch;
      if (status == ST_HIT) begin
        hit.t = closest.t;
        hit.u = closest.u;
        hit.v = closest.v;
        hit.prim_id = closest.prim_id;
        hit.inst_id = closest.inst_id;
        hit.front_face = closest.front_face;
      end
      return hit;
    endfunction

    function logic same_hit(hit_t hit, model_hit_t candidate);
      return (hit.t == candidate.t) && (hit.u == candidate.u) && (hit.v == candidate.v) &&
          (hit.prim_id == candidate.prim_id) && (hit.inst_id == candidate.inst_id) &&
          (hit.front_face == candidate.front_face);
    endfunction

    // A candidate the ray may present: a non-opaque triangle hit or a procedural leaf it reaches
    function logic allows_candidate(cand_t cand);
      if ((cand.tag != ray.tag) || (cand.ctx != ray.ctx) || (cand.rsvd != '0)) return 1'b0;
      foreach (offered[i]) begin
        if ((cand.kind == CAND_PROCEDURAL) != offered[i].procedural) continue;
        if ((cand.t == offered[i].t) && (cand.u == offered[i].u) && (cand.v == offered[i].v) &&
            (cand.prim_id == offered[i].prim_id) && (cand.inst_id == offered[i].inst_id) &&
            (cand.front_face == offered[i].front_face)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Line 1 of a motion record, or a quantized triangle line, that the ray reads in every traversal
    // order. No accepted hit may lie below the entry distance of the boxes above it, or a box on its
    // path can be culled, and the ray must not be able to end early.
    function logic must_read(line_ptr_t line);
      fp32_t entry;
      if (ends_early) return 1'b0;
      if (second_entry.exists(line)) begin
        entry = second_entry[line];
        if (quant_entry.exists(line)) entry = sf_min(entry, quant_entry[line]);
      end else if (quant_entry.exists(line)) begin
        entry = quant_entry[line];
      end else begin
        return 1'b0;
      end
      foreach (accepted[i]) if (sf_lt(accepted[i].t, entry)) return 1'b0;
      return 1'b1;
    endfunction

    // A result the specification allows for this ray; why names the first difference
    function logic allows(hit_t hit, output string why);
      hit_t want;
      logic found;
      want = expected(hit.epoch);
      why  = "";
      if ((hit.tag != want.tag) || (hit.ctx != want.ctx) || (hit.rsvd != '0)) begin
        why = "tag, context or reserved bits differ";
        return 1'b0;
      end
      if (!ends_early && order_safe) begin
        if (hit == want) return 1'b1;
        why = $sformatf("expected %h", want);
        return 1'b0;
      end

      // the ray may end early or miss a box, so any accepted hit that no closer unculled hit beats
      if (hit.status == ST_MISS) begin
        if (accepted.size() == 0) return 1'b1;
        why = "miss, but the ray has accepted hits";
        return 1'b0;
      end
      if (hit.status != ST_HIT) begin
        why = "status differs";
        return 1'b0;
      end
      found = 1'b0;
      foreach (accepted[i]) if (same_hit(hit, accepted[i])) found = 1'b1;
      if (!found) begin
        why = "not one of the ray's accepted hits";
        return 1'b0;
      end
      if (ends_early) return 1'b1;
      foreach (accepted[i]) begin
        if (hit_before(
                accepted[i].t,
                accepted[i].prim_id,
                accepted[i].inst_id,
                hit.t,
                hit.prim_id,
                hit.inst_id
            ) && sf_le(
                accepted[i].path_entry, hit.t
            )) begin
          why = $sformatf(
              "prim %0d inst %0d is closer and cannot be culled",
              accepted[i].prim_id,
              accepted[i].inst_id
          );
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction
  endclass

  function automatic logic same_place(model_hit_t a, model_hit_t b);
    return (a.t == b.t) && (a.prim_id == b.prim_id) && (a.inst_id == b.inst_id) &&
        (a.procedural == b.procedural);
  endfunction

  // A node to visit and the ray frame (world or one instance) it is tested in
  typedef struct {
    line_ptr_t ptr;
    int frame;
    fp32_t path_entry;
    int unsigned depth;
  } model_visit_t;

  typedef struct {
    box_ray_t box_ray;
    tri_ray_t tri_ray;
  } model_space_t;

  class bhr_model_tracer;
    bhr_mem_image mem;
    bhr_verdict_policy policy;

    function new(bhr_mem_image image, bhr_verdict_policy answers = null);
      mem = image;
      policy = answers;
      if (policy == null) policy = new();
    endfunction

    local function void take(bhr_model_result res, model_hit_t hit);
      res.accepted.push_back(hit);
      if ((res.status != ST_HIT) || hit_before(
              hit.t,
              hit.prim_id,
              hit.inst_id,
              res.closest.t,
              res.closest.prim_id,
              res.closest.inst_id
          )) begin
        res.closest = hit;
        res.status  = ST_HIT;
      end
    endfunction

    // Triangle hit: opaque hits are accepted, the others go to the policy
    local function void triangle_hit(bhr_model_result res, tri_res_t found, fp32_t path_entry);
      model_hit_t hit;
      verdict_kind_e kind;
      hit.t = found.t;
      hit.u = found.u;
      hit.v = found.v;
      hit.prim_id = found.prim_id;
      hit.inst_id = found.inst_id;
      hit.front_face = found.front_face;
      hit.procedural = 1'b0;
      hit.terminate = 1'b0;
      hit.path_entry = path_entry;
      if (!found.opaque) begin
        res.offered.push_back(hit);
        kind = policy.decide(res.ray.tag, found.prim_id, found.inst_id);
        if (kind == VERDICT_IGNORE) return;
        hit.terminate = (kind == VERDICT_TERMINATE);
      end
      take(res, hit);
    endfunction

    local function void procedural_hit(bhr_model_result res, logic [31:0] prim_id,
                                       logic [31:0] inst_id, fp32_t path_entry);
      model_hit_t hit;
      verdict_kind_e kind;
      hit.t = FP_POS_ZERO;
      hit.u = FP_POS_ZERO;
      hit.v = FP_POS_ZERO;
      hit.prim_id = prim_id;
      hit.inst_id = inst_id;
      hit.front_face = 1'b0;
      hit.procedural = 1'b1;
      hit.terminate = 1'b0;
      hit.path_entry = path_entry;
      res.offered.push_back(hit);
      kind = policy.decide(res.ray.tag, prim_id, inst_id);
      if (kind == VERDICT_IGNORE) return;
      hit.t = policy.procedural_t(res.ray.tag, prim_id, inst_id);
      if (!sf_le(res.ray.tmin, hit.t) || !sf_le(hit.t, res.ray.tmax)) return;
      hit.terminate = (kind == VERDICT_TERMINATE);
      take(res, hit);
    endfunction

    // Every box is tested against [tmin, tmax], so the set of hits does not depend on the order
    function bhr_model_result trace(ray_t ray, line_ptr_t tlas_root);
      bhr_model_result res;
      model_visit_t work[$];
      model_visit_t visit;
      model_visit_t next;
      model_space_t frames[$];
      logic [31:0] frame_inst[$];
      world_ray_t world;
      box_node_t node;
      box_hits_t hits;
      child_ref_t child;
      tri_rec_t tri_rec;
      qtri_line_t qtri_line;
      int line_index;
      tri_res_t tri_res;
      inst_rec_t inst;
      inst_rec_t second;
      line_ptr_t line_ptr;
      vec3_t inst_org;
      vec3_t inst_dir;
      model_space_t world_space;
      model_space_t inst_space;
      logic [31:0] prim_id;

      res = new();
      res.ray = ray;
      res.status = ST_MISS;
      res.ends_early = 1'b0;
      res.order_safe = 1'b1;
      if (!ray_is_valid(ray)) begin
        res.status = ST_INVALID;
        return res;
      end

      // world-space setup
      ray_setup(ray.org, ray.dir, ray.tmin, ray.flags, INST_NONE, 8'h00, world_space.box_ray,
                world_space.tri_ray);
      frames.push_back(world_space);
      frame_inst.push_back(INST_NONE);
      world.ray_time = ray.ray_time;
      world.mask  = ray.mask;
      world.flags = ray.flags;
      world.tmin  = ray.tmin;
      world.dir   = ray.dir;
      world.org   = ray.org;
      res.stack_bound = 0;
      work.push_back('{ptr: tlas_root, frame: 0, path_entry: FP_NEG_INF, depth: 0});

      // Record every line the ray may read. The stack bound counts every hit child of every box
      // above a node, one more than the pushes of each, and one entry per instance entered, so the
      // design's stack never holds more than stack_bound entries. Line 1 of a motion record whose
      // mask fails goes into unread, since the ray must never read it. Each quantized triangle is
      // its own step with its own lookup of its line, and quant_steps counts those lookups.
      while (work.size() > 0) begin
        visit = work.pop_back();
        node  = box_node_t'(mem.read_ptr(visit.ptr));
        res.lines[visit.ptr] = 1'b1;
        res.nodes++;
        hits = box_test(node, frames[visit.frame].box_ray, ray.tmax);
        if (visit.depth + hits.count > res.stack_bound) res.stack_bound = visit.depth + hits.count;
        for (int h = 0; h < hits.count; h++) begin
          child = hits.child[h];
          next.frame = visit.frame;
          next.path_entry = sf_max(visit.path_entry, hits.entry[h]);
          next.depth = visit.depth + hits.count;
          case (child.kind)
            CHILD_BOX: begin
              next.ptr = child.ptr;
              work.push_back(next);
            end
            CHILD_TRI: begin
              for (int r = 0; r <= int'(child.count_m1); r++) begin
                tri_rec = tri_rec_t'(mem.read_ptr(child.ptr + line_ptr_t'(r)));
                res.lines[child.ptr+line_ptr_t'(r)] = 1'b1;
                res.triangles++;
                tri_res = tri_test(tri_rec, frames[visit.frame].tri_ray, ray.tmax);
                if (tri_res.hit) triangle_hit(res, tri_res, next.path_entry);
              end
            end
            CHILD_QTRI: begin
              for (int i = 0; i <= int'(child.count_m1); i++) begin
                line_index = i / QTRI_PER_LINE;
                line_ptr = child.ptr + line_ptr_t'(line_index);
                qtri_line = qtri_line_t'(mem.read_ptr(line_ptr));
                res.lines[line_ptr] = 1'b1;
                res.triangles++;
                res.quantized++;
                if (res.quant_steps.exists(line_ptr)) begin
                  res.quant_steps[line_ptr]++;
                  res.quant_entry[line_ptr] = sf_min(res.quant_entry[line_ptr], next.path_entry);
                end else begin
                  res.quant_steps[line_ptr] = 1;
                  res.quant_entry[line_ptr] = next.path_entry;
                end
                tri_res = qtri_test(qtri_line, i % QTRI_PER_LINE, frames[visit.frame].tri_ray,
                                    ray.tmax);
                if (tri_res.hit) triangle_hit(res, tri_res, next.path_entry);
              end
            end
            CHILD_INST: begin
              if (visit.frame != 0) begin
                res.unsupported++;
                continue;
              end
              for (int r = 0; r <= int'(child.count_m1); r++) begin
                inst = inst_rec_t'(mem.read_ptr(child.ptr + line_ptr_t'(r)));
                res.lines[child.ptr+line_ptr_t'(r)] = 1'b1;
                res.instances++;
                if (!inst_transform(inst, world, inst_org, inst_dir)) continue;
                ray_setup(inst_org, inst_dir, ray.tmin, ray.flags, inst.inst_id, inst.flags,
                          inst_space.box_ray, inst_space.tri_ray);
                frames.push_back(inst_space);
                frame_inst.push_back(inst.inst_id);
                work.push_back('{ptr: inst.blas_root, frame: frames.size() - 1,
                               path_entry: next.path_entry, depth: next.depth + 1});
              end
            end
            CHILD_MINST: begin
              if (visit.frame != 0) begin
                res.unsupported++;
                continue;
              end
              for (int r = 0; r <= int'(child.count_m1); r++) begin
                line_ptr = child.ptr + line_ptr_t'(2 * r);
                inst = inst_rec_t'(mem.read_ptr(line_ptr));
                res.lines[line_ptr] = 1'b1;
                res.instances++;
                res.motion_records++;
                if ((ray.mask & inst.mask) == 8'h00) begin
                  res.unread[line_ptr+1] = 1'b1;
                  continue;
                end
                second = inst_rec_t'(mem.read_ptr(line_ptr + 1));
                res.lines[line_ptr+1] = 1'b1;
                if (res.second_entry.exists(line_ptr + 1)) begin
                  res.second_entry[line_ptr+1] = sf_min(res.second_entry[line_ptr+1], next.path_entry);
                end else begin
                  res.second_entry[line_ptr+1] = next.path_entry;
                end
                void'(inst_transform(motion_record(inst, second, ray.ray_time), world, inst_org,
                                     inst_dir));
                ray_setup(inst_org, inst_dir, ray.tmin, ray.flags, inst.inst_id, inst.flags,
                          inst_space.box_ray, inst_space.tri_ray);
                frames.push_back(inst_space);
                frame_inst.push_back(inst.inst_id);
                work.push_back('{ptr: inst.blas_root, frame: frames.size() - 1,
                               path_entry: next.path_entry, depth: next.depth + 1});
              end
            end
            CHILD_PROC: begin
              if (ray.flags[RAY_FLAG_SKIP_PROCEDURAL]) continue;
              prim_id = child.ptr[31:0];
              procedural_hit(res, prim_id, frame_inst[visit.frame], next.path_entry);
            end
            default: ;
          endcase
        end
      end

      // a line that the ray reads by another way is no longer unread
      foreach (res.lines[ptr]) if (res.unread.exists(ptr)) res.unread.delete(ptr);

      // a ray that can end at a hit other than the closest has a set of allowed results
      foreach (res.accepted[i]) begin
        if (res.accepted[i].terminate) res.ends_early = 1'b1;
      end
      if (ray.flags[RAY_FLAG_TERMINATE_FIRST] && (res.accepted.size() > 1)) res.ends_early = 1'b1;

      // the closest hit can be culled only by another accepted hit below the entry of a box above it
      foreach (res.accepted[i]) begin
        if (!same_place(
                res.accepted[i], res.closest
            ) && sf_lt(
                res.accepted[i].t, res.closest.path_entry
            )) begin
          res.order_safe = 1'b0;
        end
      end
      return res;
    endfunction
  endclass

  // Bins and packets

  // Arrival order of every (context, epoch, bin); packets must take the rays from the front
  class bhr_packet_checker;
    build_e build;
    ray_t lists[int][$];
    int unsigned arrived;
    int unsigned packed_rays;
    int unsigned dropped;

    function new(build_e variant);
      build = variant;
    endfunction

    function int list_key(logic [CTX_W-1:0] ctx, logic epoch, int unsigned bin);
      return (int'(ctx) << 9) | (int'(epoch) << 8) | int'(bin);
    endfunction

    // Record an accepted ray under its bank; returns its bin, or -1 for an invalid ray
    function int arrive(ray_t ray, logic epoch, ctx_cfg_t cfg);
      int unsigned bin;
      if (!ray_is_valid(ray, build)) return -1;
      bin = ray_bin(ray, cfg, build);
      lists[list_key(ray.ctx, epoch, bin)].push_back(ray);
      arrived++;
      return bin;
    endfunction

    // Remove a ray that leaves its bin without a packet (abort); returns 0 if it is not held
    function logic drop(logic [CTX_W-1:0] ctx, logic [TAG_W-1:0] tag);
      foreach (lists[key]) begin
        if ((key >> 9) != int'(ctx)) continue;
        for (int i = 0; i < lists[key].size(); i++) begin
          if (lists[key][i].tag == tag) begin
            lists[key].delete(i);
            dropped++;
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    // A packet is legal when its rays are the next rays of one (context, epoch, bin) list sequence
    function logic check(logic [CTX_W-1:0] ctx, logic epoch, int unsigned bin, ray_t rays[$],
                         output string why, input int unsigned exact_count = 0);
      int key;
      why = "";
      if ((rays.size() == 0) || (rays.size() > PACKET_MAX)) begin
        why = $sformatf("packet of %0d rays", rays.size());
        return 1'b0;
      end
      if ((exact_count != 0) && (rays.size() != exact_count)) begin
        why = $sformatf("packet of %0d rays, expected %0d", rays.size(), exact_count);
        return 1'b0;
      end
      foreach (rays[i]) begin
        if (rays[i].ctx != ctx) begin
          why = $sformatf("ray %0d (tag %h) belongs to context %0d", i, rays[i].tag, rays[i].ctx);
          return 1'b0;
        end
      end
      key = list_key(ctx, epoch, bin);
      if (!lists.exists(key) || (lists[key].size() < rays.size())) begin
        why = $sformatf("context %0d epoch %0d bin %0d holds fewer than %0d rays", ctx, epoch, bin,
                        rays.size());
        return 1'b0;
      end
      foreach (rays[i]) begin
        if (rays[i] != lists[key][i]) begin
          why = $sformatf("ray %0d is tag %h, expected tag %h", i, rays[i].tag, lists[key][i].tag);
          return 1'b0;
        end
      end
      repeat (rays.size()) void'(lists[key].pop_front());
      packed_rays += rays.size();
      return 1'b1;
    endfunction

    function int unsigned waiting();
      int unsigned total;
      total = 0;
      foreach (lists[key]) total += lists[key].size();
      return total;
    endfunction
  endclass

  // Queue occupancy

  typedef struct {
    real empty;
    real mean;
    real loss;
    real delay;
  } queue_estimate_t;

  // Finite input queue of size k with arrival probability p per cycle and head-of-line blocking
  // probability q per cycle. The weights follow the balance equations and are normalized by sum,
  // in logarithms so that p or q near one stay finite.
  function automatic queue_estimate_t markov_queue(int unsigned size, real arrival, real blocking);
    queue_estimate_t estimate;
    real p;
    real q;
    real log_ratio;
    real log_weight[];
    real peak;
    real total;
    real state_prob;

    p = (arrival < 1.0e-12) ? 1.0e-12 : ((arrival > 1.0 - 1.0e-12) ? 1.0 - 1.0e-12 : arrival);
    q = (blocking < 1.0e-12) ? 1.0e-12 : ((blocking > 1.0 - 1.0e-12) ? 1.0 - 1.0e-12 : blocking);
    log_ratio = $ln(p * q) - $ln((1.0 - p) * (1.0 - q));

    // weights of states 0 .. size, the full state without the arrival factor
    log_weight = new[size + 1];
    for (int i = 0; i <= int'(size); i++) log_weight[i] = i * log_ratio;
    if (size > 0) log_weight[size] += $ln(1.0 - p);
    peak = log_weight[0];
    foreach (log_weight[i]) if (log_weight[i] > peak) peak = log_weight[i];
    total = 0.0;
    foreach (log_weight[i]) total += $exp(log_weight[i] - peak);

    // mean, loss and delay
    estimate.mean = 0.0;
    foreach (log_weight[i]) begin
      state_prob = $exp(log_weight[i] - peak) / total;
      estimate.mean += i * state_prob;
    end
    estimate.empty = $exp(log_weight[0] - peak) / total;
    estimate.loss  = (size > 0) ? $exp(log_weight[size] - peak) / total : 1.0;
    estimate.delay = (estimate.loss < 1.0) ? estimate.mean / (p * (1.0 - estimate.loss)) : 0.0;
    return estimate;
  endfunction

  function automatic real markov_mean_occupancy(int unsigned size, real arrival, real blocking);
    queue_estimate_t estimate;
    estimate = markov_queue(size, arrival, blocking);
    return estimate.mean;
  endfunction

endpackage
