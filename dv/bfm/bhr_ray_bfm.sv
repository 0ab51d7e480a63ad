// Ray intake driver with coherent warps
module bhr_ray_bfm
  import bhr_pkg::*;
  import bhr_model_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic             ray_valid,
    input  logic             ray_ready,
    output logic [RAY_W-1:0] ray_data
);

  localparam int WARP_MAX = 32;
  localparam int NUM_TAGS = 1 << TAG_W;
  localparam int KEY_FACES = 3;
  localparam int KEY_OCTANTS = 8;
  localparam int KEY_STEPS = 4;

  typedef struct {
    ray_t ray;
    int unsigned idle_before;
    logic warp_end;
  } queued_ray_t;

  // One sort key of the generator: an origin cell, an octant, a major axis and its face coordinates
  typedef struct {
    int unsigned cell_index[3];
    int unsigned octant;
    int unsigned face;
    int unsigned face_step[2];
  } ray_key_t;

  // Kinds of invalid ray
  localparam int INVALID_NAN = 0;
  localparam int INVALID_TMIN = 1;
  localparam int INVALID_ZERO_DIR = 2;

  // Ray times: the ends, their neighbours inside, negative zero and the smallest denormal and
  // normal; values outside [0, 1]; NaNs. In the sort-only build bits 321:290 are user bits, and a few
  // patterns that would be a NaN or a negative time are drawn on purpose.
  localparam int TIME_EDGES = 7;
  localparam int TIME_OUTSIDE = 7;
  localparam int TIME_NANS = 5;
  localparam fp32_t TIME_EDGE[TIME_EDGES] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h3f80_0000,
      32'h0000_0001,
      32'h0080_0000,
      32'h3f7f_ffff,
      32'h3f00_0000
  };
  localparam fp32_t TIME_OUTSIDE_VALUE[TIME_OUTSIDE] = '{
      32'hbe80_0000,
      32'h8000_0001,
      32'hff80_0000,
      32'h3f80_0001,
      32'h4000_0000,
      32'h7f80_0000,
      32'hc2c8_0000
  };
  localparam fp32_t TIME_NAN[TIME_NANS] = '{
      32'h7fc0_0000,
      32'hffc0_0000,
      32'h7f80_0001,
      32'hffff_ffff,
      32'h7fa5_5aa5
  };

  // Settings of the generator
  real scene_low[3] = '{0.0, 0.0, 0.0};
  real scene_extent[3] = '{16.0, 16.0, 16.0};
  int unsigned grid_bits = 4;
  real burst_p = 0.25;
  real idle_p = 0.5;
  logic idle_bursts = 1'b1;
  real mean_fanout = 4.0;
  int unsigned fanout_limit = WARP_MAX;
  int unsigned invalid_percent = 0;
  int unsigned idle_percent = 0;
  logic [7:0] ray_flags = 8'h00;
  logic [7:0] ray_mask = 8'hff;
  logic time_is_user = 1'b0;
  int unsigned time_edge_percent = 25;
  int unsigned time_outside_percent = 0;
  int unsigned time_nan_percent = 0;

  // State
  longint cycle;
  queued_ray_t queues[NUM_CTX][$];
  queued_ray_t ordered[$];
  logic [NUM_CTX-1:0] hold;
  logic tag_busy[NUM_TAGS];
  int unsigned tags_in_use;
  int unsigned next_tag;
  int current_ctx;
  int unsigned idle_left;
  logic in_warp;
  longint sent;
  longint warps;
  longint fanout_total;
  int unsigned last_fanout;

  initial begin
    cycle = 0;
    hold = '0;
    current_ctx = -1;
    idle_left = 0;
    in_warp = 1'b0;
    ray_valid = 1'b0;
    ray_data = '0;
    foreach (tag_busy[i]) tag_busy[i] = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------

  function automatic logic [TAG_W-1:0] take_tag();
    logic [TAG_W-1:0] tag;
    if (tags_in_use >= NUM_TAGS - 1) $fatal(1, "ray bfm: no free tag");
    while (tag_busy[next_tag]) next_tag = (next_tag + 1) % NUM_TAGS;
    tag = TAG_W'(next_tag);
    tag_busy[next_tag] = 1'b1;
    tags_in_use++;
    next_tag = (next_tag + 1) % NUM_TAGS;
    return tag;
  endfunction

  function automatic void release_tag(logic [TAG_W-1:0] tag);
    if (!tag_busy[tag]) $error("ray bfm: tag %h released twice", tag);
    tag_busy[tag] = 1'b0;
    tags_in_use--;
  endfunction

  // After a reset every tag is free again, except that of a ray still on the port
  function automatic void release_all_tags();
    ray_t presented;
    presented = ray_t'(ray_data);
    foreach (tag_busy[i]) tag_busy[i] = 1'b0;
    tags_in_use = 0;
    if (ray_valid) begin
      tag_busy[presented.tag] = 1'b1;
      tags_in_use = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic laws
  // ---------------------------------------------------------------------------

  function automatic real uniform();
    return real'($urandom()) / 4294967296.0;
  endfunction

  // Geometric period length in rays or cycles with mean 1 / p
  function automatic int unsigned period_length(real p);
    real draw_value;
    real length;
    if (p >= 1.0) return 1;
    draw_value = uniform();
    length = 1.0 + $ceil($ln(1.0 - draw_value) / $ln(1.0 - p) - 1.0);
    return (length < 1.0) ? 1 : int'(length);
  endfunction

  // Mean of the truncated geometric law over 1 .. n
  function automatic real fanout_mean(real q, int unsigned n);
    if (q <= 0.0) return 1.0;
    return 1.0 / (1.0 - q) - real'(n) * (q ** real'(n)) / (1.0 - (q ** real'(n)));
  endfunction

  // Parameter q for a mean fanout, by bisection
  function automatic real fanout_q(real mean, int unsigned n);
    real low;
    real high;
    real middle;
    if ((n <= 1) || (mean <= 1.0)) return 0.0;
    if (mean >= (real'(n) + 1.0) / 2.0) return 0.999999;
    low  = 0.0;
    high = 0.999999;
    repeat (60) begin
      middle = (low + high) / 2.0;
      if (fanout_mean(middle, n) < mean) low = middle;
      else high = middle;
    end
    return (low + high) / 2.0;
  endfunction

  // Fanout f in 1 .. n with probability (1 - q) q^(f - 1) / (1 - q^n)
  function automatic int unsigned draw_fanout(real q, int unsigned n);
    real target;
    real cumulative;
    if ((n <= 1) || (q <= 0.0)) return 1;
    target = uniform();
    cumulative = 0.0;
    for (int unsigned f = 1; f <= n; f++) begin
      cumulative += (1.0 - q) * (q ** real'(f - 1)) / (1.0 - (q ** real'(n)));
      if (target < cumulative) return f;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Ray times
  // ---------------------------------------------------------------------------

  // Time from two random words: NaN, outside [0, 1], an edge value, else uniform in [0, 1]
  function automatic fp32_t time_from(logic [31:0] choice, logic [31:0] value);
    int unsigned percent;
    percent = choice % 100;
    if (percent < time_nan_percent) return TIME_NAN[value%TIME_NANS];
    percent -= time_nan_percent;
    if (percent < time_outside_percent) return TIME_OUTSIDE_VALUE[value%TIME_OUTSIDE];
    percent -= time_outside_percent;
    if (percent < time_edge_percent) return TIME_EDGE[value%TIME_EDGES];
    return sf_from_real(real'(value) / 4294967296.0);
  endfunction

  function automatic fp32_t draw_time();
    return time_from($urandom(), $urandom());
  endfunction

  // Bits 321:290 in the sort-only build: any pattern, one in eight a NaN or a negative on purpose
  function automatic fp32_t draw_user_time();
    if ($urandom_range(7, 0) != 0) return $urandom();
    if ($urandom_range(1, 0) == 0) return TIME_NAN[$urandom_range(TIME_NANS-1, 0)];
    return {1'b1, 31'($urandom())};
  endfunction

  function automatic fp32_t next_time();
    return time_is_user ? draw_user_time() : draw_time();
  endfunction

  // ---------------------------------------------------------------------------
  // Rays
  // ---------------------------------------------------------------------------

  function automatic ray_key_t random_key();
    ray_key_t key;
    for (int axis = 0; axis < 3; axis++)
    key.cell_index[axis] = $urandom_range((1 << grid_bits) - 1, 0);
    key.octant = $urandom_range(KEY_OCTANTS - 1, 0);
    key.face   = $urandom_range(KEY_FACES - 1, 0);
    key.face_step[0] = $urandom_range(KEY_STEPS - 1, 0);
    key.face_step[1] = $urandom_range(KEY_STEPS - 1, 0);
    return key;
  endfunction

  // A ray whose origin lies well inside the key's cell, so that rounding cannot move it. The minor
  // components keep a tenth of a step from the face coordinates' step boundaries for the same reason.
  function automatic ray_t key_ray(ray_key_t key, int ctx);
    ray_t ray;
    fp32_t org[3];
    fp32_t dir[3];
    real cell_size;
    real dominant;
    real magnitude;
    int minor;
    for (int axis = 0; axis < 3; axis++) begin
      cell_size = scene_extent[axis] / real'(1 << grid_bits);
      org[axis] = sf_from_real(
          scene_low[axis] + cell_size * (real'(key.cell_index[axis]) + 0.1 + 0.8 * uniform()));
    end

    // place the dominant axis, then the two others in cyclic order
    dominant = 1.0 + uniform();
    for (int axis = 0; axis < 3; axis++) begin
      minor = (axis - int'(key.face) + 3) % 3;
      if (minor == 0) magnitude = dominant;
      else
        magnitude = dominant * (real'(key.face_step[minor-1]) + 0.1 + 0.8 * uniform()) /
            real'(KEY_STEPS);
      if (key.octant[axis]) magnitude = -magnitude;
      dir[axis] = sf_from_real(magnitude);
    end
    ray = '0;
    ray.org = vec_make(org[0], org[1], org[2]);
    ray.dir = vec_make(dir[0], dir[1], dir[2]);
    ray.tmin = FP_POS_ZERO;
    ray.tmax = sf_from_real(1.0 + 1000.0 * uniform());
    ray.mask = ray_mask;
    ray.flags = ray_flags;
    ray.ctx = CTX_W'(ctx);
    ray.user = RAY_USER_W'({$urandom(), $urandom()});
    ray.ray_time = next_time();
    return ray;
  endfunction

  // Invalid ray of a chosen kind; the zero direction mixes both signs of zero
  function automatic ray_t invalid_ray(ray_t base, int kind);
    ray_t ray;
    int   field;
    ray = base;
    case (kind)
      INVALID_NAN: begin
        field = $urandom_range(time_is_user ? 7 : 8, 0);
        case (field)
          0: ray.org.x = 32'h7fc0_0000 | $urandom_range(32'h3f_ffff, 0);
          1: ray.org.y = 32'hffc0_0001;
          2: ray.org.z = 32'h7f80_0001;
          3: ray.tmin = 32'h7fc0_0000;
          4: ray.dir.x = 32'hff80_1234;
          5: ray.dir.y = 32'h7fff_ffff;
          6: ray.dir.z = 32'h7fc0_0000;
          7: ray.tmax = 32'hffff_ffff;
          default: ray.ray_time = TIME_NAN[$urandom_range(TIME_NANS-1, 0)];
        endcase
      end
      INVALID_TMIN: begin
        ray.tmin = sf_from_real(2.0 + uniform());
        ray.tmax = sf_from_real(1.0 + uniform());
      end
      default: begin
        ray.dir.x = {1'($urandom_range(1, 0)), 31'b0};
        ray.dir.y = {1'($urandom_range(1, 0)), 31'b0};
        ray.dir.z = {1'($urandom_range(1, 0)), 31'b0};
      end
    endcase
    return ray;
  endfunction

  function automatic ray_t random_invalid_ray(ray_t base);
    return invalid_ray(base, $urandom_range(INVALID_ZERO_DIR, INVALID_NAN));
  endfunction

  // ---------------------------------------------------------------------------
  // Queueing
  // ---------------------------------------------------------------------------

  // Queue one ray; its tag is drawn here unless keep_tag is set
  function automatic void queue_ray(ray_t ray, int unsigned idle_before = 0, logic warp_end = 1'b1,
                                    logic keep_tag = 1'b0);
    queued_ray_t entry;
    entry.ray = ray;
    if (!keep_tag) entry.ray.tag = take_tag();
    entry.idle_before = idle_before;
    entry.warp_end = warp_end;
    queues[ray.ctx].push_back(entry);
  endfunction

  // Queue a warp of given rays, in order and without idle cycles
  function automatic void queue_warp(ray_t rays[$]);
    foreach (rays[i]) queue_ray(rays[i], 0, i == rays.size() - 1);
    warps++;
  endfunction

  // Coherent warp: the fanout law picks how many keys it touches, and ON-OFF bursts share one key
  function automatic void queue_coherent_warp(int ctx, int unsigned size = WARP_MAX);
    ray_key_t keys[$];
    real q;
    int unsigned fanout;
    int unsigned limit;
    int unsigned burst;
    int unsigned idle;
    int unsigned made;
    int unsigned key_index;
    ray_t ray;

    limit = (size < fanout_limit) ? size : fanout_limit;
    q = fanout_q(mean_fanout, limit);
    fanout = draw_fanout(q, limit);
    while (keys.size() < fanout) begin
      ray_key_t key;
      logic same;
      key  = random_key();
      same = 1'b0;
      foreach (keys[k]) if (keys[k] == key) same = 1'b1;
      if (!same) keys.push_back(key);
    end
    fanout_total += fanout;
    last_fanout = fanout;

    // bursts: every key gets one before any key repeats, so the warp touches exactly its fanout
    made = 0;
    key_index = 0;
    idle = 0;
    while (made < size) begin
      burst = period_length(burst_p);
      if ((key_index < fanout) && (burst > size - made - (fanout - key_index - 1))) begin
        burst = size - made - (fanout - key_index - 1);
      end
      if (burst > size - made) burst = size - made;
      if (key_index >= fanout) key_index = $urandom_range(fanout - 1, 0);
      for (int unsigned i = 0; i < burst; i++) begin
        ray = key_ray(keys[key_index], ctx);
        if ((invalid_percent != 0) && ($urandom_range(99, 0) < invalid_percent)) begin
          ray = random_invalid_ray(ray);
        end
        queue_ray(ray, (i == 0) ? idle : 0, made + 1 == size);
        made++;
      end
      key_index++;
      idle = idle_bursts ? period_length(idle_p) : 0;
    end
    warps++;
  endfunction

  // Ray sent in exactly the order of these calls, ahead of the per-context queues
  function automatic void queue_ordered(ray_t ray);
    queued_ray_t entry;
    entry.ray = ray;
    entry.ray.tag = take_tag();
    entry.idle_before = 0;
    entry.warp_end = 1'b1;
    ordered.push_back(entry);
  endfunction

  function automatic int queued(int ctx = -1);
    int total;
    if (ctx >= 0) return queues[ctx].size();
    total = ordered.size();
    foreach (queues[c]) total += queues[c].size();
    return total;
  endfunction

  function automatic void flush_queues();
    foreach (queues[c]) queues[c].delete();
    ordered.delete();
    in_warp = 1'b0;
    current_ctx = -1;
  endfunction

  // True while a ray of ctx sits on the port waiting for ray_ready
  function automatic logic presenting(int ctx);
    ray_t presented;
    presented = ray_t'(ray_data);
    return ray_valid && (int'(presented.ctx) == ctx);
  endfunction

  // Context of the next warp: random among those with rays and no hold
  function automatic int pick_ctx();
    int candidates[$];
    foreach (queues[c]) if ((queues[c].size() != 0) && !hold[c]) candidates.push_back(c);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    queued_ray_t entry;
    logic taken;

    cycle <= cycle + 1;
    taken = ray_valid && ray_ready && rst_n;
    if (taken) sent++;

    // a presented ray stays until taken, through reset too
    if ((!ray_valid || taken) && (ordered.size() != 0) && !in_warp) begin
      ray_valid <= 1'b0;
      if (!hold[ordered[0].ray.ctx]) begin
        entry = ordered.pop_front();
        ray_valid <= 1'b1;
        ray_data  <= entry.ray;
      end
    end else if (!ray_valid || taken) begin
      ray_valid <= 1'b0;
      if ((current_ctx >= 0) && hold[current_ctx]) in_warp = 1'b0;
      if (!in_warp || (queues[current_ctx].size() == 0)) begin
        current_ctx = pick_ctx();
        in_warp = (current_ctx >= 0);
      end
      if (idle_left > 0) begin
        idle_left--;
      end else if (in_warp && (idle_percent != 0) && ($urandom_range(99, 0) < idle_percent)) begin
        // random idle cycle
      end else if (in_warp && (queues[current_ctx][0].idle_before != 0)) begin
        idle_left = queues[current_ctx][0].idle_before - 1;
        queues[current_ctx][0].idle_before = 0;
      end else if (in_warp) begin
        entry = queues[current_ctx].pop_front();
        ray_valid <= 1'b1;
        ray_data  <= entry.ray;
        if (entry.warp_end) in_warp = 1'b0;
      end
    end
  end

endmodule
