// Intake and key testbench
module bhr_key_tb;
  import bhr_pkg::*;
  import bhr_model_pkg::ray_bin;
  import bhr_model_pkg::sort_key;
  import bhr_model_pkg::model_key_t;

  parameter int BUILD_SEL = 0;
  localparam build_e BUILD = build_e'(BUILD_SEL);
  localparam int BIN_COUNT = (BUILD == BUILD_SORT) ? 128 : 64;
  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam logic [31:0] QNAN = 32'h7fc0_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(HALF_PERIOD) clk = !clk;

  bhr_vr_if #(.T(ray_t)) ray_in ();
  bhr_vr_if #(.T(keyed_ray_t)) keyed_out ();
  bhr_vr_if #(.T(hit_t)) invalid_out ();
  bhr_cfg_if cfg ();
  bhr_evt_if evt ();

  bhr_key #(
      .BUILD(BUILD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ray_in(ray_in.dst),
      .keyed_out(keyed_out.src),
      .invalid_out(invalid_out.src),
      .cfg(cfg.unit),
      .evt(evt.key)
  );

  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference arithmetic: exact binary32 add and multiply with one rounding to nearest even
  // ---------------------------------------------------------------------------------------------

  localparam int WIDE = 320;
  typedef logic [WIDE-1:0] wide_t;

  // Value of a finite number as sig * 2^scale
  function automatic void split(input logic [31:0] f, output logic [23:0] sig, output int scale);
    if (f[30:23] == 8'd0) begin
      sig   = {1'b0, f[22:0]};
      scale = -149;
    end else begin
      sig   = {1'b1, f[22:0]};
      scale = int'(f[30:23]) - 150;
    end
  endfunction

  function automatic bit is_nan(input logic [31:0] f);
    return f[30:23] == 8'hff && f[22:0] != 0;
  endfunction

  function automatic bit is_inf(input logic [31:0] f);
    return f[30:23] == 8'hff && f[22:0] == 0;
  endfunction

  function automatic bit is_zero(input logic [31:0] f);
    return f[30:0] == 0;
  endfunction

  // Round magnitude * 2^scale, magnitude nonzero
  function automatic logic [31:0] round_value(input bit sign, input wide_t magnitude,
                                              input int scale);
    int top;
    int lead;
    int lsb;
    int shift;
    wide_t q;
    bit guard;
    bit sticky;
    int exp_field;
    top = -1;
    for (int i = WIDE - 1; i >= 0; i--) begin
      if (magnitude[i]) begin
        top = i;
        break;
      end
    end
    lead = top + scale;
    lsb  = lead - 23;
    if (lsb < -149) lsb = -149;
    shift = lsb - scale;
    if (shift <= 0) begin
      q = magnitude << (-shift);
      guard = 0;
      sticky = 0;
    end else begin
      q = magnitude >> shift;
      guard = magnitude[shift-1];
      sticky = (shift > 1) ? |(magnitude << (WIDE + 1 - shift)) : 1'b0;
    end
    if (guard && (sticky || q[0])) q = q + 1;
    if (q[24]) begin
      q = q >> 1;
      lsb++;
    end
    if (!q[23]) return {sign, 8'd0, q[22:0]};
    exp_field = lsb + 150;
    if (exp_field >= 255) return {sign, 8'hff, 23'd0};
    return {sign, exp_field[7:0], q[22:0]};
  endfunction

  function automatic logic [31:0] ref_add(input logic [31:0] a, input logic [31:0] b);
    logic [23:0] sig_a;
    logic [23:0] sig_b;
    int scale_a;
    int scale_b;
    int low;
    wide_t mag_a;
    wide_t mag_b;
    if (is_nan(a) || is_nan(b)) return QNAN;
    if (is_inf(a) && is_inf(b)) return (a[31] == b[31]) ? a : QNAN;
    if (is_inf(a)) return a;
    if (is_inf(b)) return b;
    if (is_zero(a) && is_zero(b)) return {a[31] & b[31], 31'd0};
    split(a, sig_a, scale_a);
    split(b, sig_b, scale_b);
    low   = (scale_a < scale_b) ? scale_a : scale_b;
    mag_a = wide_t'(sig_a) << (scale_a - low);
    mag_b = wide_t'(sig_b) << (scale_b - low);
    if (a[31] == b[31]) return round_value(a[31], mag_a + mag_b, low);
    if (mag_a > mag_b) return round_value(a[31], mag_a - mag_b, low);
    if (mag_b > mag_a) return round_value(b[31], mag_b - mag_a, low);
    return 32'h0;
  endfunction

  function automatic logic [31:0] ref_mul(input logic [31:0] a, input logic [31:0] b);
    logic [23:0] sig_a;
    logic [23:0] sig_b;
    int scale_a;
    int scale_b;
    bit sign;
    sign = a[31] ^ b[31];
    if (is_nan(a) || is_nan(b)) return QNAN;
    if ((is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b))) return QNAN;
    if (is_inf(a) || is_inf(b)) return {sign, 8'hff, 23'd0};
    if (is_zero(a) || is_zero(b)) return {sign, 31'd0};
    split(a, sig_a, scale_a);
    split(b, sig_b, scale_b);
    return round_value(sign, wide_t'(sig_a) * wide_t'(sig_b), scale_a + scale_b);
  endfunction

  // floor(s * 2^g) limited to 0 .. 2^g - 1
  function automatic int ref_to_fixed(input logic [31:0] s, input int g);
    logic [23:0] sig;
    int scale;
    int shift;
    if (s[31] || is_nan(s) || is_zero(s)) return 0;
    if (s[30:23] >= 8'd127) return (1 << g) - 1;
    split(s, sig, scale);
    shift = -(scale + g);
    if (shift >= 24) return 0;
    return int'(sig >> shift);
  endfunction

  // Ordered compare of two non-NaN values, both zeros equal
  function automatic longint ordered(input logic [31:0] f);
    longint magnitude = longint'(f[30:0]);
    return f[31] ? -magnitude : magnitude;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference key
  // ---------------------------------------------------------------------------------------------

  function automatic bit ref_invalid(input ray_t ray);
    if (is_nan(ray.org.x) || is_nan(ray.org.y) || is_nan(ray.org.z) || is_nan(ray.tmin)) return 1;
    if (is_nan(ray.dir.x) || is_nan(ray.dir.y) || is_nan(ray.dir.z) || is_nan(ray.tmax)) return 1;
    if (BUILD == BUILD_FULL && is_nan(ray.ray_time)) return 1;
    if (ordered(ray.tmin) > ordered(ray.tmax)) return 1;
    return is_zero(ray.dir.x) && is_zero(ray.dir.y) && is_zero(ray.dir.z);
  endfunction

  // Magnitude in units of 2^-149, an infinity as 2^128 the way its bits read
  function automatic wide_t ref_magnitude(input logic [31:0] f);
    logic [23:0] sig;
    sig = {f[30:23] != 8'd0, f[22:0]};
    if (f[30:23] == 8'd0) return wide_t'(sig);
    return wide_t'(sig) << (int'(f[30:23]) - 1);
  endfunction

  // Quarter steps of |minor| against |dominant|, a boundary counting to the upper step
  function automatic int ref_face_step(input logic [31:0] minor, input logic [31:0] dominant);
    wide_t quadruple;
    wide_t top;
    int steps;
    quadruple = ref_magnitude(minor) << 2;
    top = ref_magnitude(dominant);
    steps = 0;
    for (int k = 1; k <= 3; k++) if (quadruple >= top * wide_t'(k)) steps++;
    return steps;
  endfunction

  function automatic int ref_bin(input ray_t ray, input ctx_cfg_t bank);
    logic [31:0] org[3];
    logic [31:0] dir[3];
    logic [31:0] low[3];
    logic [31:0] rcp[3];
    int grid[3];
    int coord[3];
    int morton;
    int octant;
    int face;
    int key;
    int masked;
    int width;
    int fold;
    int face_u;
    int face_v;
    org = '{ray.org.x, ray.org.y, ray.org.z};
    dir = '{ray.dir.x, ray.dir.y, ray.dir.z};
    low = '{bank.scene_min.x, bank.scene_min.y, bank.scene_min.z};
    rcp = '{bank.rcp_extent.x, bank.rcp_extent.y, bank.rcp_extent.z};
    if (bank.bypass) return int'(bank.bin_base) % BIN_COUNT;

    // Quantize each axis to its grid, aligned to four bits
    for (int a = 0; a < 3; a++) begin
      grid[a] = int'(bank.grid_bits[a]);
      if (grid[a] < 2) grid[a] = 2;
      if (grid[a] > 4) grid[a] = 4;
      coord[a] =
          ref_to_fixed(ref_mul(ref_add(org[a], {~low[a][31], low[a][30:0]}), rcp[a]), grid[a]);
      coord[a] = coord[a] << (4 - grid[a]);
    end

    // Interleave x, y, z from the top bit down
    morton = 0;
    for (int bit_index = 3; bit_index >= 0; bit_index--) begin
      for (int a = 0; a < 3; a++) morton = (morton << 1) | ((coord[a] >> bit_index) & 1);
    end

    octant = (int'(dir[2][31]) << 2) | (int'(dir[1][31]) << 1) | int'(dir[0][31]);
    face   = 0;
    if (dir[1][30:0] > dir[face][30:0]) face = 1;
    if (dir[2][30:0] > dir[face][30:0]) face = 2;
    face_u = ref_face_step(dir[(face+1)%3], dir[face]);
    face_v = ref_face_step(dir[(face+2)%3], dir[face]);
    key = (face_v << 19) | (face_u << 17) | (face << 15) | (octant << 12) | morton;
    masked = key & int'(bank.hash_mask);

    // Fold the masked key into the range width
    width = int'(bank.bin_log2);
    fold = 0;
    if (width != 0) begin
      for (int start = 0; start < 21; start += width)
      fold ^= (masked >> start) & ((1 << width) - 1);
    end
    return (int'(bank.bin_base) + fold) % BIN_COUNT;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------

  ctx_cfg_t banks[NUM_CTX][2];
  logic [NUM_CTX-1:0] epochs = '0;
  logic [NUM_CTX-1:0] init_done = '0;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      cfg.bank[c][0] = banks[c][0];
      cfg.bank[c][1] = banks[c][1];
    end
    cfg.epoch = epochs;
    cfg.init_done = init_done;
    cfg.ring = '0;
    cfg.global_cfg = '0;
    cfg.abort = '0;
    cfg.flush = '0;
    cfg.commit = '0;
    cfg.ring_rptr = '0;
  end

  // Double-precision value rounded to binary32
  function automatic logic [31:0] from_real(input real value);
    logic [63:0] bits;
    bits = $realtobits(value);
    if (bits[62:52] == 0) return {bits[63], 31'd0};
    return round_value(bits[63], wide_t'({1'b1, bits[51:0]}), int'(bits[62:52]) - 1075);
  endfunction

  function automatic real uniform(input real low, input real high);
    return low + (high - low) * ($urandom() / 4294967296.0);
  endfunction

  function automatic ctx_cfg_t random_bank();
    ctx_cfg_t bank;
    real extent;
    bank = '0;
    for (int a = 0; a < 3; a++) begin
      extent = uniform(0.5, 300.0);
      bank.scene_min[a*32+:32] = from_real(uniform(-200.0, 100.0));
      bank.rcp_extent[a*32+:32] = from_real(1.0 / extent);
      bank.grid_bits[a] = 3'($urandom_range(0, 7));
    end
    bank.hash_mask = ($urandom_range(0, 3) == 0) ? KEY_W'($urandom()) : '1;
    bank.bin_base = 8'($urandom());
    bank.bin_log2 = 3'($urandom_range(0, 7));
    bank.bypass = ($urandom_range(0, 9) == 0);
    bank.threshold16 = 1'($urandom());
    bank.age_limit = 16'($urandom());
    bank.tlas_root = 34'($urandom());
    return bank;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------------------------

  keyed_ray_t expected_keyed[$];
  bit taken = 0;
  hit_t expected_invalid[$];
  int in_flight[NUM_CTX][2];
  int accepted = 0;
  int keyed_seen = 0;
  int invalid_seen = 0;
  int stall_cycles = 0;
  longint last_accept_cycle = -1;
  longint first_accept_cycle = -1;
  int bins_hit[BIN_COUNT];

  always @(posedge clk) begin
    taken = ray_in.valid && ray_in.ready;
    if (!rst_n) begin
      checks++;
      if (ray_in.ready !== 1'b0) fail("ray_ready high during reset");
      expected_keyed.delete();
      expected_invalid.delete();
      for (int c = 0; c < NUM_CTX; c++) in_flight[c] = '{0, 0};
    end else begin
      checks++;
      if (init_done != '1 && ray_in.ready) fail("ray_ready high before init_done");
      if (evt.perf_intake_stall !== (ray_in.valid && !ray_in.ready))
        fail("intake stall event wrong");
      if (ray_in.valid && !ray_in.ready) stall_cycles++;

      // Acceptance: predict the outcome with the bank of the stamped epoch
      if (ray_in.valid && ray_in.ready) begin
        ray_t ray;
        bit   epoch;
        ray   = ray_in.data;
        epoch = epochs[ray.ctx];
        if (evt.accept_valid !== 1'b1 || evt.accept_ctx !== ray.ctx || evt.accept_epoch !== epoch) begin
          fail("accept event wrong");
        end
        if (ref_invalid(ray)) begin
          hit_t result;
          result = '0;
          result.inst_id = 32'hffff_ffff;
          result.tag = ray.tag;
          result.ctx = ray.ctx;
          result.status = ST_INVALID;
          result.epoch = epoch;
          expected_invalid.push_back(result);
        end else begin
          keyed_ray_t keyed;
          int own_bin;
          int model_bin;
          own_bin = ref_bin(ray, banks[ray.ctx][epoch]);
          model_bin = int'(ray_bin(ray, banks[ray.ctx][epoch], BUILD));
          checks++;
          if (own_bin != model_bin) begin
            fail($sformatf("tag 0x%04h: bench reference bin %0d, model bin %0d (model key %06h)",
                           ray.tag, own_bin, model_bin, sort_key(ray, banks[ray.ctx][epoch])));
          end
          keyed.ray   = ray;
          keyed.epoch = epoch;
          keyed.bin   = 7'(model_bin);
          expected_keyed.push_back(keyed);
        end
        in_flight[ray.ctx][epoch]++;
        accepted++;
        if (first_accept_cycle < 0) first_accept_cycle = cycle;
        last_accept_cycle = cycle;
      end else if (evt.accept_valid !== 1'b0) begin
        fail("accept event without a handshake");
      end

      // Keyed rays leave in acceptance order
      if (keyed_out.valid && keyed_out.ready) begin
        checks++;
        if (expected_keyed.size() == 0) begin
          fail("unexpected keyed ray");
        end else begin
          keyed_ray_t want;
          want = expected_keyed.pop_front();
          if (keyed_out.data !== want) begin
            fail($sformatf(
                 "keyed ray tag 0x%04h bin %0d epoch %0d, expected tag 0x%04h bin %0d epoch %0d",
                 keyed_out.data.ray.tag,
                 keyed_out.data.bin,
                 keyed_out.data.epoch,
                 want.ray.tag,
                 want.bin,
                 want.epoch
                 ));
          end
          in_flight[want.ray.ctx][want.epoch]--;
          bins_hit[want.bin]++;
        end
        keyed_seen++;
      end

      if (invalid_out.valid && invalid_out.ready) begin
        checks++;
        if (expected_invalid.size() == 0) begin
          fail("unexpected invalid result");
        end else begin
          hit_t want;
          want = expected_invalid.pop_front();
          if (invalid_out.data !== want) begin
            fail($sformatf("invalid result 0x%0h, expected 0x%0h", invalid_out.data, want));
          end
          in_flight[want.ctx][want.epoch]--;
        end
        invalid_seen++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ray source and result sinks
  // ---------------------------------------------------------------------------------------------

  ray_t pending_rays[$];
  int gap_percent = 0;
  int keyed_ready_percent = 100;
  int invalid_ready_percent = 100;
  bit commits_on = 0;

  initial begin
    ray_in.valid = 0;
    ray_in.data = '0;
    keyed_out.ready = 0;
    invalid_out.ready = 0;
  end

  // Drive at the falling edge; a ray stays until taken
  always @(negedge clk) begin
    if (!rst_n) begin
      ray_in.valid = 0;
    end else begin
      if (!ray_in.valid || taken) begin
        ray_in.valid = 0;
        if (pending_rays.size() != 0 && $urandom_range(1, 100) > gap_percent) begin
          ray_in.data  = pending_rays.pop_front();
          ray_in.valid = 1;
        end
      end
      keyed_out.ready   = $urandom_range(1, 100) <= keyed_ready_percent;
      invalid_out.ready = $urandom_range(1, 100) <= invalid_ready_percent;
    end
  end

  // Commits: refill the bank of the other epoch once it has drained, then flip
  always @(negedge clk) begin
    if (rst_n && commits_on && $urandom_range(0, 19) == 0) begin
      int c;
      c = $urandom_range(0, NUM_CTX - 1);
      if (in_flight[c][!epochs[c]] == 0) begin
        banks[c][!epochs[c]] = random_bank();
        epochs[c] = !epochs[c];
      end
    end
  end

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain(input int limit = 2000);
    int waited = 0;
    while ((pending_rays.size() != 0 || ray_in.valid || expected_keyed.size() != 0 ||
            expected_invalid.size() != 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit)
      fail($sformatf(
           "drain timed out with %0d keyed and %0d invalid expected",
           expected_keyed.size(),
           expected_invalid.size()
           ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Ray builders
  // ---------------------------------------------------------------------------------------------

  int next_tag = 0;

  // A valid time in the full build, any bits in the sort-only build
  function automatic logic [31:0] random_time();
    logic [31:0] bits;
    bits = $urandom();
    if (BUILD == BUILD_FULL && is_nan(bits)) bits[30] = 1'b0;
    return bits;
  endfunction

  function automatic ray_t make_ray(
      input int c, input logic [31:0] ox, input logic [31:0] oy, input logic [31:0] oz,
      input logic [31:0] dx, input logic [31:0] dy, input logic [31:0] dz,
      input logic [31:0] tmin = 32'h0, input logic [31:0] tmax = 32'h7f80_0000);
    ray_t ray;
    ray.org.x = ox;
    ray.org.y = oy;
    ray.org.z = oz;
    ray.dir.x = dx;
    ray.dir.y = dy;
    ray.dir.z = dz;
    ray.tmin  = tmin;
    ray.tmax  = tmax;
    ray.tag   = 16'(next_tag);
    next_tag++;
    ray.mask  = 8'($urandom());
    ray.flags = 8'($urandom());
    ray.ctx   = 2'(c);
    ray.user  = {$urandom(), $urandom()};
    ray.ray_time = random_time();
    return ray;
  endfunction

  function automatic logic [31:0] random_float(input int kind);
    case (kind)
      0: return $urandom();
      1: return {1'($urandom()), 8'd0, 23'($urandom())};
      2: return {1'($urandom()), 31'd0};
      3: return {1'($urandom()), 8'hff, 23'd0};
      4: return {1'($urandom()), 8'hff, 23'($urandom_range(1, 32'h7f_ffff))};
      default: return from_real(uniform(-300.0, 300.0));
    endcase
  endfunction

  function automatic ray_t random_ray();
    ray_t ray;
    int   c;
    c   = $urandom_range(0, NUM_CTX - 1);
    ray = make_ray(c, 0, 0, 0, 0, 0, 0);
    if ($urandom_range(0, 9) == 0) begin
      ray.org.x = random_float($urandom_range(0, 5));
      ray.org.y = random_float($urandom_range(0, 5));
      ray.org.z = random_float($urandom_range(0, 5));
      ray.dir.x = random_float($urandom_range(0, 5));
      ray.dir.y = random_float($urandom_range(0, 5));
      ray.dir.z = random_float($urandom_range(0, 5));
      ray.tmin  = random_float($urandom_range(0, 5));
      ray.tmax  = random_float($urandom_range(0, 5));
      ray.ray_time = random_float($urandom_range(0, 5));
    end else begin
      ray.org.x = from_real(uniform(-210.0, 410.0));
      ray.org.y = from_real(uniform(-210.0, 410.0));
      ray.org.z = from_real(uniform(-210.0, 410.0));
      ray.dir.x = from_real(uniform(-1.0, 1.0));
      ray.dir.y = from_real(uniform(-1.0, 1.0));
      ray.dir.z = from_real(uniform(-1.0, 1.0));
      ray.tmin  = from_real(uniform(0.0, 1.0));
      ray.tmax  = from_real(uniform(0.5, 1000.0));
    end
    return ray;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sections
  // ---------------------------------------------------------------------------------------------

  task automatic do_reset();
    @(negedge clk);
    rst_n = 0;
    pending_rays.delete();
    repeat (3) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic check_init();
    $display("[key] reset and init_done");
    init_done = 4'b0000;
    do_reset();
    pending_rays.push_back(make_ray(0, 32'h3f80_0000, 0, 0, 32'h3f80_0000, 0, 0));
    idle(5);
    init_done = 4'b0111;
    idle(5);
    checks++;
    if (accepted != 0) fail("ray accepted before every context finished init");
    init_done = 4'b1111;
    drain();
    checks++;
    if (accepted != 1) fail("ray not accepted after init");
  endtask

  // Simple bank: scene [0, 16) on every axis, so origin o lands in cell o
  function automatic ctx_cfg_t unit_bank(input int grid_x, input int grid_y, input int grid_z,
                                         input int width, input int base);
    ctx_cfg_t bank;
    bank = '0;
    bank.scene_min = '0;
    bank.rcp_extent = {3{32'h3d80_0000}};
    bank.grid_bits[0] = 3'(grid_x);
    bank.grid_bits[1] = 3'(grid_y);
    bank.grid_bits[2] = 3'(grid_z);
    bank.hash_mask = '1;
    bank.bin_base = 8'(base);
    bank.bin_log2 = 3'(width);
    return bank;
  endfunction

  task automatic set_bank(input int c, input ctx_cfg_t bank);
    banks[c][0] = bank;
    banks[c][1] = bank;
  endtask

  task automatic check_directed();
    logic [31:0] special[$];
    $display("[key] directed rays");
    for (int c = 0; c < NUM_CTX; c++) set_bank(c, unit_bank(4, 3, 2, 6, 0));

    // Signed zeros and denormals in the direction and origin
    special = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h0000_0001,
        32'h8000_0001,
        32'h007f_ffff,
        32'h807f_ffff,
        32'h3f80_0000,
        32'hbf80_0000,
        32'h7f80_0000,
        32'hff80_0000,
        32'h7f7f_ffff,
        32'hff7f_ffff
    };
    foreach (special[i]) begin
      foreach (special[j]) begin
        pending_rays.push_back(make_ray(
                               i % 4,
                               special[i],
                               special[j],
                               32'h4100_0000,
                               special[j],
                               special[i],
                               special[(i+j)%special.size()]
                               ));
      end
    end

    // Zero direction with every sign
    for (int s = 0; s < 8; s++) begin
      pending_rays.push_back(make_ray(
                             s % 4,
                             32'h4000_0000,
                             32'h4000_0000,
                             32'h4000_0000,
                             {
                               s[0], 31'd0
                             },
                             {
                               s[1], 31'd0
                             },
                             {
                               s[2], 31'd0
                             }
                             ));
    end

    // NaNs in each of the eight fields, quiet and signaling, both signs
    for (int field = 0; field < 8; field++) begin
      for (int kind = 0; kind < 4; kind++) begin
        ray_t ray;
        logic [31:0] nan;
        nan = {kind[0], 8'hff, kind[1] ? 23'h40_0000 : 23'h00_0001};
        ray = make_ray(
            field % 4,
            32'h4000_0000,
            32'h4000_0000,
            32'h4000_0000,
            32'h3f80_0000,
            0,
            0,
            32'h0,
            32'h4000_0000
        );
        case (field)
          0: ray.org.x = nan;
          1: ray.org.y = nan;
          2: ray.org.z = nan;
          3: ray.tmin = nan;
          4: ray.dir.x = nan;
          5: ray.dir.y = nan;
          6: ray.dir.z = nan;
          default: ray.tmax = nan;
        endcase
        pending_rays.push_back(ray);
      end
    end

    // Times: NaNs, infinities, signed zeros, negatives, out of range and the ends of [0, 1]
    special = '{
        32'h7fc0_0000,
        32'hffc0_0000,
        32'h7f80_0001,
        32'hff80_0001,
        32'h7fff_ffff,
        32'hffff_ffff,
        32'h7f80_0000,
        32'hff80_0000,
        32'h0000_0000,
        32'h8000_0000,
        32'h8000_0001,
        32'hbf80_0000,
        32'hc000_0000,
        32'h3f80_0000,
        32'h3f7f_ffff,
        32'h3f80_0001,
        32'h4000_0000,
        32'h7f7f_ffff,
        32'h0000_0001
    };
    foreach (special[i]) begin
      ray_t ray;
      ray = make_ray(i % 4, 32'h4000_0000, 32'h4000_0000, 32'h4000_0000, 32'h3f80_0000, 0, 0);
      ray.ray_time = special[i];
      pending_rays.push_back(ray);
    end

    // Interval order: reversed, equal, signed zeros, infinities
    pending_rays.push_back(make_ray(0, 0, 0, 0, 32'h3f80_0000, 0, 0, 32'h4000_0000, 32'h3f80_0000));
    pending_rays.push_back(make_ray(0, 0, 0, 0, 32'h3f80_0000, 0, 0, 32'h4000_0000, 32'h4000_0000));
    pending_rays.push_back(make_ray(0, 0, 0, 0, 32'h3f80_0000, 0, 0, 32'h0000_0000, 32'h8000_0000));
    pending_rays.push_back(make_ray(0, 0, 0, 0, 32'h3f80_0000, 0, 0, 32'h8000_0000, 32'h0000_0000));
    pending_rays.push_back(make_ray(0, 0, 0, 0, 32'h3f80_0000, 0, 0, 32'h0000_0001, 32'h8000_0001));
    pending_rays.push_back(make_ray(0, 0, 0, 0, 32'h3f80_0000, 0, 0, 32'hbf80_0000, 32'hc000_0000));
    pending_rays.push_back(make_ray(0, 0, 0, 0, 32'h3f80_0000, 0, 0, 32'hff80_0000, 32'h7f80_0000));
    pending_rays.push_back(make_ray(0, 0, 0, 0, 32'h3f80_0000, 0, 0, 32'h7f80_0000, 32'hff80_0000));

    // Origins outside the scene clamp to the first and last cell
    foreach (special[i]) begin
      pending_rays.push_back(
          make_ray(
          1, special[i], 32'hc2c8_0000, 32'h42c8_0000, 32'h3f80_0000, 32'h3f80_0000, 32'h3f80_0000
          ));
      pending_rays.push_back(make_ray(
                             1,
                             32'h4180_0000,
                             32'h417f_ffff,
                             32'h4180_0001,
                             32'hbf80_0000,
                             32'h3f80_0000,
                             32'hbf80_0000
                             ));
    end
    drain();
  endtask

  // Every cell of every grid width, every grid register value, every fold width
  task automatic check_grid_and_fold();
    $display("[key] grid bits, fold widths and bin wrap");
    for (int grid = 0; grid < 8; grid++) begin
      for (int width = 0; width < 8; width++) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          set_bank(c, unit_bank(
                   grid, 7 - grid, (grid + width) % 8, width, (c * 61 + width * 17) % 256));
        end
        for (int position = 0; position < 16; position++) begin
          pending_rays.push_back(make_ray(
                                 position % 4,
                                 from_real(
                                     position + 0.5
                                 ),
                                 from_real(
                                     15.75 - position
                                 ),
                                 from_real(
                                     position * 0.999
                                 ),
                                 from_real(
                                     uniform(-1.0, 1.0)
                                 ),
                                 from_real(
                                     uniform(-1.0, 1.0)
                                 ),
                                 from_real(
                                     uniform(-1.0, 1.0))
                                 ));
        end
        drain();
      end
    end

    // Bases at and above the bin count wrap
    for (int base = BIN_COUNT - 8; base < 256; base += 5) begin
      for (int c = 0; c < NUM_CTX; c++) set_bank(c, unit_bank(4, 4, 4, $urandom_range(0, 7), base));
      for (int i = 0; i < 8; i++) pending_rays.push_back(random_ray());
      drain();
    end

    // Bypass gives the base alone
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg_t bank;
      bank = unit_bank(4, 4, 4, 7, 250 - c);
      bank.bypass = 1;
      set_bank(c, bank);
    end
    for (int i = 0; i < 64; i++) pending_rays.push_back(random_ray());
    drain();

    // Partial hash masks
    for (int i = 0; i < 16; i++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_cfg_t bank;
        bank = unit_bank(4, 3, 2, $urandom_range(1, 7), $urandom_range(0, 255));
        bank.hash_mask = KEY_W'($urandom());
        set_bank(c, bank);
      end
      for (int r = 0; r < 16; r++) pending_rays.push_back(random_ray());
      drain();
    end
  endtask

  // Contexts 0 and 1 fold single key fields into distinct bin bits, so a wrong field shows in the
  // bin: {v, u, face} on context 0 and {u[0], face, octant} on context 1, both six bits wide.
  task automatic face_banks();
    ctx_cfg_t bank;
    bank = unit_bank(4, 4, 4, 6, 0);
    bank.hash_mask = KEY_W'(21'h1f_8000);
    set_bank(0, bank);
    bank.hash_mask = KEY_W'(21'h03_f000);
    set_bank(1, bank);
    set_bank(2, unit_bank(3, 2, 4, 7, 5));
    set_bank(3, unit_bank(2, 4, 3, 5, 200));
  endtask

  int face_directions = 0;

  // Send one direction on every context, with the octant's signs applied
  task automatic push_direction(input logic [31:0] comps[3], input int octant);
    logic [31:0] dir[3];
    face_directions++;
    for (int a = 0; a < 3; a++) dir[a] = {octant[a], comps[a][30:0]};
    for (int c = 0; c < NUM_CTX; c++) begin
      pending_rays.push_back(make_ray(
                             c,
                             from_real(uniform(0.0, 16.0)),
                             from_real(uniform(0.0, 16.0)),
                             from_real(uniform(0.0, 16.0)),
                             dir[0],
                             dir[1],
                             dir[2]
                             ));
    end
  endtask

  // Exactly k / 4 of a magnitude whose significand is a multiple of four
  function automatic logic [31:0] quarter_of(input logic [31:0] dominant, input int k);
    logic [23:0] sig;
    int scale;
    if (k == 0) return 32'h0;
    split(dominant, sig, scale);
    return round_value(1'b0, wide_t'(sig) * wide_t'(k), scale - 2);
  endfunction

  // Place the dominant and two minor magnitudes on the axes of a face
  function automatic void on_face(input int face, input logic [31:0] dominant,
                                  input logic [31:0] minor_u, input logic [31:0] minor_v,
                                  output logic [31:0] comps[3]);
    comps[face] = dominant;
    comps[(face+1)%3] = minor_u;
    comps[(face+2)%3] = minor_v;
  endfunction

  task automatic check_face_coordinates();
    logic [31:0] dominants[$];
    logic [31:0] comps[3];
    logic [31:0] minor;
    logic [31:0] other;
    logic [31:0] near_inf[$];
    int octant;
    $display("[key] face coordinates");
    face_banks();
    octant = 0;

    // Dominant magnitudes: normal, the smallest normal, subnormal, large and the largest finite
    dominants = '{
        32'h3f80_0000,
        32'h3fc0_0000,
        32'h4049_0fd8,
        32'h3d4c_cccc,
        32'h0080_0000,
        32'h0000_0400,
        32'h0000_0004,
        32'h0012_3458,
        32'h7f00_0000,
        32'h7f7f_fffc,
        {1'b0, 8'($urandom_range(1, 254)), 21'($urandom()), 2'b00}
    };

    // Each step boundary exactly and one ulp either side, on u and on v, for every face
    foreach (dominants[d]) begin
      for (int face = 0; face < 3; face++) begin
        for (int k = 1; k <= 3; k++) begin
          for (int delta = -1; delta <= 1; delta++) begin
            minor = quarter_of(dominants[d], k) + 32'(delta);
            other = quarter_of(dominants[d], (k + delta + 4) % 4);
            on_face(face, dominants[d], minor, other, comps);
            push_direction(comps, octant % 8);
            octant++;
            on_face(face, dominants[d], other, minor, comps);
            push_direction(comps, octant % 8);
            octant++;
          end
        end
      end
    end
    drain(2 * pending_rays.size() + 1000);

    // Every face and octant with every pair of steps
    for (int face = 0; face < 3; face++) begin
      for (int o = 0; o < 8; o++) begin
        for (int step = 0; step < 16; step++) begin
          on_face(face, 32'h4000_0000, quarter_of(32'h4000_0000, step % 4) + 32'h100,
                  quarter_of(32'h4000_0000, step / 4) + 32'h100, comps);
          push_direction(comps, o);
        end
      end
      drain(2 * pending_rays.size() + 1000);
    end

    // Subnormal minor components under normal and subnormal dominant ones, and signed zeros
    for (int face = 0; face < 3; face++) begin
      on_face(face, 32'h3f80_0000, 32'h0000_0001, 32'h007f_ffff, comps);
      push_direction(comps, face);
      on_face(face, 32'h0080_0000, 32'h0020_0000, 32'h001f_ffff, comps);
      push_direction(comps, face + 3);
      on_face(face, 32'h0000_0003, 32'h0000_0001, 32'h0000_0002, comps);
      push_direction(comps, face + 4);
      on_face(face, 32'h0000_0001, 32'h0000_0000, 32'h0000_0001, comps);
      push_direction(comps, face + 5);
      for (int o = 0; o < 8; o++) begin
        on_face(face, 32'h3f80_0000, 32'h0000_0000, 32'h0000_0000, comps);
        push_direction(comps, o);
        on_face(face, 32'h0000_0001, 32'h0000_0000, 32'h0000_0000, comps);
        push_direction(comps, o);
      end
    end
    drain(2 * pending_rays.size() + 1000);

    // Infinities: dominant alone, against the largest finite values, on two and on three axes
    near_inf = '{
        32'h0000_0000,
        32'h3f80_0000,
        32'h7e7f_ffff,
        32'h7e80_0000,
        32'h7eff_ffff,
        32'h7f00_0000,
        32'h7f3f_ffff,
        32'h7f40_0000,
        32'h7f7f_ffff,
        32'h7f80_0000
    };
    for (int face = 0; face < 3; face++) begin
      foreach (near_inf[i]) begin
        on_face(face, 32'h7f80_0000, near_inf[i], near_inf[(i+3)%near_inf.size()], comps);
        push_direction(comps, (face + i) % 8);
      end
    end
    drain(2 * pending_rays.size() + 1000);

    // Equal magnitudes on two and on three axes, with every sign
    for (int o = 0; o < 8; o++) begin
      for (int pair = 0; pair < 3; pair++) begin
        comps = '{32'h3f00_0000, 32'h3f00_0000, 32'h3f00_0000};
        comps[pair] = 32'h3e80_0000 + 32'(o);
        push_direction(comps, o);
        comps[pair] = 32'h3eff_ffff;
        push_direction(comps, o);
      end
      comps = '{32'h4120_0000, 32'h4120_0000, 32'h4120_0000};
      push_direction(comps, o);
      comps = '{32'h0000_0010, 32'h0000_0010, 32'h0000_0010};
      push_direction(comps, o);
    end
    drain(2 * pending_rays.size() + 1000);

    // Random directions on a normal scale
    repeat (500) begin
      for (int a = 0; a < 3; a++) comps[a] = from_real(uniform(0.0, 1.0));
      push_direction(comps, $urandom_range(0, 7));
    end
    drain(2 * pending_rays.size() + 1000);
    $display("[key] face coordinates: %0d directions, 500 of them random, each on %0d contexts",
             face_directions, NUM_CTX);
  endtask

  task automatic check_throughput();
    longint start;
    int accepted_before;
    int stalls_before;
    $display("[key] throughput without backpressure");
    for (int c = 0; c < NUM_CTX; c++) set_bank(c, random_bank());
    idle(2);
    accepted_before = accepted;
    stalls_before   = stall_cycles;
    for (int i = 0; i < 400; i++) begin
      ray_t ray;
      ray = random_ray();
      pending_rays.push_back(ray);
    end
    first_accept_cycle = -1;
    drain();
    checks++;
    if (accepted - accepted_before != 400 || last_accept_cycle - first_accept_cycle != 399) begin
      fail($sformatf(
           "400 rays took %0d cycles to accept", last_accept_cycle - first_accept_cycle + 1));
    end
    if (stall_cycles != stalls_before)
      fail($sformatf("%0d stall cycles", stall_cycles - stalls_before));
    $display("[key] 400 rays accepted in %0d cycles", last_accept_cycle - first_accept_cycle + 1);

    // A stream of invalid rays alone
    accepted_before = accepted;
    stalls_before   = stall_cycles;
    for (int i = 0; i < 100; i++) begin
      pending_rays.push_back(make_ray(i % 4, 0, 0, 0, 0, 0, 0));
    end
    first_accept_cycle = -1;
    drain();
    checks++;
    if (accepted - accepted_before != 100 || last_accept_cycle - first_accept_cycle != 99) begin
      fail($sformatf(
           "100 invalid rays took %0d cycles to accept", last_accept_cycle - first_accept_cycle + 1
           ));
    end
    if (stall_cycles != stalls_before)
      fail($sformatf("%0d stall cycles", stall_cycles - stalls_before));
  endtask

  task automatic check_random(input int count, input int gap, input int keyed_ready,
                              input int invalid_ready, input bit commits);
    $display(
        "[key] %0d random rays, gaps %0d%%, keyed ready %0d%%, invalid ready %0d%%, commits %0d",
        count, gap, keyed_ready, invalid_ready, commits);
    for (int c = 0; c < NUM_CTX; c++) begin
      banks[c][0] = random_bank();
      banks[c][1] = random_bank();
    end
    gap_percent = gap;
    keyed_ready_percent = keyed_ready;
    invalid_ready_percent = invalid_ready;
    commits_on = commits;
    for (int i = 0; i < count; i++) pending_rays.push_back(random_ray());
    drain(count * 40 + 1000);
    commits_on = 0;
    gap_percent = 0;
    keyed_ready_percent = 100;
    invalid_ready_percent = 100;
  endtask

  task automatic check_reset_in_traffic();
    $display("[key] reset in mid-traffic");
    keyed_ready_percent = 30;
    for (int i = 0; i < 100; i++) pending_rays.push_back(random_ray());
    idle(40);
    do_reset();
    keyed_ready_percent = 100;
    checks++;
    if (keyed_out.valid || invalid_out.valid) fail("output valid after reset");
    for (int i = 0; i < 50; i++) pending_rays.push_back(random_ray());
    drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------

  initial begin
    int seed;
    int used_bins;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("[key] build %0d, first draw 0x%08h", BUILD_SEL, $urandom());
    for (int c = 0; c < NUM_CTX; c++) begin
      set_bank(c, unit_bank(4, 4, 4, 6, 0));
      in_flight[c] = '{0, 0};
    end
    foreach (bins_hit[b]) bins_hit[b] = 0;

    check_init();
    check_directed();
    check_grid_and_fold();
    check_face_coordinates();
    check_throughput();
    check_random(3000, 0, 100, 100, 1);
    check_random(3000, 20, 50, 30, 1);
    check_random(2000, 0, 10, 10, 1);
    check_reset_in_traffic();
    check_random(1000, 10, 70, 70, 1);

    used_bins = 0;
    foreach (bins_hit[b]) if (bins_hit[b] != 0) used_bins++;
    $display("[key] %0d accepted, %0d keyed, %0d invalid, %0d stall cycles, %0d of %0d bins used",
             accepted, keyed_seen, invalid_seen, stall_cycles, used_bins, BIN_COUNT);
    $display("[key] %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS bhr_key_tb");
    else $fatal(1, "FAIL bhr_key_tb");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
