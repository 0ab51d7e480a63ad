// Full build tests, included in tb_top

  localparam int KIND_PRIMARY = 0;
  localparam int KIND_SECONDARY = 1;
  localparam int KIND_EDGE = 2;
  localparam int KIND_VERTEX = 3;
  localparam real SORT_CUT_TARGET = 0.30;
  localparam real BOX_BUSY_TARGET = 0.75;
  localparam int BOX_WINDOW = 20000;
  localparam addr_t BAD_ROOT = 40'h7f_0000_0000;
  localparam addr_t DEEP_ROOT = 40'h50_0000_0000;
  localparam int DEEP_LEVELS = 4;
  localparam int VERDICT_AFTER_INIT = 1;
  localparam logic [7:0] FLAG_FORCE_NON_OPAQUE = 8'h10;
  localparam addr_t BAD_ROOT_SLVERR = 40'h7e_0000_0000;
  localparam addr_t SMALL_ROOT[2] = '{40'h51_0000_0000, 40'h52_0000_0000};
  localparam int SMALL_LEVELS = 2;
  localparam int SMALL_LINES = 21;
  localparam int LOAD_HWM = 256;
  // The specification's bounds on an aborted ray that waits for a verdict (776 cycles to stop waiting,
  // 280 more to end it), then one result of every other slot ahead of it at the hit port
  localparam int ABORT_VERDICT_BOUND = 776 + 280 + NUM_SLOTS;

  // Float64 brute force of the scene generator, one line per ray
  typedef struct {
    logic        hit;
    int          kind;
    logic [31:0] prim_id;
    logic [31:0] inst_id;
    real         t;
  } brute_hit_t;

  brute_hit_t brute[$];
  string scene_dir;

  function automatic void load_brute(string path);
    int fd;
    int index;
    int hit;
    int kind;
    longint prim;
    longint inst;
    real t;
    int front;
    string text;
    brute_hit_t entry;
    brute.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "hit list %s cannot be opened", path);
    while ($fgets(
        text, fd
    ) > 0) begin
      if ((text.len() < 2) || (text[0] == "#")) continue;
      if ($sscanf(text, "%d %d %d %d %f %d %d", index, hit, prim, inst, t, front, kind) != 7) begin
        $fatal(1, "bad line in %s: %s", path, text);
      end
      entry.hit     = (hit != 0);
      entry.kind    = kind;
      entry.prim_id = prim[31:0];
      entry.inst_id = inst[31:0];
      entry.t       = t;
      brute.push_back(entry);
    end
    $fclose(fd);
  endfunction

  // Scene, verdict policy and memory image shared by the model and the memory
  task automatic load_scene(string plusarg);
    if (!$value$plusargs({plusarg, "=%s"}, scene_dir)) $fatal(1, "+%s=DIR is required", plusarg);
    scene = new();
    scene.load(scene_dir);
    policy = new(scene.policy_seed, scene.accept_percent);
    tracer = new(scene.mem, policy);
    u_mem.mem = scene.mem;
    u_sink.policy = policy;
    load_brute({scene_dir, "/hits.txt"});
    note($sformatf("scene %s: %0d lines, %0d rays", scene_dir, scene.lines, scene.rays.size()));

    // Scenes made without ray times carry user bits in the time field, and about one ray in 256
    // would be a NaN there, so those rays go out with time +0
    if (!scene_has_times(scene_dir)) begin
      foreach (scene.rays[i]) scene.rays[i].ray_time = FP_POS_ZERO;
      note("scene rays have no times: every ray takes time +0");
    end
  endtask

  // The scene generator writes "ray_times 1" into scene.txt of a scene whose rays carry times
  function automatic logic scene_has_times(string dir);
    int fd;
    string text;
    string key;
    logic found;
    found = 1'b0;
    fd = $fopen({dir, "/scene.txt"}, "r");
    if (fd == 0) $fatal(1, "scene file %s/scene.txt cannot be opened", dir);
    while ($fgets(text, fd) > 0) begin
      if ((text.len() < 2) || (text[0] == "#")) continue;
      if (($sscanf(text, "%s", key) == 1) && (key == "ray_times")) found = 1'b1;
    end
    $fclose(fd);
    return found;
  endfunction

  // Every context traverses the scene, each with sixteen bins of its own; +grid=N sets the grid bits
  task automatic full_setup(logic bypass = 1'b0, int bin_log2 = 4, int age_limit = 32'h400);
    int grid;
    logic [31:0] grid_word;
    if (!$value$plusargs("grid=%d", grid)) grid = 4;
    grid_word = {21'b0, 3'(grid), 1'b0, 3'(grid), 1'b0, 3'(grid)};
    u_apb.write(REG_SPILL_BASE_LO, SPILL_AREA[31:0]);
    u_apb.write(REG_SPILL_BASE_HI, {24'b0, SPILL_AREA[39:32]});
    for (int c = 0; c < NUM_CTX; c++) begin
      set_shadow(c, CREG_SCENE_MIN_X, scene.scene_min.x);
      set_shadow(c, CREG_SCENE_MIN_Y, scene.scene_min.y);
      set_shadow(c, CREG_SCENE_MIN_Z, scene.scene_min.z);
      set_shadow(c, CREG_RCP_EXT_X, scene.rcp_extent.x);
      set_shadow(c, CREG_RCP_EXT_Y, scene.rcp_extent.y);
      set_shadow(c, CREG_RCP_EXT_Z, scene.rcp_extent.z);
      set_shadow(c, CREG_GRID, grid_word);
      set_shadow(c, CREG_BIN_RANGE, {21'b0, 3'(bin_log2), 8'((16 * c) % BINS)});
      set_shadow(c, CREG_RELEASE, {30'b0, bypass, 1'b0});
      set_shadow(c, CREG_AGE_LIMIT, 32'(age_limit));
      set_root(c, scene.tlas_root);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      longint done;
      commit_now(c, done);
    end
  endtask

  task automatic full_start(string plusarg);
    reset_block();
    wait_init();
    check_reset_regs();
    load_scene(plusarg);
    full_setup();
  endtask

  // Queue scene rays first .. last in warps of 32 on random contexts; a few turn invalid
  task automatic queue_scene(int first = 0, int last = -1, int invalid_percent = 0,
                             logic [NUM_CTX-1:0] mask = '1, int only_kind = -1,
                             logic [7:0] add_flags = '0);
    ray_t warp[$];
    ray_t ray;
    int   ctx;
    if (last < 0) last = scene.rays.size() - 1;
    if (last >= scene.rays.size()) begin
      fail($sformatf("scene rays %0d to %0d asked for, the scene has %0d", first, last,
                     scene.rays.size()));
      last = scene.rays.size() - 1;
    end
    for (int i = first; i <= last; i++) begin
      if ((only_kind >= 0) && (i < brute.size()) && (brute[i].kind != only_kind)) continue;
      ray = scene.rays[i];
      ray.flags |= add_flags;
      if ((invalid_percent != 0) && ($urandom_range(99, 0) < invalid_percent)) begin
        ray = u_ray.random_invalid_ray(ray);
      end
      warp.push_back(ray);
      if ((warp.size() == 32) || (i == last)) begin
        while (u_ray.queued() > 256) @(posedge clk);
        do ctx = $urandom_range(NUM_CTX - 1, 0); while (!mask[ctx]);
        foreach (warp[w]) begin
          warp[w].ctx = CTX_W'(ctx);
          u_ray.queue_ray(warp[w], 0, w == warp.size() - 1);
          if ((i - warp.size() + 1 + w < brute.size()) && ray_is_valid(
                  warp[w]
              ) && brute[i-warp.size()+1+w].hit &&
                  ((brute[i-warp.size()+1+w].kind == KIND_EDGE) ||
                   (brute[i-warp.size()+1+w].kind == KIND_VERTEX))) begin
            must_hit[u_ray.queues[ctx][$].ray.tag] = 1'b1;
          end
        end
        warp.delete();
      end
    end
  endtask

  task automatic full_finish(string what);
    drain(what);
    release_aborted();
    repeat (200) @(posedge clk);
    check_idle_regs();
    if (must_hit.size() != 0) fail($sformatf("%0d edge rays without a result", must_hit.size()));
  endtask

  task automatic read_perf(int index, output logic [31:0] value, output longint when);
    read_reg(REG_PERF_BASE + 12'(4 * index), value);
    when = u_apb.done_cycle;
  endtask

  function automatic void random_backpressure();
    u_mem.latency_min = 60;
    u_mem.latency_max = 200;
    u_mem.ar_ready_percent = 70;
    u_mem.aw_ready_percent = 70;
    u_mem.w_ready_percent = 70;
    u_mem.r_valid_percent = 80;
    u_mem.b_valid_percent = 80;
    u_sink.hit_ready_percent = 70;
    u_sink.cand_ready_percent = 70;
  endfunction

  // End to end on the team scene with backpressure everywhere and a few invalid rays
  task automatic full_scene();
    logic [31:0] spills;
    logic [31:0] refills;
    longint when;
    full_start("scene");
    random_backpressure();
    start_measure();
    queue_scene(0, -1, 2);
    wait_sent();
    report_queues();
    full_finish("full_scene");
    read_perf(PERF_SPILLS, spills, when);
    read_perf(PERF_REFILLS, refills, when);
    note($sformatf("PERF stack spills %0d, refills %0d", spills, refills));
    if (status_count[ST_HIT] == 0) fail("no ray hit");
  endtask

  // Closed meshes: rays through shared edges and vertices never miss
  task automatic full_edges();
    full_start("scene");
    random_backpressure();
    queue_scene();
    wait_sent();
    full_finish("full_edges");
  endtask

  // Directions with signed zeros and denormals, axis-aligned through exact edges
  task automatic full_zero_dirs();
    full_start("scene");
    random_backpressure();
    queue_zero_dirs();
    wait_sent();
    full_finish("full_zero_dirs");
  endtask

  // Axis-aligned rays with signed zero and denormal components, and scene rays with components
  // replaced by them
  function automatic void queue_zero_dirs();
    ray_t ray;
    fp32_t signed_zero[2];
    fp32_t denormal[4];
    real coord[$];
    signed_zero = '{FP_POS_ZERO, FP_NEG_ZERO};
    denormal = '{32'h0000_0001, 32'h8000_0001, 32'h007f_ffff, 32'h8040_0000};
    coord = '{-2.0, -1.5, -1.0, 0.0, 0.5, 1.0, 2.0, 0.25, -0.75};
    foreach (coord[i]) begin
      foreach (coord[j]) begin
        ray = '0;
        ray.org = vec_make(fp_bits(coord[i]), fp_bits(coord[j]), fp_bits(0.0));
        ray.dir = vec_make(signed_zero[(i+j)%2], signed_zero[i%2], fp_bits(1.0));
        ray.tmin = FP_POS_ZERO;
        ray.tmax = fp_bits(100.0);
        ray.mask = 8'hff;
        ray.ctx = CTX_W'((i + j) % NUM_CTX);
        u_ray.queue_ray(ray);
        ray.dir = vec_make(denormal[(i+j)%4], signed_zero[j%2], fp_bits(1.0));
        u_ray.queue_ray(ray);
        ray.dir = vec_make(denormal[i%4], denormal[(j+1)%4], fp_bits(0.5));
        u_ray.queue_ray(ray);
        ray.org = vec_make(fp_bits(coord[i]), fp_bits(coord[j]), fp_bits(20.0));
        ray.dir = vec_make(signed_zero[j%2], signed_zero[(i+1)%2], fp_bits(-1.0));
        u_ray.queue_ray(ray);
      end
    end

    // the scene's own rays with one or two components replaced by zeros or denormals
    for (int i = 0; i < scene.rays.size(); i += 3) begin
      ray = scene.rays[i];
      ray.ctx = CTX_W'(i % NUM_CTX);
      case (i % 4)
        0: ray.dir.x = signed_zero[i%2];
        1: ray.dir.y = denormal[i%4];
        2: ray.dir = vec_make(signed_zero[1], ray.dir.y, denormal[(i/4)%4]);
        default: ray.dir.z = signed_zero[(i/4)%2];
      endcase
      if (ray_is_valid(ray)) u_ray.queue_ray(ray);
    end
  endfunction

  // Non-opaque triangles and procedural leaves with verdicts after random delays
  task automatic full_verdicts();
    full_start("scene");
    random_backpressure();
    u_sink.verdict_delay_min  = 1;
    u_sink.verdict_delay_max  = 80;
    u_sink.cand_ready_percent = 50;
    queue_scene(0, -1, 1);
    wait_sent();
    full_finish("full_verdicts");
    note($sformatf("%0d candidates, %0d verdicts", u_sink.cand_count, u_sink.verdict_count));
    if (u_sink.cand_count == 0) fail("no candidate presented");
  endtask

  // Abort while rays wait for verdicts; the late verdicts are discarded
  task automatic full_abort();
    longint done;
    logic [31:0] status;
    int held;
    full_start("scene");
    random_backpressure();
    u_sink.hold_verdicts = 4'b0010;
    queue_scene(0, -1, 0);
    wait_sent();
    held = 0;
    for (int wait_cycles = 0; (wait_cycles < 20000) && (held < 8); wait_cycles += 100) begin
      repeat (100) @(posedge clk);
      held = 0;
      foreach (u_sink.verdicts[i]) if (u_sink.verdicts[i].ctx == 2'd1) held++;
    end
    note($sformatf("%0d verdicts of context 1 held back before its abort", held));
    if (held == 0) fail("no candidate of context 1 to hold");
    u_apb.write_timed(creg(1, CREG_CMD), 32'h1 << CMD_ABORT, done);
    abort_from[1].push_back(done);
    abort_to[1].push_back(NEVER);
    for (int i = 0; i < 20; i++) begin
      ray_t ray;
      ray = scene.rays[i];
      ray.ctx = 2'd1;
      u_ray.queue_ray(ray);
    end
    wait_sent();
    repeat (500) @(posedge clk);
    u_ray.hold[1] = 1'b1;
    do read_reg(creg(1, CREG_STATUS), status); while (status[STATUS_ABORT_BUSY]);
    abort_to[1][abort_to[1].size()-1] = u_apb.done_cycle;
    note($sformatf("abort of context 1 from cycle %0d to %0d", done, u_apb.done_cycle));

    // the held verdicts now come back for slots whose rays are gone
    u_sink.hold_verdicts = '0;
    u_ray.hold[1] = 1'b0;
    queue_scene(0, 200, 0, 4'b0010);
    wait_sent();
    full_finish("full_abort");
    if (status_count[ST_ABORTED] == 0) fail("no ray returned ABORTED");
  endtask

  // Fault record of a context whose root always fails with the given response
  task automatic check_root_fault(int ctx, addr_t root, axi_resp_e resp);
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    read_reg(creg(ctx, CREG_FAULT_INFO), info);
    read_reg(creg(ctx, CREG_FAULT_ADDR_LO), addr_lo);
    read_reg(creg(ctx, CREG_FAULT_ADDR_HI), addr_hi);
    note($sformatf(
         "context %0d with a root that answers %s: FAULT_INFO %h, FAULT_ADDR %h",
         ctx,
         resp.name(),
         info,
         {
           addr_hi[7:0], addr_lo
         }
         ));
    if (info[2:0] != FAULT_FILL) fail($sformatf("context %0d root fault kind %0d", ctx, info[2:0]));
    if (info[4:3] != resp) begin
      fail($sformatf(
           "context %0d root fault response %0d, the memory answered %0d", ctx, info[4:3], resp));
    end
    if (info[31:16] == 0) fail($sformatf("context %0d root fault count zero", ctx));
    if ({addr_hi[7:0], addr_lo} != root) fail($sformatf("context %0d root fault address differs", ctx));
  endtask

  // Roots that always fail, one with DECERR and one with SLVERR, then random line, refill and
  // spill errors
  task automatic full_errors();
    logic [31:0] info;
    longint faults_before;
    int errors_before;
    full_start("scene");
    random_backpressure();
    fault_allowed = 1'b1;
    errors_before = u_mem.injected.size();
    u_apb.write(REG_IRQ_ENABLE, 32'h0f0);

    // context 1 reads its root from an address that answers DECERR, context 2 from one that
    // answers SLVERR
    u_mem.add_error_rule(BAD_ROOT, BAD_ROOT + 63, 1'b0, AXI_DECERR, -1);
    u_mem.add_error_rule(BAD_ROOT_SLVERR, BAD_ROOT_SLVERR + 63, 1'b0, AXI_SLVERR, -1);
    set_root(1, BAD_ROOT);
    set_root(2, BAD_ROOT_SLVERR);
    begin
      longint done;
      commit_now(1, done);
      commit_now(2, done);
      // a ray accepted in the cycle a commit fires keeps the old root
      while (cycle < done + 2) @(posedge clk);
    end
    queue_scene(0, 300, 0, 4'b0110);
    wait_sent();
    drain("full_errors root");
    check_fill_victims(errors_before);
    check_root_fault(1, BAD_ROOT, AXI_DECERR);
    check_root_fault(2, BAD_ROOT_SLVERR, AXI_SLVERR);
    if (!irq) fail("irq low with the fault records of contexts 1 and 2 set");
    if (status_count[ST_FAULT] < 301 - status_count[ST_INVALID]) begin
      fail($sformatf("only %0d rays faulted on failing roots", status_count[ST_FAULT]));
    end
    for (int c = 1; c <= 2; c++) begin
      longint done;
      u_apb.write(creg(c, CREG_FAULT_INFO), 32'h0);
      u_apb.expect_read(creg(c, CREG_FAULT_INFO), 32'h0);
      set_root(c, scene.tlas_root);
      commit_now(c, done);
    end

    // random errors on line reads, refills and spills
    faults_before = status_count[ST_FAULT];
    errors_before = u_mem.injected.size();
    u_mem.read_error_permille  = 8;
    u_mem.write_error_permille = 40;
    queue_scene();
    wait_sent();
    drain("full_errors random");
    check_fill_victims(errors_before);
    u_mem.read_error_permille  = 0;
    u_mem.write_error_permille = 0;

    for (int c = 0; c < NUM_CTX; c++) begin
      read_reg(creg(c, CREG_FAULT_INFO), info);
      note($sformatf("context %0d FAULT_INFO %h", c, info));
    end
    u_apb.write(REG_IRQ_ENABLE, 32'h0);
    repeat (2) @(posedge clk);
    if (irq) fail("irq high with every interrupt disabled");
    full_finish("full_errors");
    if (status_count[ST_FAULT] == faults_before) fail("no ray returned FAULT on random errors");
  endtask

  // Lines of every triangle record under a root, TLAS and BLASes alike
  function automatic void triangle_lines(line_ptr_t root, ref logic seen[line_ptr_t],
                                         ref line_ptr_t tris[$]);
    line_ptr_t work [$];
    line_ptr_t ptr;
    box_node_t node;
    inst_rec_t inst;
    work.push_back(root);
    while (work.size() != 0) begin
      ptr = work.pop_back();
      if (seen.exists(ptr)) continue;
      seen[ptr] = 1'b1;
      node = box_node_t'(scene.mem.read_ptr(ptr));
      for (int c = 0; c < CHILDREN; c++) begin
        case (node.child[c].kind)
          CHILD_BOX: work.push_back(node.child[c].ptr);
          CHILD_TRI: begin
            for (int r = 0; r <= int'(node.child[c].count_m1); r++) begin
              tris.push_back(node.child[c].ptr + line_ptr_t'(r));
            end
          end
          CHILD_INST: begin
            for (int r = 0; r <= int'(node.child[c].count_m1); r++) begin
              inst = inst_rec_t'(scene.mem.read_ptr(node.child[c].ptr + line_ptr_t'(r)));
              work.push_back(inst.blas_root);
            end
          end
          default:   ;
        endcase
      end
    end
  endfunction

  // A structure rewritten in place between commits: no stale line may serve the new epoch
  task automatic full_rewrite();
    logic seen[line_ptr_t];
    line_ptr_t tris[$];
    tri_rec_t rec;
    vec3_t vertex;
    logic seen_tri[line_ptr_t];
    longint done;
    int old_seq;
    full_start("scene");
    random_backpressure();

    // two epochs on the original structure warm the cache
    queue_scene(0, -1, 0, 4'b0001);
    wait_sent();
    drain("full_rewrite first");
    wait_bank_idle(0);
    commit_now(0, done);
    queue_scene(0, -1, 0, 4'b0001);
    wait_sent();
    drain("full_rewrite second");

    // the rays are done: flip the winding of every triangle, then commit
    triangle_lines(line_ptr_t'(scene.tlas_root >> LINE_OFFSET_W), seen, tris);
    foreach (tris[i]) begin
      if (seen_tri.exists(tris[i])) continue;
      seen_tri[tris[i]] = 1'b1;
      rec = tri_rec_t'(scene.mem.read_ptr(tris[i]));
      vertex = rec.v1;
      rec.v1 = rec.v2;
      rec.v2 = vertex;
      scene.mem.write_line({tris[i], 6'b0}, line_t'(rec));
    end
    note($sformatf("rewrote %0d triangle records in place", seen_tri.size()));
    old_seq = cur_seq[0];
    wait_bank_idle(0);
    commit_now(0, done);
    repeat (20) @(posedge clk);
    u_apb.expect_read(creg(0, CREG_RETIRED_SEQ), 32'(16'(old_seq)));
    traced.delete();
    queue_scene(0, -1, 0, 4'b0001);
    wait_sent();
    full_finish("full_rewrite");
  endtask

  // Every input port driven through a reset and in the first cycle after it: a ray, an APB read, a
  // stray verdict, hit_ready and cand_ready, AXI readies, and a stray read beat and write response
  function automatic void drive_ports_in_reset(logic on);
    u_sink.ready_in_reset = on;
    u_sink.verdict_in_reset = on;
    u_mem.ready_in_reset = on;
    u_mem.stray_in_reset = on;
  endfunction

  // Memory channels without ready or valid gaps
  function automatic void fast_readies();
    u_mem.ar_ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.r_valid_percent = 100;
    u_mem.b_valid_percent = 100;
  endfunction

  // Memory that answers at once, so that the first AXI responses come right after initialization
  function automatic void fast_memory();
    u_mem.latency_min = 1;
    u_mem.latency_max = 4;
    u_mem.ar_ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.r_valid_percent = 100;
    u_mem.b_valid_percent = 100;
  endfunction

  // Context 3 traverses the deep tree, so that its rays spill and refill
  task automatic deep_root(int ctx);
    longint done;
    set_root(ctx, DEEP_ROOT);
    commit_now(ctx, done);
  endtask

  // Resets in mid-traffic, some with an abort busy; outstanding tags are cancelled, and no result
  // may come for a cancelled tag or twice for one ray
  task automatic full_reset(int rounds = 6);
    logic [31:0] data;
    logic slverr;
    longint verdict_taken;
    longint done;
    longint first_read;
    int victim;
    int reset_cycles;
    int ray_count;
    full_start("scene");
    void'(deep_tree());
    deep_root(3);
    random_backpressure();
    for (int round = 0; round <= rounds; round++) begin
      // 251 to 551 rays a round with 1% invalid; past the scene's 512 rays come rays whose every
      // bit is zero, invalid for their zero direction
      ray_count = 251 + 100 * (round % 4);
      u_sink.verdict_delay_min = 1;
      u_sink.verdict_delay_max = round[0] ? 200 : 40;
      queue_scene(0, (ray_count < scene.rays.size()) ? ray_count - 1 : -1, 1, 4'b0111, -1,
                  round[0] ? FLAG_FORCE_NON_OPAQUE : 8'h00);

      // deep-tree rays take tens of thousands of cycles, so they go only into rounds that a reset
      // cuts short
      if (round != rounds) queue_deep(48, 4'b1000);
      for (int first = scene.rays.size(); first < ray_count; first += 32) begin
        int ctx;
        ray_t ray;
        ctx = $urandom_range(NUM_CTX - 1, 0);
        ray = '0;
        ray.ctx = CTX_W'(ctx);
        for (int i = first; (i < first + 32) && (i < ray_count); i++) begin
          u_ray.queue_ray(ray, 0, (i == first + 31) || (i == ray_count - 1));
        end
      end
      repeat (300) @(posedge clk);

      // a non-opaque round keeps the memory that answers at once, so that candidates are out early
      if (!round[0] || (round == rounds)) random_backpressure();
      if (round == rounds) break;
      repeat ($urandom_range(2000, 100)) @(posedge clk);

      // an abort that the reset cuts short on every other round
      victim = -1;
      if (round % 2 == 0) begin
        victim = $urandom_range(NUM_CTX - 1, 0);
        u_apb.write_timed(creg(victim, CREG_CMD), 32'h1 << CMD_ABORT, done);
        abort_from[victim].push_back(done);
        abort_to[victim].push_back(NEVER);
        repeat ($urandom_range(40, 0)) @(posedge clk);
      end
      reset_cycles = (round == 0) ? RESET_MIN_CYCLES : $urandom_range(24, RESET_MIN_CYCLES);
      note($sformatf(
           "reset %0d of %0d cycles with %0d rays open, %0d verdicts pending, %0d AXI transactions outstanding, %s",
           round + 1,
           reset_cycles,
           live.size(),
           u_sink.verdicts.size(),
           u_mem.outstanding(),
           (victim < 0) ? "no abort" : $sformatf("an abort of context %0d busy", victim)
           ));
      drive_ports_in_reset(1'b1);
      fast_memory();
      verdict_taken = 0;
      fork
        reset_block(reset_cycles);
        begin
          repeat (3) @(posedge clk);
          u_ray.queue_coherent_warp(0, 1);
          u_apb.access(1'b0, REG_ID, 32'h0, 4'h0, data, slverr);
        end
        begin
          // a verdict taken in the cycle before the reset starts is not held through it
          while (rst_n) @(posedge clk);
          while (!(rst_n && verdict_valid && verdict_ready)) @(posedge clk);
          verdict_taken = cycle;
        end
      join
      while (!init_done) @(posedge clk);
      first_read = u_mem.read_beats;
      while (u_apb.busy) @(posedge clk);
      drive_ports_in_reset(1'b0);
      if (u_apb.done_cycle != init_cycle) begin
        fail($sformatf(
             "APB read held through reset completed at cycle %0d, initialization ended at %0d",
             u_apb.done_cycle,
             init_cycle
             ));
      end
      if (data != BHR_ID_VALUE) fail("ID read across reset");
      if (first_after_reset != init_cycle) begin
        fail($sformatf(
             "ray held through reset accepted at cycle %0d, initialization ended at %0d",
             first_after_reset,
             init_cycle
             ));
      end
      note($sformatf(
           "verdict held through reset taken %0d cycles after initialization ended",
           verdict_taken - init_cycle
           ));
      if ((verdict_taken < init_cycle) || (verdict_taken > init_cycle + VERDICT_AFTER_INIT)) begin
        fail($sformatf(
             "verdict held through reset taken at cycle %0d, initialization ended at %0d",
             verdict_taken,
             init_cycle
             ));
      end

      // the held ray reads its root from a memory that answers at once
      check_reset_regs();
      full_setup();
      deep_root(3);
      drain("full_reset held ray");
      if (u_mem.read_beats == first_read) fail("no AXI read after the reset");
    end
    wait_sent();
    full_finish("full_reset");
    note($sformatf("%0d resets, %0d tags cancelled", resets - 1, cancelled));
  endtask

  // A tree of identical boxes, four levels of four children over triangle leaves. Every ray visits
  // every node, so its stack spills and refills.
  function automatic int deep_tree(addr_t root = DEEP_ROOT, int levels = DEEP_LEVELS);
    box_node_t node;
    tri_rec_t record;
    line_ptr_t next;
    line_ptr_t level_first[DEEP_LEVELS+1];
    int count;
    count = 1;
    next  = line_ptr_t'(root >> LINE_OFFSET_W);
    for (int level = 0; level <= levels; level++) begin
      level_first[level] = next;
      next += line_ptr_t'(count);
      count *= CHILDREN;
    end
    count = 1;
    for (int level = 0; level < levels; level++) begin
      for (int i = 0; i < count; i++) begin
        node = '0;
        for (int c = 0; c < CHILDREN; c++) begin
          node.planes[c].lo_x = 8'd0;
          node.planes[c].hi_x = 8'd8;
          node.planes[c].lo_y = 8'd0;
          node.planes[c].hi_y = 8'd8;
          node.planes[c].lo_z = 8'd0;
          node.planes[c].hi_z = 8'd8;
          node.child[c].ptr = level_first[level+1] + line_ptr_t'(CHILDREN * i + c);
          node.child[c].kind = (level == levels - 1) ? CHILD_TRI : CHILD_BOX;
          node.child[c].count_m1 = '0;
        end
        scene.mem.write_line({level_first[level] + line_ptr_t'(i), 6'b0}, line_t'(node));
      end
      count *= CHILDREN;
    end

    // one opaque triangle a leaf, each in its own tilted plane across the boxes
    for (int i = 0; i < count; i++) begin
      record = '0;
      record.v0 = vec_make(fp_bits(-1.0), fp_bits(-1.0), fp_bits(1.0 + 0.025 * i));
      record.v1 = vec_make(fp_bits(17.0), fp_bits(-1.0), fp_bits(1.0 + 0.025 * i));
      record.v2 = vec_make(fp_bits(-1.0), fp_bits(17.0), fp_bits(1.5 + 0.025 * i));
      record.prim_id = 32'(count - 1 - i);
      record.flags = 8'h01;
      scene.mem.write_line({level_first[levels] + line_ptr_t'(i), 6'b0}, line_t'(record));
    end
    return count;
  endfunction

  task automatic queue_deep(int rays, logic [NUM_CTX-1:0] mask = '1);
    ray_t ray;
    int   ctx;
    for (int i = 0; i < rays; i++) begin
      do ctx = $urandom_range(NUM_CTX - 1, 0); while (!mask[ctx]);
      ray = '0;
      ray.org = vec_make(fp_bits(0.5 + 7.0 * u_ray.uniform()), fp_bits(0.5 + 7.0 * u_ray.uniform()),
                         fp_bits(-1.0));
      ray.dir = vec_make(
          fp_bits(
              0.02 * (u_ray.uniform() - 0.5)
          ),
          fp_bits(
              0.02 * (u_ray.uniform() - 0.5)
          ),
          fp_bits(
              1.0)
      );
      ray.tmin = FP_POS_ZERO;
      ray.tmax = fp_bits(100.0);
      ray.mask = 8'hff;
      ray.ctx = CTX_W'(ctx);
      u_ray.queue_ray(ray);
    end
  endtask

  // Compare a fault record with the errors that the memory gave since index first: the count of
  // them, and the address and response of the first
  task automatic check_fault_record(int ctx, logic [31:0] info, int first);
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    int given;
    given = u_mem.injected.size() - first;
    read_reg(creg(ctx, CREG_FAULT_ADDR_LO), addr_lo);
    read_reg(creg(ctx, CREG_FAULT_ADDR_HI), addr_hi);
    note($sformatf("context %0d: %0d errors given, FAULT_INFO %h, FAULT_ADDR %h", ctx, given, info,
                   {addr_hi[7:0], addr_lo}));
    if (given == 0) begin
      fail($sformatf("no error given on context %0d", ctx));
      return;
    end
    if (int'(info[31:16]) != given)
      fail($sformatf("context %0d fault count %0d, %0d errors given", ctx, info[31:16], given));
    if (info[4:3] != u_mem.injected[first].resp) begin
      fail($sformatf("context %0d fault response %0d, the first error answered %0d", ctx, info[4:3],
                     u_mem.injected[first].resp));
    end
    if ({addr_hi[7:0], addr_lo} != u_mem.injected[first].addr) begin
      fail($sformatf("context %0d fault address %h, the first error at %h", ctx,
                     {addr_hi[7:0], addr_lo}, u_mem.injected[first].addr));
    end
  endtask

  // Stack spills and refills on the deep tree, then every refill failing, spill write errors, and
  // no spill area at all
  task automatic full_spill();
    logic [31:0] spills[2];
    logic [31:0] refills[2];
    logic [31:0] info;
    longint when;
    longint faults_before;
    int errors_before;
    int leaves;
    reset_block();
    wait_init();
    check_reset_regs();
    load_scene("scene");
    leaves = deep_tree();
    note($sformatf("deep tree of %0d levels over %0d triangles at %h", DEEP_LEVELS, leaves, DEEP_ROOT
         ));
    full_setup();
    for (int c = 0; c < NUM_CTX; c++) set_root(c, DEEP_ROOT);
    for (int c = 0; c < NUM_CTX; c++) begin
      longint done;
      commit_now(c, done);
    end
    random_backpressure();

    // spills and refills that succeed
    read_perf(PERF_SPILLS, spills[0], when);
    read_perf(PERF_REFILLS, refills[0], when);
    queue_deep(64);
    wait_sent();
    drain("full_spill clean");
    read_perf(PERF_SPILLS, spills[1], when);
    read_perf(PERF_REFILLS, refills[1], when);
    note($sformatf(
         "64 rays: %0d stack spills, %0d refills", spills[1] - spills[0], refills[1] - refills[0]));
    if ((spills[1] == spills[0]) || (refills[1] == refills[0])) begin
      fail("no stack spill or refill on the deep tree");
    end

    // every refill answers SLVERR or DECERR: every ray ends with FAULT, context 2 records REFILL
    fault_allowed = 1'b1;
    faults_before = status_count[ST_FAULT];
    errors_before = u_mem.injected.size();
    u_mem.error_id_low = AXI_RID_REFILL_BASE;
    u_mem.error_id_high = AXI_RID_REFILL_BASE + NUM_REFILL_IDS - 1;
    u_mem.read_error_permille = 1000;
    queue_deep(32, 4'b0100);
    wait_sent();
    drain("full_spill refill errors");
    u_mem.clear_error_rules();
    note($sformatf(
         "%0d of 32 rays ended with FAULT with every refill failing",
         status_count[ST_FAULT] - faults_before
         ));
    if (status_count[ST_FAULT] - faults_before != 32) begin
      fail("a ray whose refill failed did not end with FAULT");
    end
    read_reg(creg(2, CREG_FAULT_INFO), info);
    note($sformatf("context 2 FAULT_INFO %h", info));
    if (info[2:0] != FAULT_REFILL) fail($sformatf("refill fault kind %0d", info[2:0]));
    check_fault_record(2, info, errors_before);

    // spill writes fail at a rate
    u_mem.error_id_low = AXI_WID_SPILL_BASE;
    u_mem.error_id_high = AXI_WID_SPILL_BASE + NUM_SPILL_IDS - 1;
    u_mem.write_error_permille = 300;
    errors_before = u_mem.injected.size();
    queue_deep(32, 4'b1000);
    wait_sent();
    drain("full_spill spill errors");
    repeat (600) @(posedge clk);
    u_mem.clear_error_rules();
    read_reg(creg(3, CREG_FAULT_INFO), info);
    note($sformatf("context 3 FAULT_INFO %h after spill errors", info));
    if (info[2:0] != FAULT_SPILL) fail($sformatf("spill fault kind %0d", info[2:0]));
    check_fault_record(3, info, errors_before);

    // a spill area of no group: every ray that spills ends with FAULT and records OVERFLOW
    overflow_allowed = 1'b1;
    faults_before = status_count[ST_FAULT];
    u_apb.write(REG_SPILL_STRIDE, 32'h0);
    queue_deep(32, 4'b0001);
    wait_sent();
    drain("full_spill overflow");
    read_reg(creg(0, CREG_FAULT_INFO), info);
    note($sformatf(
         "%0d of 32 rays ended with FAULT with no spill area, context 0 FAULT_INFO %h",
         status_count[ST_FAULT] - faults_before,
         info
         ));
    if (status_count[ST_FAULT] - faults_before != 32)
      fail("a ray with no spill area did not end with FAULT");
    if (info[4:0] != {2'b00, FAULT_OVERFLOW})
      fail($sformatf("overflow fault kind %0d, response %0d", info[2:0], info[4:3]));
    full_finish("full_spill");
  endtask

  // A ray of context 0 into the deep tree that spills on its way down and ends at its first hit
  function automatic ray_t spilling_ray();
    ray_t ray;
    ray = '0;
    ray.org = vec_make(fp_bits(0.5 + 7.0 * u_ray.uniform()), fp_bits(0.5 + 7.0 * u_ray.uniform()),
                       fp_bits(-1.0));
    ray.dir = vec_make(fp_bits(0.01 * (u_ray.uniform() - 0.5)),
                       fp_bits(0.01 * (u_ray.uniform() - 0.5)), fp_bits(1.0));
    ray.tmin = FP_POS_ZERO;
    ray.tmax = fp_bits(100.0);
    ray.mask = 8'hff;
    ray.flags = 8'(1 << RAY_FLAG_TERMINATE_FIRST);
    ray.ctx = 2'd0;
    return ray;
  endfunction

  // Spill errors that come back after their ray has returned. Context 0 sends rays that spill and
  // end at their first hit while their spill writes wait 200 cycles for SLVERR, and context 1 keeps
  // rays that never push going through the slots. The late errors may only update the record of
  // context 0, and no ray of context 1 may end with FAULT.
  task automatic full_spill_late();
    logic [31:0] spills[2];
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    longint when;
    longint last_spiller;
    int errors_before;
    int spill_errors;
    int late_errors;
    int first_error;

    reset_block();
    wait_init();
    check_reset_regs();
    load_scene("scene");
    void'(deep_tree());
    full_setup();
    set_root(0, DEEP_ROOT);
    set_shadow(0, CREG_RELEASE, 32'h3);
    set_shadow(1, CREG_RELEASE, 32'h2);
    begin
      longint done;
      commit_now(0, done);
      commit_now(1, done);
    end
    u_apb.write(creg(1, CREG_QUOTA), 32'd192);
    random_backpressure();
    u_sink.hit_ready_percent = 100;

    // warm the node cache with the path that these rays take, so that a ray ends soon after its
    // last spill
    fast_memory();
    for (int i = 0; i < 16; i++) u_ray.queue_ray(spilling_ray());
    wait_sent();
    drain("full_spill_late warm");
    u_apb.expect_read(creg(0, CREG_FAULT_INFO), 32'h0);

    // every spill write answers SLVERR after 200 to 240 cycles
    u_mem.latency_min = 200;
    u_mem.latency_max = 240;
    fast_readies();
    u_mem.add_error_rule(SPILL_AREA, SPILL_AREA + 40'(NUM_SLOTS) * 40'h100 - 1, 1'b1, AXI_SLVERR, -1);
    fault_allowed = 1'b1;
    fault_ctx_mask = 4'b0001;
    errors_before = u_mem.injected.size();
    read_perf(PERF_SPILLS, spills[0], when);

    // spilling rays on context 0, then rays of context 1 that miss the root's children
    for (int i = 0; i < 64; i++) u_ray.queue_ray(spilling_ray());
    for (int i = 0; i < 640; i++) u_ray.queue_ray(outside_ray(1), 0, (i % 8) == 7);
    wait_sent();
    drain("full_spill_late");
    repeat (600) @(posedge clk);
    read_perf(PERF_SPILLS, spills[1], when);

    // the errors that came after every spilling ray had returned
    last_spiller = last_result_cycle[0];
    spill_errors = 0;
    late_errors = 0;
    first_error = -1;
    for (int i = errors_before; i < u_mem.injected.size(); i++) begin
      if (!u_mem.injected[i].on_write) continue;
      if (first_error < 0) first_error = i;
      spill_errors++;
      if (u_mem.injected[i].cycle > last_spiller) late_errors++;
    end
    note($sformatf(
         "%0d stack spills, %0d spill errors, %0d of them after the last ray of context 0 returned at cycle %0d",
         spills[1] - spills[0],
         spill_errors,
         late_errors,
         last_spiller
         ));
    if (late_errors == 0) fail("no spill error came back after its ray had returned");

    // the record of context 0 holds every spill error, and context 1 has none
    read_reg(creg(0, CREG_FAULT_INFO), info);
    read_reg(creg(0, CREG_FAULT_ADDR_LO), addr_lo);
    read_reg(creg(0, CREG_FAULT_ADDR_HI), addr_hi);
    note($sformatf("context 0 FAULT_INFO %h, FAULT_ADDR %h", info, {addr_hi[7:0], addr_lo}));
    if (info[2:0] != FAULT_SPILL) fail($sformatf("spill fault kind %0d", info[2:0]));
    if (info[4:3] != AXI_SLVERR) fail($sformatf("spill fault response %0d", info[4:3]));
    if (int'(info[31:16]) != spill_errors) begin
      fail($sformatf("context 0 fault count %0d, %0d spill errors given", info[31:16], spill_errors));
    end
    if ((first_error >= 0) && ({addr_hi[7:0], addr_lo} != u_mem.injected[first_error].addr)) begin
      fail($sformatf("spill fault address differs from the first error at %h",
                     u_mem.injected[first_error].addr));
    end
    u_apb.expect_read(creg(1, CREG_FAULT_INFO), 32'h0);
    if (u_apb.errors != 0) fail("fault record of context 1 set by spill errors of context 0");
    u_apb.errors = 0;
    u_mem.clear_error_rules();
    fault_allowed = 1'b0;
    fault_ctx_mask = '1;
    full_finish("full_spill_late");
  endtask

  // A scene ray on a chosen context; with no instance mask it stays in the TLAS and ends quickly
  function automatic ray_t scene_ray(int index, int ctx, logic tlas_only = 1'b0);
    ray_t ray;
    ray = scene.rays[index%scene.rays.size()];
    ray.ctx = CTX_W'(ctx);
    if (tlas_only) ray.mask = 8'h00;
    return ray;
  endfunction

  // Age bound under load: every slot busy, the store past its high watermark, the intake stalled
  // and short age limits on every context. The bin manager's checker holds the bound inside the
  // design; the ports show only the age releases as a count.
  task automatic full_age_load();
    int age_limit[NUM_CTX];
    logic [31:0] ages_start;
    logic [31:0] ages_end;
    logic [31:0] stalls_start;
    logic [31:0] stalls_end;
    longint when;
    longint window_start;
    longint window_end;
    longint min_open;
    int index;
    full_start("scene");
    age_limit = '{48, 64, 96, 128};
    for (int c = 0; c < NUM_CTX; c++) begin
      longint done;
      set_shadow(c, CREG_AGE_LIMIT, 32'(age_limit[c]));
      commit_now(c, done);
    end
    u_apb.write(REG_STORE_HWM, 32'(LOAD_HWM));
    u_mem.latency_min = 100;
    u_mem.latency_max = 100;
    u_mem.ar_ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.r_valid_percent = 100;
    u_mem.b_valid_percent = 100;
    u_sink.hit_ready_percent = 100;
    u_sink.verdict_delay_min = 1;
    u_sink.verdict_delay_max = 4;
    min_open = NEVER;
    window_start = 0;
    window_end = 0;
    fork
      begin
        // three passes of the scene rays in warps of 32 on random contexts, TLAS only
        index = 0;
        for (int warp = 0; warp < 3 * scene.rays.size() / 32; warp++) begin
          int ctx;
          while (u_ray.queued() > 256) @(posedge clk);
          ctx = $urandom_range(NUM_CTX - 1, 0);
          for (int i = 0; i < 32; i++) begin
            u_ray.queue_ray(scene_ray(index, ctx, 1'b1), 0, i == 31);
            index++;
          end
        end
      end
      begin
        // the window opens once every slot and more than the watermark of the store are taken
        while ((live.size() < NUM_SLOTS + LOAD_HWM + 64) && (cycle < 40000)) @(posedge clk);
        read_perf(PERF_AGE_RELEASES, ages_start, window_start);
        read_perf(PERF_INTAKE_STALL, stalls_start, when);
        min_open = live.size();
        repeat (3000) begin
          @(posedge clk);
          if (live.size() < min_open) min_open = live.size();
        end
        read_perf(PERF_AGE_RELEASES, ages_end, window_end);
        read_perf(PERF_INTAKE_STALL, stalls_end, when);
      end
    join
    note($sformatf(
         "load window of %0d cycles: at least %0d rays open (%0d slots, watermark %0d), %0d age releases, %0d intake stall cycles",
         window_end - window_start,
         min_open,
         NUM_SLOTS,
         LOAD_HWM,
         ages_end - ages_start,
         stalls_end - stalls_start
         ));
    if (min_open < NUM_SLOTS + LOAD_HWM)
      fail("fewer rays open than the slots and the store watermark during the window");
    if (stalls_end == stalls_start) fail("the intake never stalled during the window");
    wait_sent();
    full_finish("full_age_load");
  endtask

  // Abort of a context with many open lists while another context's list reaches its age limit;
  // the abort is swept over the cycles around the deadline. The list's release is read from PERF_11
  // (age releases), polled over APB, and its first ray's intake starts the count, so the measured
  // overshoot is an upper bound of the real one.
  task automatic full_abort_age();
    ray_t list_rays[$];
    ray_t probe;
    logic bin_used[int];
    logic [31:0] base;
    logic [31:0] value;
    logic [31:0] status;
    logic [TAG_W-1:0] tag;
    longint when;
    longint done;
    longint accept;
    longint deadline;
    longint overshoot;
    longint worst;
    int probe_age;
    int bin;
    if (!$value$plusargs("probe_age=%d", probe_age)) probe_age = 100;
    full_start("scene");
    u_mem.latency_min = 20;
    u_mem.latency_max = 40;
    u_sink.hit_ready_percent = 100;

    // context 1 owns bins 0 to 31 with no age release, context 0 bins 32 to 47 with a short limit
    set_shadow(1, CREG_BIN_RANGE, 32'h500);
    set_shadow(1, CREG_AGE_LIMIT, 32'hffff);
    set_shadow(0, CREG_BIN_RANGE, 32'h420);
    set_shadow(0, CREG_AGE_LIMIT, 32'(probe_age));
    set_shadow(2, CREG_BIN_RANGE, 32'h330);
    set_shadow(3, CREG_BIN_RANGE, 32'h338);
    for (int c = 0; c < NUM_CTX; c++) commit_now(c, done);

    // one ray in each bin of context 1 that the scene reaches
    for (int i = 0; i < scene.rays.size(); i++) begin
      ray_t ray;
      ray = scene_ray(i, 1, 1'b1);
      if (!ray_is_valid(ray)) continue;
      bin = int'(ray_bin(ray, cfg_hist[1][cur_seq[1]], BUILD));
      if (bin_used.exists(bin)) continue;
      bin_used[bin] = 1'b1;
      list_rays.push_back(ray);
    end
    probe = scene_ray(0, 0, 1'b1);
    note($sformatf("context 1 opens %0d lists, context 0 has an age limit of %0d cycles",
                   list_rays.size(), probe_age));
    if (list_rays.size() < 8) fail("too few lists for context 1");

    worst = -NEVER;
    for (int offset = -6; offset <= 6; offset++) begin
      foreach (list_rays[i]) u_ray.queue_ordered(list_rays[i]);
      wait_sent();
      read_perf(PERF_AGE_RELEASES, base, when);
      u_ray.queue_ordered(probe);
      tag = u_ray.ordered[$].ray.tag;
      while (!live.exists(tag)) @(posedge clk);
      accept = live[tag].accept_cycle;
      deadline = accept + longint'(probe_age);

      // the APB write completes three cycles after it starts, and the abort acts one cycle later
      while (cycle < deadline + offset - 4) @(posedge clk);
      u_apb.write_timed(creg(1, CREG_CMD), 32'h1 << CMD_ABORT, done);
      abort_from[1].push_back(done);
      abort_to[1].push_back(NEVER);
      do read_perf(PERF_AGE_RELEASES, value, when); while ((value == base) && (when < deadline + 400));
      overshoot = when - deadline;
      note($sformatf(
           "abort of context 1 acts %0d cycles from the deadline: age release seen %0d cycles after it",
           done + 1 - deadline,
           overshoot
           ));
      if (value == base) fail("no age release of the list of context 0");
      else if (overshoot > AGE_SLACK) begin
        fail($sformatf(
             "list of context 0 released %0d cycles after its age limit with context 1 aborted",
             overshoot
             ));
      end
      if (overshoot > worst) worst = overshoot;
      do read_reg(creg(1, CREG_STATUS), status); while (status[STATUS_ABORT_BUSY]);
      abort_to[1][abort_to[1].size()-1] = u_apb.done_cycle;
      drain("full_abort_age round");
    end
    note($sformatf(
         "abort against age: worst release %0d cycles after the age limit (limit %0d + %0d)",
         worst,
         probe_age,
         AGE_SLACK
         ));
    full_finish("full_abort_age");
    if (status_count[ST_ABORTED] == 0) fail("no ray returned ABORTED");
  endtask

  // Commits in the full build: one context commits while every context sends rays back to back,
  // and a commit lands while a packet of the context issues into the slots
  task automatic full_commit();
    logic [31:0] status;
    longint done;
    longint stalls;
    longint worst_stalls;
    longint worst_first;
    longint first_new;
    longint accept16;
    int ctx;
    int index;
    ray_t ray;
    logic [TAG_W-1:0] tag;
    int offsets[$];
    full_start("scene");
    random_backpressure();
    u_sink.hit_ready_percent = 100;
    worst_first = 0;
    worst_stalls = 0;
    index = 0;

    // one commit per context, twice, with rays of every context back to back
    for (int round = 0; round < 2 * NUM_CTX; round++) begin
      ctx = round % NUM_CTX;
      wait_bank_idle(ctx);
      set_shadow(ctx, CREG_GRID, 32'h111 * (2 + round % 3));
      set_shadow(ctx, CREG_BIN_RANGE, {21'b0, 3'd3, 8'(16 * ctx + 8 * (round % 2))});
      set_shadow(ctx, CREG_AGE_LIMIT, 32'h200 + 32'h40 * round);
      for (int i = 0; i < 64; i++) begin
        u_ray.queue_ordered(scene_ray(index, (i % 2 == 0) ? ctx : (i / 2) % NUM_CTX, 1'b1));
        index++;
      end
      repeat (12) @(posedge clk);
      stalls = 0;
      fork
        commit_now(ctx, done);
        begin
          repeat (40) begin
            @(posedge clk);
            if (ray_valid && !ray_ready) stalls++;
          end
        end
      join
      wait_sent();
      first_new = first_of_seq.exists(ctx * 65536 + cur_seq[ctx]) ?
          first_of_seq[ctx*65536+cur_seq[ctx]] : NEVER;
      note($sformatf(
           "commit of context %0d at cycle %0d: %0d intake stall cycles around it, first new-epoch ray %0d cycles after the write",
           ctx,
           done,
           stalls,
           first_new - done
           ));
      if (stalls != 0)
        fail($sformatf("commit of context %0d cost %0d intake stall cycles", ctx, stalls));
      if (first_new - done > COMMIT_FIRST_RAY_LIMIT) begin
        fail($sformatf(
             "context %0d took its first new-epoch ray %0d cycles after the commit",
             ctx,
             first_new - done
             ));
      end
      if (first_new - done > worst_first) worst_first = first_new - done;
      if (stalls > worst_stalls) worst_stalls = stalls;
      check_epoch_regs(ctx);
    end
    note($sformatf(
         "commit targets: at most %0d intake stall cycles (target 0), first new-epoch ray at most %0d cycles after the write (limit %0d)",
         worst_stalls,
         worst_first,
         COMMIT_FIRST_RAY_LIMIT
         ));
    drain("full_commit back to back");

    // a commit while a packet of context 2 issues: sixteen rays in one bypassed bin make a
    // threshold packet, and the commit moves the root to one that always fails, so a ray of the
    // packet that read the new bank would end with FAULT
    u_mem.add_error_rule(BAD_ROOT, BAD_ROOT + 63, 1'b0, AXI_DECERR, -1);
    set_shadow(2, CREG_RELEASE, 32'h3);
    set_shadow(2, CREG_AGE_LIMIT, 32'h100);
    offsets = '{0, 2, 4, 7, 11};
    foreach (offsets[k]) begin
      wait_bank_idle(2);
      set_root(2, scene.tlas_root);
      commit_now(2, done);
      wait_bank_idle(2);
      set_root(2, BAD_ROOT);
      for (int i = 0; i < 16; i++) begin
        u_ray.queue_ordered(scene_ray(index, 2));
        index++;
      end
      tag = u_ray.ordered[$].ray.tag;
      while (!live.exists(tag)) @(posedge clk);
      accept16 = live[tag].accept_cycle;
      repeat (offsets[k]) @(posedge clk);
      u_apb.write_timed(creg(2, CREG_CMD), 32'h1 << CMD_COMMIT, done);
      commit_fired(2, done + 1);
      bank_faults[2*65536+cur_seq[2]] = 1'b1;
      note($sformatf("commit of context %0d %0d cycles after the last ray of its packet",
                     2, done - accept16));
      for (int i = 0; i < 4; i++) begin
        u_ray.queue_ordered(scene_ray(index, 2, 1'b1));
        index++;
      end
      wait_sent();
      drain("full_commit mid-issue");
    end
    wait_bank_idle(2);
    set_root(2, scene.tlas_root);
    commit_now(2, done);
    u_mem.clear_error_rules();

    // a second commit waits while results of the older epoch are held, and refuses shadow writes
    u_sink.hit_ready_percent = 0;
    wait_bank_idle(1);
    for (int i = 0; i < 8; i++) begin
      u_ray.queue_ordered(scene_ray(index, 1));
      index++;
    end
    wait_sent();
    commit_now(1, done);
    u_ray.hold[1] = 1'b1;
    u_apb.write(creg(1, CREG_CMD), 32'h1 << CMD_COMMIT);
    read_reg(creg(1, CREG_STATUS), status);
    if (!status[STATUS_COMMIT_PENDING]) fail("second commit fired with old-epoch rays in flight");
    u_apb.write_expect_error(creg(1, CREG_AGE_LIMIT), 32'h123);
    u_sink.hit_ready_percent = 100;
    do begin
      repeat (20) @(posedge clk);
      read_reg(creg(1, CREG_STATUS), status);
    end while (status[STATUS_COMMIT_PENDING]);
    commit_fired(1, u_apb.done_cycle);
    u_ray.hold[1] = 1'b0;
    check_epoch_regs(1);
    drain("full_commit second commit");
    full_finish("full_commit");
  endtask

  // Per-context cache lines: context 1 traverses a tree that fits in the cache while context 0,
  // on a tree of its own, commits. Context 1 fetches none of its lines again and its rays never
  // wait at the intake; context 0 fetches its tree again after each commit.
  task automatic full_cache_ctx();
    longint fetched_before[2];
    longint warm[2];
    longint stalls_before;
    longint done;
    reset_block();
    wait_init();
    check_reset_regs();
    load_scene("scene");
    foreach (SMALL_ROOT[t]) begin
      void'(deep_tree(SMALL_ROOT[t], SMALL_LEVELS));
      u_mem.watch_low[t]  = SMALL_ROOT[t];
      u_mem.watch_high[t] = SMALL_ROOT[t] + addr_t'(SMALL_LINES * LINE_BYTES - 1);
    end
    full_setup();
    set_root(1, SMALL_ROOT[0]);
    set_root(0, SMALL_ROOT[1]);
    commit_now(0, done);
    commit_now(1, done);
    random_backpressure();
    u_sink.hit_ready_percent = 100;

    // warm the cache with both trees
    queue_deep(64, 4'b0011);
    wait_sent();
    drain("full_cache_ctx warm");
    warm = u_mem.watch_reads;
    note($sformatf("warm-up fetched %0d lines of the tree of context 1 and %0d of context 0 (%0d lines each)",
                   warm[0], warm[1], SMALL_LINES));
    fetched_before = u_mem.watch_reads;
    stalls_before = stall_by_ctx[1];

    // context 1 sends rays back to back while context 0 commits twice
    queue_deep(200, 4'b0010);
    for (int commit = 0; commit < 2; commit++) begin
      repeat (200) @(posedge clk);
      wait_bank_idle(0);
      commit_now(0, done);
      note($sformatf("commit of context 0 at cycle %0d", done));
      queue_deep(24, 4'b0001);
    end
    wait_sent();
    drain("full_cache_ctx commits");
    note($sformatf(
         "while context 0 committed twice: %0d line fetches for the tree of context 1, %0d for context 0, %0d intake stall cycles on rays of context 1",
         u_mem.watch_reads[0] - fetched_before[0],
         u_mem.watch_reads[1] - fetched_before[1],
         stall_by_ctx[1] - stalls_before
         ));
    if (u_mem.watch_reads[0] != fetched_before[0])
      fail("context 1 fetched its lines again after a commit of context 0");
    if (u_mem.watch_reads[1] == fetched_before[1])
      fail("context 0 fetched none of its lines after its own commits");
    if (stall_by_ctx[1] != stalls_before) fail("rays of context 1 stalled at the intake");
    full_finish("full_cache_ctx");
  endtask

  // Abort of a context whose rays wait for verdicts while the other contexts keep the leaf tester
  // busy: each waiting ray returns ABORTED within the bound, and the late verdicts are discarded
  task automatic full_abort_verdict();
    longint done;
    logic [31:0] status;
    int bound;
    int waiting;
    int late;
    if (!$value$plusargs("abort_bound=%d", bound)) bound = ABORT_VERDICT_BOUND;
    full_start("scene");
    random_backpressure();
    u_sink.hit_ready_percent = 100;
    u_sink.cand_ready_percent = 100;
    u_sink.verdict_delay_min = 1;
    u_sink.verdict_delay_max = 4;
    u_sink.hold_verdicts = 4'b0010;
    abort_latency_max = 0;
    abort_watched = 0;

    // rays of every context, a quarter of the scene on context 1 alone so that its rays wait whatever
    // the draw of warp contexts; those of context 1 stop at their first candidate
    queue_scene(0, scene.rays.size() / 4 - 1, 0, 4'b0010);
    queue_scene(scene.rays.size() / 4, scene.rays.size() / 2 - 1);
    wait_sent();
    fork
      queue_scene(scene.rays.size() / 2, -1, 0, 4'b1101);
    join_none
    waiting = 0;
    for (int wait_cycles = 0; (wait_cycles < 20000) && (waiting < 12); wait_cycles += 50) begin
      repeat (50) @(posedge clk);
      waiting = 0;
      foreach (cand_cycle[tag]) if (live.exists(tag) && (live[tag].ray.ctx == 2'd1)) waiting++;
    end
    if (waiting == 0) fail("no ray of context 1 waits for a verdict");

    // abort; every ray of context 1 that waits for its verdict is timed to its result
    u_apb.write_timed(creg(1, CREG_CMD), 32'h1 << CMD_ABORT, done);
    abort_from[1].push_back(done);
    abort_to[1].push_back(NEVER);
    foreach (cand_cycle[tag]) if (live.exists(tag) && (live[tag].ray.ctx == 2'd1)) abort_watch[tag] = done;
    note($sformatf("abort of context 1 at cycle %0d with %0d rays waiting for verdicts", done,
                   abort_watch.size()));
    do read_reg(creg(1, CREG_STATUS), status); while (status[STATUS_ABORT_BUSY]);
    abort_to[1][abort_to[1].size()-1] = u_apb.done_cycle;
    wait fork;
    wait_sent();
    drain("full_abort_verdict traffic");
    note($sformatf(
         "%0d rays waiting for verdicts returned ABORTED at most %0d cycles after the abort (bound %0d, %s)",
         abort_watched,
         abort_latency_max,
         bound,
         $test$plusargs("abort_bound") ? "from +abort_bound" : "testbench default"
         ));
    if (abort_watch.size() != 0) fail($sformatf("%0d waiting rays without a result", abort_watch.size()));
    if (abort_latency_max > bound) begin
      fail($sformatf("a ray waiting for a verdict returned %0d cycles after the abort", abort_latency_max));
    end

    // the late verdicts come back with no ray in the block, then new rays of every context
    late = 0;
    foreach (u_sink.verdicts[i]) if (u_sink.verdicts[i].ctx == 2'd1) late++;
    u_sink.hold_verdicts = '0;
    while (u_sink.verdicts.size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    note($sformatf("%0d late verdicts of context 1 sent after the abort", late));
    if (late == 0) fail("no late verdict to discard");
    queue_scene(0, scene.rays.size() / 2 - 1);
    wait_sent();
    full_finish("full_abort_verdict");
  endtask

  // ---------------------------------------------------------------------------
  // Verdict waits and runs of results at the ports
  // ---------------------------------------------------------------------------

  // The specification's bound on the cycles with verdict_ready low while a verdict waits
  localparam int VERDICT_WAIT_BOUND = 41;
  localparam int LOAD_RUN_START = 2;
  localparam int LOAD_BURSTS = 4;
  localparam int LOAD_BURST_RAYS = 240;
  localparam int OWED_PER_BURST = 4;
  localparam int LOAD_PORT_HOLD = 600;

  longint verdict_wait;
  longint verdict_wait_max;
  longint verdict_wait_owed_max;
  longint verdicts_timed;
  longint result_run;
  longint result_run_max;
  int owed_ctx = -1;
  int owed_in_run;
  int owed_taken;
  logic traffic_stop = 1'b0;
  int traffic_running = 0;

  // Count the cycles a presented verdict waits, and the cycles in a row with a result taken
  always @(posedge clk) begin
    hit_t taken;
    taken = hit_t'(hit_data);
    if (!rst_n) begin
      verdict_wait = 0;
      result_run = 0;
    end else begin
      if (verdict_valid && verdict_ready) begin
        if (verdict_wait > verdict_wait_max) verdict_wait_max = verdict_wait;
        verdicts_timed++;
        if ((owed_ctx >= 0) && (int'(u_sink.verdict_ctx) == owed_ctx)) begin
          owed_taken++;
          if (verdict_wait > verdict_wait_owed_max) verdict_wait_owed_max = verdict_wait;
          if (result_run >= LOAD_RUN_START) owed_in_run++;
        end
        verdict_wait = 0;
      end else if (verdict_valid) begin
        verdict_wait++;
      end else begin
        verdict_wait = 0;
      end
      if (hit_valid && hit_ready && (taken.status != ST_INVALID)) result_run++;
      else result_run = 0;
      if (result_run > result_run_max) result_run_max = result_run;
    end
  end

  function automatic void clear_port_timing();
    verdict_wait_max = 0;
    verdict_wait_owed_max = 0;
    verdicts_timed = 0;
    result_run_max = 0;
    owed_in_run = 0;
    owed_taken = 0;
  endfunction

  // A ray that starts outside the scene box and points away from it, so that it misses every
  // child of the root and ends after one box step
  function automatic ray_t outside_ray(int ctx);
    ray_t ray;
    real low[3];
    real extent[3];
    low = '{sf_to_real(scene.scene_min.x), sf_to_real(scene.scene_min.y),
            sf_to_real(scene.scene_min.z)};
    extent = '{1.0 / sf_to_real(scene.rcp_extent.x), 1.0 / sf_to_real(scene.rcp_extent.y),
               1.0 / sf_to_real(scene.rcp_extent.z)};
    ray = '0;
    ray.org = vec_make(fp_bits(low[0] - extent[0] * (0.5 + u_ray.uniform())),
                       fp_bits(low[1] - extent[1] * (0.5 + u_ray.uniform())),
                       fp_bits(low[2] - extent[2] * (0.5 + u_ray.uniform())));
    ray.dir = vec_make(fp_bits(-1.0), fp_bits(-0.5 - 0.5 * u_ray.uniform()),
                       fp_bits(-0.25 - 0.5 * u_ray.uniform()));
    ray.tmin = FP_POS_ZERO;
    ray.tmax = fp_bits(1000.0);
    ray.mask = 8'hff;
    ray.ctx = CTX_W'(ctx);
    return ray;
  endfunction

  // Scene rays on the contexts of mask, in warps of 32, until traffic_stop is set
  task automatic scene_traffic(logic [NUM_CTX-1:0] mask, int backlog = 64);
    int first;
    int queued_now;
    traffic_running++;
    while (!traffic_stop) begin
      queued_now = 0;
      foreach (mask[c]) if (mask[c]) queued_now += u_ray.queued(c);
      if (queued_now < backlog) begin
        first = $urandom_range(scene.rays.size() - 32, 0);
        queue_scene(first, first + 31, 0, mask);
      end else begin
        @(posedge clk);
      end
    end
    traffic_running--;
  endtask

  task automatic wait_result_run(int length, int limit, output logic seen);
    longint start;
    start = cycle;
    while ((result_run < length) && (cycle - start < limit)) @(posedge clk);
    seen = (result_run >= length);
  endtask

  // Abort of a context whose rays wait for verdicts while the other contexts keep a result taken
  // in every cycle. Contexts 0 and 2 keep the triangle tester and the verdict port busy, and
  // context 3 sends bursts of rays that miss the scene after one box step. Before each burst the
  // hit port takes nothing for a while, so that ended rays gather; then it is always ready and
  // takes a result in every cycle while they leave. The abort, and later the owed verdicts of the
  // aborted rays, come inside such runs of results.
  task automatic full_abort_load();
    longint done;
    logic [31:0] status;
    logic seen;
    int waiting;
    int verdict_bound;
    int abort_bound;
    int runs_missed;
    int late;
    if (!$value$plusargs("verdict_bound=%d", verdict_bound)) verdict_bound = VERDICT_WAIT_BOUND;
    if (!$value$plusargs("abort_bound=%d", abort_bound)) abort_bound = ABORT_VERDICT_BOUND;
    full_start("scene");
    u_mem.latency_min = 150;
    u_mem.latency_max = 200;
    fast_readies();
    u_sink.hit_ready_percent = 100;
    u_sink.cand_ready_percent = 100;
    u_sink.verdict_delay_min = 1;
    u_sink.verdict_delay_max = 4;
    u_sink.hold_verdicts = 4'b0010;
    abort_latency_max = 0;
    abort_watched = 0;
    runs_missed = 0;

    // context 3 in bypass with threshold packets and room for whole bursts
    set_shadow(3, CREG_RELEASE, 32'h3);
    commit_now(3, done);
    u_apb.write(creg(3, CREG_QUOTA), 32'd256);

    // scene traffic on contexts 0 and 2, and rays of context 1 that stop at their first candidate
    traffic_stop = 1'b0;
    fork
      scene_traffic(4'b0101);
    join_none
    queue_scene(0, scene.rays.size() / 4 - 1, 0, 4'b0010);
    waiting = 0;
    for (int wait_cycles = 0; (wait_cycles < 30000) && (waiting < 24); wait_cycles += 50) begin
      repeat (50) @(posedge clk);
      waiting = 0;
      foreach (cand_cycle[tag]) if (live.exists(tag) && (live[tag].ray.ctx == 2'd1)) waiting++;
    end
    note($sformatf("%0d rays of context 1 wait for verdicts", waiting));
    if (waiting == 0) fail("no ray of context 1 waits for a verdict");
    clear_port_timing();
    owed_ctx = 1;

    for (int burst = 0; burst < LOAD_BURSTS; burst++) begin
      for (int i = 0; i < LOAD_BURST_RAYS; i++) u_ray.queue_ordered(outside_ray(3));
      u_sink.hit_ready_percent = 0;
      repeat (LOAD_PORT_HOLD) @(posedge clk);
      u_sink.hit_ready_percent = 100;
      wait_result_run(LOAD_RUN_START, 3000, seen);
      if (!seen) runs_missed++;

      // abort in the first run of results, then let owed verdicts go in the later ones
      if (burst == 0) begin
        u_apb.write_timed(creg(1, CREG_CMD), 32'h1 << CMD_ABORT, done);
        abort_from[1].push_back(done);
        abort_to[1].push_back(NEVER);
        foreach (cand_cycle[tag]) begin
          if (live.exists(tag) && (live[tag].ray.ctx == 2'd1)) abort_watch[tag] = done;
        end
        note($sformatf(
             "burst %0d: abort of context 1 at cycle %0d with %0d rays waiting for verdicts, %0d results in a row before it",
             burst,
             done,
             abort_watch.size(),
             result_run
             ));
      end else begin
        u_sink.hold_release[1] += OWED_PER_BURST;
        note($sformatf(
             "burst %0d: %0d owed verdicts of context 1 let go at cycle %0d, %0d results in a row before it",
             burst,
             OWED_PER_BURST,
             cycle,
             result_run
             ));
      end
      while (result_run != 0) @(posedge clk);
      note($sformatf("burst %0d: run of results ended at cycle %0d", burst, cycle));
      while (u_ray.ordered.size() != 0) @(posedge clk);
      repeat (400) @(posedge clk);
    end

    do read_reg(creg(1, CREG_STATUS), status); while (status[STATUS_ABORT_BUSY]);
    abort_to[1][abort_to[1].size()-1] = u_apb.done_cycle;
    traffic_stop = 1'b1;
    while (traffic_running != 0) @(posedge clk);
    wait_sent();
    drain("full_abort_load traffic");

    // the rest of the owed verdicts, then new rays of every context
    late = 0;
    foreach (u_sink.verdicts[i]) if (u_sink.verdicts[i].ctx == 2'd1) late++;
    u_sink.hold_verdicts = '0;
    while (u_sink.verdicts.size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    note($sformatf("%0d owed verdicts of context 1 sent with the block idle", late));
    queue_scene(0, 127);
    wait_sent();
    full_finish("full_abort_load");

    note($sformatf(
         "longest run of results taken in consecutive cycles %0d, %0d of %0d owed verdicts taken with results taken in the %0d cycles before",
         result_run_max,
         owed_in_run,
         owed_taken,
         LOAD_RUN_START
         ));
    note($sformatf(
         "worst verdict wait %0d cycles over %0d verdicts, %0d for an owed verdict (bound %0d)",
         verdict_wait_max,
         verdicts_timed,
         verdict_wait_owed_max,
         verdict_bound
         ));
    note($sformatf(
         "%0d rays waiting for verdicts returned ABORTED at most %0d cycles after the abort (bound %0d)",
         abort_watched,
         abort_latency_max,
         abort_bound
         ));
    if (runs_missed != 0) fail($sformatf("%0d bursts without a run of results", runs_missed));
    if (owed_in_run == 0) fail("no owed verdict was taken inside a run of results");
    if (verdict_wait_max > verdict_bound) begin
      fail($sformatf("a verdict waited %0d cycles at the port", verdict_wait_max));
    end
    if (abort_watch.size() != 0) fail($sformatf("%0d waiting rays without a result", abort_watch.size()));
    if (abort_latency_max > abort_bound) begin
      fail($sformatf("a ray waiting for a verdict returned %0d cycles after the abort",
                     abort_latency_max));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Deep tree beside scene traffic
  // ---------------------------------------------------------------------------

  localparam addr_t SPINE_ROOT = 40'h54_0000_0000;
  localparam int SPINE_LEVELS = 16;
  localparam int SPINE_RAYS = 64;
  localparam int SPINE_STRIDE = 32'h400;
  localparam int SPINE_REFILL_ERRORS = 6;
  localparam int STACK_ENTRIES = 8;
  localparam int STACK_GROUP = 4;

  // Memory time L of the scheduler's bounds: from the first cycle a burst's address is offered to its
  // last read beat or its write response, ready gaps included
  longint mem_offer_ar = -1;
  longint mem_offer_aw = -1;
  longint mem_ar_start[logic [AXI_ID_W-1:0]][$];
  longint mem_aw_start[logic [AXI_ID_W-1:0]][$];
  longint mem_time_max;

  always @(posedge clk) begin
    longint start;
    if (!rst_n) begin
      mem_offer_ar = -1;
      mem_offer_aw = -1;
      mem_ar_start.delete();
      mem_aw_start.delete();
    end else begin
      if (m_axi_arvalid && (mem_offer_ar < 0)) mem_offer_ar = cycle;
      if (m_axi_arvalid && m_axi_arready) begin
        mem_ar_start[m_axi_arid].push_back(mem_offer_ar);
        mem_offer_ar = -1;
      end
      if (m_axi_awvalid && (mem_offer_aw < 0)) mem_offer_aw = cycle;
      if (m_axi_awvalid && m_axi_awready) begin
        mem_aw_start[m_axi_awid].push_back(mem_offer_aw);
        mem_offer_aw = -1;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && mem_ar_start.exists(m_axi_rid) &&
          (mem_ar_start[m_axi_rid].size() != 0)) begin
        start = mem_ar_start[m_axi_rid].pop_front();
        if (cycle - start > mem_time_max) mem_time_max = cycle - start;
      end
      if (m_axi_bvalid && m_axi_bready && mem_aw_start.exists(m_axi_bid) &&
          (mem_aw_start[m_axi_bid].size() != 0)) begin
        start = mem_aw_start[m_axi_bid].pop_front();
        if (cycle - start > mem_time_max) mem_time_max = cycle - start;
      end
    end
  end

  // Spills of a ray that pushes the given entries one by one on the 8-entry stack
  function automatic int stack_spills(int pushes);
    int depth;
    int spills;
    depth  = 0;
    spills = 0;
    for (int i = 0; i < pushes; i++) begin
      if (depth == STACK_ENTRIES) begin
        depth -= STACK_GROUP;
        spills++;
      end
      depth++;
    end
    return spills;
  endfunction

  // Return bound of a ray at the ports from the traversal section of the interface specification,
  // for S lookups, B box results, E leaf results, F spills and R refills. The cache's time per lookup
  // is no specified bound: the allowance 3 x 256 + 2 L + 100 rests on the node cache's issue order,
  // with every line resident after its first read. The wait for quota and slots is allowed 16 cycles
  // for every packet of the context ahead of the ray.
  function automatic longint ray_return_bound(int age_limit, int packets, int lookups, int boxes,
                                              int leaves, int spills, int refills,
                                              longint memory_time);
    longint cache_time;
    cache_time = 3 * NUM_SLOTS + 2 * memory_time + 100;
    return longint'(age_limit) + AGE_SLACK + 16 * longint'(packets) +
        longint'(lookups) * (1025 + cache_time) + 4 * longint'(boxes) + 280 * longint'(leaves) +
        longint'(spills) * (16 * (memory_time + 14) + 4) +
        longint'(refills) * (17 * (memory_time + 42) + 280);
  endfunction

  // A spine of box nodes: child 0 of every node is the next node, the other three are triangle
  // leaves, and every box is the same. A ray takes child 0 first and pushes three entries at every
  // level, so its stack spills and refills many times.
  function automatic int spine_tree(addr_t root = SPINE_ROOT, int levels = SPINE_LEVELS);
    box_node_t node;
    tri_rec_t record;
    line_ptr_t first;
    line_ptr_t tri_first;
    int tris;
    first = line_ptr_t'(root >> LINE_OFFSET_W);
    tri_first = first + line_ptr_t'(levels);
    tris = 0;
    for (int level = 0; level < levels; level++) begin
      node = '0;
      for (int c = 0; c < CHILDREN; c++) begin
        node.planes[c].lo_x = 8'd0;
        node.planes[c].hi_x = 8'd8;
        node.planes[c].lo_y = 8'd0;
        node.planes[c].hi_y = 8'd8;
        node.planes[c].lo_z = 8'd0;
        node.planes[c].hi_z = 8'd8;
        node.child[c].count_m1 = '0;
        if ((c == 0) && (level < levels - 1)) begin
          node.child[c].ptr  = first + line_ptr_t'(level + 1);
          node.child[c].kind = CHILD_BOX;
        end else begin
          node.child[c].ptr  = tri_first + line_ptr_t'(tris);
          node.child[c].kind = CHILD_TRI;
          tris++;
        end
      end
      scene.mem.write_line({first + line_ptr_t'(level), 6'b0}, line_t'(node));
    end

    // one opaque triangle a leaf, each in its own tilted plane across the boxes
    for (int i = 0; i < tris; i++) begin
      record = '0;
      record.v0 = vec_make(fp_bits(-1.0), fp_bits(-1.0), fp_bits(1.0 + 0.025 * i));
      record.v1 = vec_make(fp_bits(17.0), fp_bits(-1.0), fp_bits(1.0 + 0.025 * i));
      record.v2 = vec_make(fp_bits(-1.0), fp_bits(17.0), fp_bits(1.5 + 0.025 * i));
      record.prim_id = 32'(tris - 1 - i);
      record.flags = 8'h01;
      scene.mem.write_line({tri_first + line_ptr_t'(i), 6'b0}, line_t'(record));
    end
    return tris;
  endfunction

  // Context 3 traverses the spine while contexts 0 to 2 send the team scene; on some seeds refills
  // answer SLVERR. Every spine ray must return within the scheduler's progress bound.
  task automatic full_deep_load();
    logic [31:0] spills[2];
    logic [31:0] refills[2];
    logic [TAG_W-1:0] tags[$];
    logic refill_errors;
    longint when;
    longint done;
    longint worst;
    longint started;
    longint bound;
    int spine_spills;
    int faults;
    int refill_faults;
    int tris;
    int scene_open;
    longint scene_done;
    full_start("scene");
    tris = spine_tree();
    note($sformatf("spine of %0d levels over %0d triangles at %h", SPINE_LEVELS, tris, SPINE_ROOT));
    u_apb.write(REG_SPILL_STRIDE, SPINE_STRIDE);
    set_root(3, SPINE_ROOT);
    commit_now(3, done);
    random_backpressure();
    u_sink.hit_ready_percent = 100;

    // refills fail on some seeds; only refills read the spill area
    refill_errors = ($urandom_range(1, 0) == 1);
    if (refill_errors) begin
      fault_allowed = 1'b1;
      u_mem.add_error_rule(SPILL_AREA, SPILL_AREA + addr_t'(NUM_SLOTS * SPINE_STRIDE) - 1, 1'b0,
                           AXI_SLVERR, SPINE_REFILL_ERRORS);
    end
    note($sformatf("refills %s", refill_errors ?
                   $sformatf("answer SLVERR %0d times", SPINE_REFILL_ERRORS) : "never fail"));

    read_perf(PERF_SPILLS, spills[0], when);
    read_perf(PERF_REFILLS, refills[0], when);
    started = cycle;
    for (int i = 0; i < SPINE_RAYS; i++) begin
      ray_t ray;
      ray = '0;
      ray.org = vec_make(fp_bits(0.5 + 7.0 * u_ray.uniform()), fp_bits(0.5 + 7.0 * u_ray.uniform()),
                         fp_bits(-1.0));
      ray.dir = vec_make(fp_bits(0.02 * (u_ray.uniform() - 0.5)),
                         fp_bits(0.02 * (u_ray.uniform() - 0.5)), fp_bits(1.0));
      ray.tmin = FP_POS_ZERO;
      ray.tmax = fp_bits(100.0);
      ray.mask = 8'hff;
      ray.ctx = 2'd3;
      u_ray.queue_ray(ray, 0, (i % 32 == 31) || (i == SPINE_RAYS - 1));
      leave_watch[u_ray.queues[3][$].ray.tag] = -1;
      tags.push_back(u_ray.queues[3][$].ray.tag);
    end
    queue_scene(0, -1, 1, 4'b0111);
    wait_sent();
    do begin
      scene_open = 0;
      foreach (live[tag]) if (live[tag].ray.ctx != 2'd3) scene_open++;
      if (scene_open != 0) @(posedge clk);
    end while (scene_open != 0);
    scene_done = cycle;
    drain("full_deep_load");
    read_perf(PERF_SPILLS, spills[1], when);
    read_perf(PERF_REFILLS, refills[1], when);

    // the bound of a spine ray: 16 box lookups and 49 triangle lookups, three pushes a level
    spine_spills = stack_spills(3 * SPINE_LEVELS);
    bound = ray_return_bound(32'h400, SPINE_RAYS, SPINE_LEVELS + tris, SPINE_LEVELS, tris,
                             spine_spills, spine_spills, mem_time_max);
    if ($value$plusargs("deep_bound=%d", bound)) note("bound from +deep_bound");
    note($sformatf(
         "bound of a spine ray %0d cycles: %0d lookups, %0d box and %0d triangle results, %0d spills and %0d refills, memory time L %0d cycles",
         bound,
         SPINE_LEVELS + tris,
         SPINE_LEVELS,
         tris,
         spine_spills,
         spine_spills,
         mem_time_max
         ));

    // return times of the spine rays, and a FAULT for every refill that failed
    worst = 0;
    faults = 0;
    foreach (tags[i]) begin
      if (!ray_left(tags[i]) || !leave_accept.exists(tags[i])) begin
        fail($sformatf("spine ray tag %h has no result", tags[i]));
      end else if (leave_watch[tags[i]] - leave_accept[tags[i]] > worst) begin
        worst = leave_watch[tags[i]] - leave_accept[tags[i]];
      end
    end
    refill_faults = 0;
    foreach (u_mem.injected[i]) begin
      if (!u_mem.injected[i].on_write && (u_mem.injected[i].addr >= SPILL_AREA) &&
          (u_mem.injected[i].addr < SPILL_AREA + addr_t'(NUM_SLOTS * SPINE_STRIDE))) begin
        refill_faults++;
      end
    end
    u_mem.clear_error_rules();
    note($sformatf(
         "%0d spine rays: %0d stack spills and %0d refills, %0d refills answered SLVERR, %0d FAULT results",
         SPINE_RAYS,
         spills[1] - spills[0],
         refills[1] - refills[0],
         refill_faults,
         status_count[ST_FAULT]
         ));
    note($sformatf(
         "spine rays returned at most %0d cycles after their intake (bound %0d); the last scene ray returned %0d cycles and the last spine ray %0d cycles after the first was queued",
         worst,
         bound,
         scene_done - started,
         cycle - started
         ));
    if (status_count[ST_FAULT] != refill_faults) begin
      fail($sformatf("%0d refills failed, %0d rays returned FAULT", refill_faults,
                     status_count[ST_FAULT]));
    end
    if (refill_errors && (refill_faults == 0)) fail("no refill answered SLVERR");
    if (worst > bound) fail($sformatf("a spine ray returned %0d cycles after its intake", worst));
    // a ray spills on the way down and refills on the way up, and a failed refill ends it
    if ((spills[1] - spills[0] < SPINE_RAYS * spine_spills) ||
        (refills[1] - refills[0] < SPINE_RAYS * spine_spills - refill_faults * (spine_spills - 1))) begin
      fail("fewer spills or refills than the spine rays make");
    end
    full_finish("full_deep_load");
  endtask

  task automatic run_full_test(string name);
    case (name)
      "full_scene": full_scene();
      "full_edges": full_edges();
      "full_zero_dirs": full_zero_dirs();
      "full_verdicts": full_verdicts();
      "full_abort": full_abort();
      "full_errors": full_errors();
      "full_spill": full_spill();
      "full_spill_late": full_spill_late();
      "full_rewrite": full_rewrite();
      "full_reset": full_reset();
      "full_age_load": full_age_load();
      "full_abort_age": full_abort_age();
      "full_commit": full_commit();
      "full_cache_ctx": full_cache_ctx();
      "full_abort_verdict": full_abort_verdict();
      "full_abort_load": full_abort_load();
      "full_flush_intake": full_flush_intake();
      "full_open_lists": full_open_lists();
      "full_reset_access": full_reset_access();
      "full_deep_load": full_deep_load();
      "full_perf_sort": full_perf_sort();
      "full_perf_box": full_perf_box();
      "full_motion": full_motion();
      "full_motion_steps": full_motion_steps();
      "full_motion_reset": full_motion_reset();
      "full_quota_small": full_quota_small();
      "full_port_stall": full_port_stall();
      default: run_qtri_test(name);
    endcase
  endtask
