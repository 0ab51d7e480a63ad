// Motion blur tests, included in tb_top

  localparam int MOTION_FIND_LIMIT = 20000;
  localparam int MOTION_HOLD_CYCLES = 400;
  localparam int MOTION_RETURN_MARGIN = 300;
  localparam int MOTION_TARGET_RAYS = 64;

  typedef struct {
    line_ptr_t line0;
    logic [7:0] mask;
    logic [31:0] inst_id;
  } motion_record_t;

  motion_record_t motion_records[$];
  logic second_lines[line_ptr_t];
  line_ptr_t fill_line[NUM_MSHR];
  logic fill_failed[NUM_MSHR];
  logic line_answered[line_ptr_t];
  int line_reads[line_ptr_t];
  longint line_reads_checked;
  longint motion_hits_expected;
  logic [31:0] motion_ids[logic [31:0]];
  int target_rays[$];
  motion_record_t target;

  // Motion records under the TLAS root, world triangles included, BLASes of instances not
  function automatic void find_motion_records(line_ptr_t root);
    line_ptr_t work[$];
    logic seen[line_ptr_t];
    line_ptr_t ptr;
    box_node_t node;
    inst_rec_t rec;
    motion_record_t entry;
    motion_records.delete();
    motion_ids.delete();
    second_lines.delete();
    work.push_back(root);
    while (work.size() != 0) begin
      ptr = work.pop_front();
      if (seen.exists(ptr)) continue;
      seen[ptr] = 1'b1;
      node = box_node_t'(scene.mem.read_ptr(ptr));
      for (int c = 0; c < CHILDREN; c++) begin
        if (node.child[c].kind == CHILD_BOX) work.push_back(node.child[c].ptr);
        if (node.child[c].kind != CHILD_MINST) continue;
        for (int r = 0; r <= int'(node.child[c].count_m1); r++) begin
          entry.line0 = node.child[c].ptr + line_ptr_t'(2 * r);
          rec = inst_rec_t'(scene.mem.read_ptr(entry.line0));
          entry.mask = rec.mask;
          entry.inst_id = rec.inst_id;
          motion_records.push_back(entry);
          motion_ids[rec.inst_id] = 1'b1;
          second_lines[entry.line0+line_ptr_t'(1)] = 1'b1;
        end
      end
    end
  endfunction

  function automatic line_ptr_t scene_root();
    return line_ptr_t'(scene.tlas_root >> LINE_OFFSET_W);
  endfunction

  // Called for every valid ray accepted while line_check is set: the lines it may read, and whether
  // its closest hit lies in a moving instance
  function automatic void note_lines(bhr_model_result model);
    foreach (model.lines[line]) lines_allowed[line] = 1'b1;
    lines_ray_masks |= model.ray.mask;
    if ((model.status == ST_HIT) && motion_ids.exists(model.closest.inst_id)) motion_hits_expected++;
  endfunction

  // Every line read must be one that an accepted ray may read. Line 1 of a motion record is read only
  // after an answer to line 0, so line 0 must have been read without error at least once before.
  always @(posedge clk) begin
    line_ptr_t line;
    int id;
    if (rst_n && line_check && m_axi_rvalid && m_axi_rready && (int'(m_axi_rid) < NUM_MSHR)) begin
      id = int'(m_axi_rid);
      if (m_axi_rresp != AXI_OKAY) fill_failed[id] = 1'b1;
      if (m_axi_rlast && !fill_failed[id]) line_answered[fill_line[id]] = 1'b1;
    end
    if (rst_n && line_check && m_axi_arvalid && m_axi_arready && (int'(m_axi_arid) < NUM_MSHR)) begin
      line = line_ptr_t'(m_axi_araddr >> LINE_OFFSET_W);
      fill_line[m_axi_arid] = line;
      fill_failed[m_axi_arid] = 1'b0;
      line_reads_checked++;
      if (line_reads.exists(line)) line_reads[line]++;
      else line_reads[line] = 1;
      if (!lines_allowed.exists(line)) begin
        fail($sformatf("line %h read, and no accepted ray may read it", m_axi_araddr));
      end
      if (second_lines.exists(line) && !line_answered.exists(line - line_ptr_t'(1))) begin
        fail($sformatf("line 1 of a motion record read at %h before any answer to its line 0",
                       m_axi_araddr));
      end
    end
  end

  task automatic motion_start();
    full_start("scene");
    find_motion_records(scene_root());
    if (motion_records.size() == 0) $fatal(1, "scene %s has no motion records", scene_dir);
    note($sformatf("%0d motion records in the TLAS", motion_records.size()));
    lines_allowed.delete();
    line_reads.delete();
    line_answered.delete();
    lines_ray_masks = '0;
    line_check = 1'b1;
  endtask

  // No ray passes the mask of a hidden record, so its second line is never read. With must_reach set,
  // at least one hidden record must have had its first line read, or the check proves nothing.
  function automatic void check_hidden_records(logic must_reach = 1'b1);
    int hidden;
    int tested;
    line_ptr_t line1;
    hidden = 0;
    tested = 0;
    foreach (motion_records[i]) begin
      if ((motion_records[i].mask & lines_ray_masks) != 0) continue;
      hidden++;
      line1 = motion_records[i].line0 + line_ptr_t'(1);
      if (line_reads.exists(motion_records[i].line0)) tested++;
      if (line_reads.exists(line1)) begin
        fail($sformatf(
             "line 1 of the record of instance %0d read %0d times, but no ray passes its mask %h",
             motion_records[i].inst_id,
             line_reads[line1],
             motion_records[i].mask
             ));
      end
    end
    note($sformatf(
         "%0d records that no ray's mask passes, %0d of them with line 0 read and none with line 1 read",
         hidden,
         tested
         ));
    if (must_reach && (tested == 0)) fail("no record that every ray's mask fails was reached");
    note($sformatf(
         "%0d line reads checked against the lines that the model's rays may read", line_reads_checked
         ));
  endfunction

  // Scene rays again with the driver's times, on random contexts in warps of 32
  task automatic queue_scene_timed(int stride);
    ray_t ray;
    int count;
    int ctx;
    count = 0;
    ctx = 0;
    for (int i = 0; i < scene.rays.size(); i += stride) begin
      while (u_ray.queued() > 256) @(posedge clk);
      if (count % 32 == 0) ctx = $urandom_range(NUM_CTX - 1, 0);
      ray = scene.rays[i];
      ray.ctx = CTX_W'(ctx);
      ray.ray_time = u_ray.draw_time();
      count++;
      u_ray.queue_ray(ray, 0, (count % 32 == 0) || (i + stride >= scene.rays.size()));
    end
  endtask

  // The model against the float64 brute force on every scene ray: both miss, or both hit the same
  // primitive of the same instance. Grazing rays may differ, so a share of 99% must agree, the limit
  // of the model's own scene test.
  function automatic void compare_brute();
    bhr_model_result model;
    int same;
    int moving;
    int moving_same;
    logic agree;
    same = 0;
    moving = 0;
    moving_same = 0;
    foreach (scene.rays[i]) begin
      model = tracer.trace(scene.rays[i], scene_root());
      agree = (model.status == ST_MISS) && !brute[i].hit;
      if ((model.status == ST_HIT) && brute[i].hit) begin
        agree = (model.closest.prim_id == brute[i].prim_id) && (model.closest.inst_id == brute[i].inst_id);
      end
      if (agree) same++;
      if (brute[i].hit && motion_ids.exists(brute[i].inst_id)) begin
        moving++;
        if (agree) moving_same++;
      end
    end
    note($sformatf(
         "model against float64: %0d of %0d scene rays agree, %0d of %0d whose float64 hit is in a moving instance",
         same,
         scene.rays.size(),
         moving_same,
         moving
         ));
    if (real'(same) < 0.99 * real'(scene.rays.size())) fail("model and float64 agree on fewer than 99% of the rays");
    if (moving == 0) fail("no float64 hit in a moving instance");
  endfunction

  // Motion scene rays with their own times, then with times outside [0, 1] and NaN times
  task automatic full_motion();
    motion_start();
    compare_brute();
    random_backpressure();
    queue_scene(0, -1, 2);
    u_ray.time_edge_percent = 20;
    u_ray.time_outside_percent = 40;
    u_ray.time_nan_percent = 10;
    queue_scene_timed(2);
    wait_sent();
    full_finish("full_motion");
    check_hidden_records();
    note($sformatf("%0d rays whose closest hit is in a moving instance", motion_hits_expected));
    if (motion_hits_expected == 0) fail("no ray hits a moving instance");
    if (status_count[ST_INVALID] == 0) fail("no ray returned INVALID");
  endtask

  // The record whose line 1 the most scene rays may read, among those that some ray's mask passes,
  // and those rays
  function automatic void pick_target();
    bhr_model_result model;
    int readers[int][$];
    int best;
    foreach (scene.rays[i]) begin
      model = tracer.trace(scene.rays[i], scene_root());
      foreach (motion_records[r]) begin
        if (model.lines.exists(motion_records[r].line0 + line_ptr_t'(1))) readers[r].push_back(i);
      end
    end
    best = -1;
    foreach (motion_records[r]) begin
      if (readers.exists(r) && (int'(readers[r].size()) > best)) begin
        best = readers[r].size();
        target = motion_records[r];
        target_rays = readers[r];
      end
    end
    if (target_rays.size() > MOTION_TARGET_RAYS) target_rays = target_rays[0:MOTION_TARGET_RAYS-1];
    note($sformatf(
         "target: record of instance %0d at line %h, line 1 read by %0d scene rays, %0d of them sent",
         target.inst_id,
         target.line0,
         best,
         target_rays.size()
         ));
    if (best <= 0) $fatal(1, "no scene ray reads line 1 of a motion record");
  endfunction

  task automatic queue_target(int ctx);
    foreach (target_rays[i]) begin
      u_ray.queue_ray(scene_ray(target_rays[i], ctx), 0, (i % 32 == 31) || (i == target_rays.size() - 1));
    end
  endtask

  function automatic addr_t line_addr(line_ptr_t line);
    return addr_t'(line) << LINE_OFFSET_W;
  endfunction

  // Hold every read of one line, and wait until the first one has been issued
  task automatic hold_line(line_ptr_t line, output int unsigned held_before);
    u_mem.hold_low = line_addr(line);
    u_mem.hold_high = line_addr(line) + addr_t'(LINE_BYTES - 1);
    u_mem.hold_reads = 1'b1;
    held_before = u_mem.held_count;
  endtask

  task automatic wait_held(int unsigned held_before, string what);
    longint start;
    start = cycle;
    while (u_mem.held_count == held_before) begin
      @(posedge clk);
      if (cycle - start > MOTION_FIND_LIMIT) begin
        fail($sformatf("%s: the held line was not read in %0d cycles", what, MOTION_FIND_LIMIT));
        return;
      end
    end
  endtask

  function automatic void release_line();
    u_mem.hold_reads = 1'b0;
    u_mem.hold_low = '1;
    u_mem.hold_high = '0;
  endfunction

  // A commit of the context drops its cached lines, so its next rays read the record again
  task automatic fresh_lines(int ctx);
    longint done;
    commit_now(ctx, done);
    while (cycle < done + 2) @(posedge clk);
  endtask

  // Abort with rays waiting for line 1 of the target. Every ray of the context still open some time
  // after the abort, when no result of it can be on its way to the port, must return ABORTED.
  task automatic step_abort(int ctx);
    int unsigned held_before;
    longint done;
    int open;
    logic [31:0] status;
    longint aborted_before;
    fresh_lines(ctx);
    aborted_before = status_count[ST_ABORTED];
    hold_line(target.line0 + line_ptr_t'(1), held_before);
    queue_target(ctx);
    wait_held(held_before, "abort step");
    repeat ($urandom_range(40, 1)) @(posedge clk);
    u_apb.write_timed(creg(ctx, CREG_CMD), 32'h1 << CMD_ABORT, done);
    abort_from[ctx].push_back(done);
    abort_to[ctx].push_back(NEVER);
    while (cycle < done + MOTION_RETURN_MARGIN) @(posedge clk);
    open = 0;
    foreach (live[tag]) begin
      track_t entry;
      entry = live[tag];
      if (int'(entry.ray.ctx) != ctx) continue;
      entry.must_abort = 1'b1;
      live[tag] = entry;
      open++;
    end
    note($sformatf(
         "abort of context %0d with line 1 of the target held: %0d rays still open %0d cycles later",
         ctx,
         open,
         MOTION_RETURN_MARGIN
         ));
    if (open == 0) fail("no ray waited for line 1 at the abort");
    repeat (MOTION_HOLD_CYCLES - MOTION_RETURN_MARGIN) @(posedge clk);
    release_line();
    do read_reg(creg(ctx, CREG_STATUS), status); while (status[STATUS_ABORT_BUSY]);
    abort_to[ctx][abort_to[ctx].size()-1] = u_apb.done_cycle;
    drain("abort step");
    if (status_count[ST_ABORTED] == aborted_before) fail("no ray returned ABORTED");
  endtask

  // Commit while rays wait for line 1 of the target; rays after the commit take the same record
  task automatic step_commit(int ctx);
    int unsigned held_before;
    longint done;
    fresh_lines(ctx);
    hold_line(target.line0 + line_ptr_t'(1), held_before);
    queue_target(ctx);
    wait_held(held_before, "commit step");
    repeat ($urandom_range(40, 1)) @(posedge clk);
    commit_now(ctx, done);
    queue_target(ctx);
    repeat (MOTION_HOLD_CYCLES) @(posedge clk);
    note($sformatf(
         "commit of context %0d with line 1 of the target held: %0d reads of it while held",
         ctx,
         u_mem.held_count - held_before
         ));
    release_line();
    drain("commit step");
  endtask

  // One failed read of line 0 or line 1 of the target; the rays waiting for it end with FAULT
  task automatic step_fill_error(int ctx, int line, axi_resp_e resp);
    int errors_before;
    longint faults_before;
    addr_t addr;
    fresh_lines(ctx);
    addr = line_addr(target.line0 + line_ptr_t'(line));
    errors_before = u_mem.injected.size();
    faults_before = status_count[ST_FAULT];
    fault_allowed = 1'b1;
    fault_ctx_mask = NUM_CTX'(1) << ctx;
    u_mem.add_error_rule(addr, addr + addr_t'(LINE_BYTES - 1), 1'b0, resp, 1);
    queue_target(ctx);
    wait_sent();
    drain("fill error step");
    if (u_mem.injected.size() == errors_before) begin
      fail($sformatf("line %0d of the target was not read after the commit", line));
    end
    check_fill_victims(errors_before);
    note($sformatf(
         "%s on line %0d of the target: %0d rays returned FAULT",
         resp.name(),
         line,
         status_count[ST_FAULT] - faults_before
         ));
    u_mem.clear_error_rules();
    fault_allowed = 1'b0;
    fault_ctx_mask = '1;
  endtask

  // Abort, commit and fill errors between the two steps of a motion record
  task automatic full_motion_steps();
    motion_start();
    pick_target();
    random_backpressure();
    u_sink.hit_ready_percent = 100;
    step_abort(1);
    u_sink.hit_ready_percent = 70;
    step_commit(2);
    step_fill_error(3, 0, AXI_SLVERR);
    step_fill_error(3, 1, AXI_DECERR);
    step_fill_error(0, 1, AXI_SLVERR);

    // the record still answers on every context after all of it
    for (int c = 0; c < NUM_CTX; c++) queue_target(c);
    wait_sent();
    full_finish("full_motion_steps");
    check_hidden_records(1'b0);
  endtask

  // Resets with rays waiting for line 1 of the target, then half the scene after the last one
  task automatic full_motion_reset();
    int unsigned held_before;
    int reset_cycles;
    motion_start();
    pick_target();
    random_backpressure();
    for (int round = 0; round < 2; round++) begin
      hold_line(target.line0 + line_ptr_t'(1), held_before);
      for (int c = 0; c < NUM_CTX; c++) queue_target(c);
      queue_scene(0, 255, 1);
      wait_held(held_before, "reset round");
      repeat ($urandom_range(200, 1)) @(posedge clk);
      reset_cycles = $urandom_range(24, RESET_MIN_CYCLES);
      note($sformatf(
           "reset %0d of %0d cycles with %0d rays open and line 1 of the target held",
           round + 1,
           reset_cycles,
           live.size()
           ));
      reset_block(reset_cycles);
      release_line();
      wait_init();
      check_reset_regs();
      full_setup();
    end
    for (int c = 0; c < NUM_CTX; c++) queue_target(c);
    queue_scene(0, 383, 2);
    wait_sent();
    full_finish("full_motion_reset");
    check_hidden_records();
    note($sformatf("%0d resets, %0d tags cancelled", resets - 1, cancelled));
  endtask
