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
  localparam int VERDICT_AFTER_INIT = 4;

  // Float64 brute force of the scene generator, one line per ray
  typedef struct {
    logic hit;
    int   kind;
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
      entry.hit  = (hit != 0);
      entry.kind = kind;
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
  endtask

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
                             logic [NUM_CTX-1:0] mask = '1, int only_kind = -1);
    ray_t warp[$];
    ray_t ray;
    int   ctx;
    if (last < 0) last = scene.rays.size() - 1;
    for (int i = first; i <= last; i++) begin
      if ((only_kind >= 0) && (i < brute.size()) && (brute[i].kind != only_kind)) continue;
      ray = scene.rays[i];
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
    ray_t ray;
    fp32_t signed_zero[2];
    fp32_t denormal[4];
    real coord[$];
    full_start("scene");
    random_backpressure();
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
    wait_sent();
    full_finish("full_zero_dirs");
  endtask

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

  // A root that always fails, then random line, refill and spill errors
  task automatic full_errors();
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    full_start("scene");
    random_backpressure();
    fault_allowed = 1'b1;

    // context 1 reads its root from an address that answers DECERR
    u_mem.add_error_rule(BAD_ROOT, BAD_ROOT + 63, 1'b0, AXI_DECERR, -1);
    set_root(1, BAD_ROOT);
    begin
      longint done;
      commit_now(1, done);
    end
    queue_scene(0, 300, 0, 4'b0010);
    wait_sent();
    drain("full_errors root");
    read_reg(creg(1, CREG_FAULT_INFO), info);
    read_reg(creg(1, CREG_FAULT_ADDR_LO), addr_lo);
    read_reg(creg(1, CREG_FAULT_ADDR_HI), addr_hi);
    note($sformatf(
         "context 1 with a failing root: FAULT_INFO %h, FAULT_ADDR %h", info, {addr_hi[7:0], addr_lo}
         ));
    if (info[2:0] != FAULT_FILL) fail($sformatf("root fault kind %0d", info[2:0]));
    if (info[4:3] != AXI_DECERR) fail($sformatf("root fault response %0d", info[4:3]));
    if ({addr_hi[7:0], addr_lo} != BAD_ROOT) fail("root fault address differs");
    if (status_count[ST_FAULT] < 300 - status_count[ST_INVALID]) begin
      fail($sformatf("only %0d rays faulted on a failing root", status_count[ST_FAULT]));
    end
    u_apb.write(creg(1, CREG_FAULT_INFO), 32'h0);
    set_root(1, scene.tlas_root);
    begin
      longint done;
      commit_now(1, done);
    end

    // random errors on line reads, refills and spills
    u_mem.read_error_permille  = 8;
    u_mem.write_error_permille = 40;
    queue_scene();
    wait_sent();
    drain("full_errors random");
    u_mem.read_error_permille  = 0;
    u_mem.write_error_permille = 0;

    for (int c = 0; c < NUM_CTX; c++) begin
      read_reg(creg(c, CREG_FAULT_INFO), info);
      note($sformatf("context %0d FAULT_INFO %h", c, info));
    end
    full_finish("full_errors");
    if (status_count[ST_FAULT] == 0) fail("no ray returned FAULT");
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

  // Resets in mid-traffic; every port, the verdict port included, is tried after initialization
  task automatic full_reset(int rounds = 2);
    logic [31:0] data;
    logic slverr;
    longint verdict_taken;
    full_start("scene");
    for (int round = 0; round <= rounds; round++) begin
      random_backpressure();
      queue_scene(0, 400 + 300 * round, 1);
      if (round == rounds) break;
      repeat ($urandom_range(4000, 1000)) @(posedge clk);
      note($sformatf("reset %0d with %0d rays open", round + 1, live.size()));
      u_sink.ready_in_reset = 1'b1;
      u_sink.verdict_in_reset = 1'b1;
      verdict_taken = 0;
      fork
        reset_block(20);
        begin
          repeat (3) @(posedge clk);
          u_ray.queue_coherent_warp(0, 1);
          u_apb.access(1'b0, REG_ID, 32'h0, 4'h0, data, slverr);
        end
        begin
          while (!(rst_n && verdict_valid && verdict_ready)) @(posedge clk);
          verdict_taken = cycle;
        end
      join
      while (!init_done) @(posedge clk);
      while (u_apb.busy) @(posedge clk);
      u_sink.ready_in_reset   = 1'b0;
      u_sink.verdict_in_reset = 1'b0;
      if (u_apb.done_cycle != init_cycle) fail("APB read held through reset completed late");
      if (data != BHR_ID_VALUE) fail("ID read across reset");
      if (first_after_reset != init_cycle) fail("ray held through reset accepted late");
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
      check_reset_regs();
      full_setup();
    end
    wait_sent();
    full_finish("full_reset");
  endtask

  // A tree of identical boxes, four levels of four children over triangle leaves. Every ray visits
  // every node, so its stack spills and refills.
  function automatic int deep_tree();
    box_node_t node;
    tri_rec_t record;
    line_ptr_t next;
    line_ptr_t level_first[DEEP_LEVELS+1];
    int count;
    count = 1;
    next  = line_ptr_t'(DEEP_ROOT >> LINE_OFFSET_W);
    for (int level = 0; level <= DEEP_LEVELS; level++) begin
      level_first[level] = next;
      next += line_ptr_t'(count);
      count *= CHILDREN;
    end
    count = 1;
    for (int level = 0; level < DEEP_LEVELS; level++) begin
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
          node.child[c].kind = (level == DEEP_LEVELS - 1) ? CHILD_TRI : CHILD_BOX;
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
      scene.mem.write_line({level_first[DEEP_LEVELS] + line_ptr_t'(i), 6'b0}, line_t'(record));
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

  // Stack spills and refills on the deep tree, then every refill failing, spill write errors, and
  // no spill area at all
  task automatic full_spill();
    logic [31:0] spills[2];
    logic [31:0] refills[2];
    logic [31:0] info;
    longint when;
    longint faults_before;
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
    if (info[31:16] == 0) fail("refill fault count zero");

    // spill writes fail at a rate
    u_mem.error_id_low = AXI_WID_SPILL_BASE;
    u_mem.error_id_high = AXI_WID_SPILL_BASE + NUM_SPILL_IDS - 1;
    u_mem.write_error_permille = 300;
    queue_deep(32, 4'b1000);
    wait_sent();
    drain("full_spill spill errors");
    u_mem.clear_error_rules();
    read_reg(creg(3, CREG_FAULT_INFO), info);
    note($sformatf("context 3 FAULT_INFO %h after spill errors", info));
    if ((info[31:16] != 0) && (info[2:0] != FAULT_SPILL)) begin
      fail($sformatf("spill fault kind %0d", info[2:0]));
    end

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

  task automatic run_full_test(string name);
    case (name)
      "full_scene": full_scene();
      "full_edges": full_edges();
      "full_zero_dirs": full_zero_dirs();
      "full_verdicts": full_verdicts();
      "full_abort": full_abort();
      "full_errors": full_errors();
      "full_spill": full_spill();
      "full_rewrite": full_rewrite();
      "full_reset": full_reset();
      "full_perf_sort": full_perf_sort();
      "full_perf_box": full_perf_box();
      default: $fatal(1, "no full-build test %s", name);
    endcase
  endtask
