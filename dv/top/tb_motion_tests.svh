// Motion blur tests, included in tb_top

  localparam int MOTION_FIND_LIMIT = 20000;
  localparam int MOTION_HOLD_CYCLES = 400;
  localparam int MOTION_TARGET_RAYS = 64;
  localparam real MOTION_T_TOLERANCE = 1.0e-4;

  typedef struct {
    line_ptr_t line0;
    logic [7:0] mask;
    logic [31:0] inst_id;
  } motion_record_t;

  typedef struct {
    longint issue;
    longint answer;
    logic failed;
  } line_read_t;

  // A ray of the watched context during a step, by serial
  typedef struct {
    longint accept;
    longint result;
    status_e status;
    logic must_wait;
  } step_ray_t;

  motion_record_t motion_records[$];
  logic second_lines[line_ptr_t];
  line_ptr_t fill_line[NUM_MSHR];
  logic fill_failed[NUM_MSHR];
  logic fill_open[NUM_MSHR];
  longint fill_issue[NUM_MSHR];
  longint line_answer_issue[line_ptr_t];
  longint answer_floor = 0;
  longint merge_floor = NEVER;
  longint merges_checked;
  int line_reads[line_ptr_t];
  line_read_t watch_reads[$];
  int watch_read_index[NUM_MSHR];
  logic watch_on = 1'b0;
  int watch_ctx;
  line_ptr_t watch_line;
  step_ray_t step_rays[longint];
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
    step_ray_t entry;
    foreach (model.lines[line]) lines_allowed[line] = 1'b1;
    lines_ray_masks |= model.ray.mask;
    if ((model.status == ST_HIT) && motion_ids.exists(model.closest.inst_id)) motion_hits_expected++;

    // track the rays of a step's context
    if (watch_on && (int'(model.ray.ctx) == watch_ctx)) begin
      entry.accept = cycle;
      entry.result = NEVER;
      entry.status = ST_MISS;
      entry.must_wait = model.must_read(watch_line);
      step_rays[live[model.ray.tag].serial] = entry;
    end
  endfunction

  // Called for every result while line_check is set. A ray that reads the watched line 1 in every
  // traversal order cannot finish while a line of the record is held in memory.
  function automatic void motion_result(hit_t hit, track_t entry, longint when);
    step_ray_t ray;
    if (!step_rays.exists(entry.serial)) return;
    ray = step_rays[entry.serial];
    ray.result = when;
    ray.status = status_e'(hit.status);
    step_rays[entry.serial] = ray;
    if (ray.must_wait && u_mem.hold_reads && ((hit.status == ST_HIT) || (hit.status == ST_MISS))) begin
      fail($sformatf(
           "tag %h must read line 1 of the target, which is held, but returned status %0d",
           hit.tag,
           hit.status
           ));
    end
  endfunction

  // Whether the watched context had a ray in flight in every cycle from "from" to "to"
  function automatic logic busy_between(longint from, longint to, longint skip);
    longint reach;
    logic moved;
    reach = from;
    do begin
      moved = 1'b0;
      foreach (step_rays[serial]) begin
        if ((serial != skip) && (step_rays[serial].accept <= reach) &&
            (step_rays[serial].result > reach)) begin
          reach = step_rays[serial].result;
          moved = 1'b1;
        end
      end
    end while (moved && (reach < to));
    return reach >= to;
  endfunction

  function automatic void watch_start(int ctx);
    watch_on = 1'b1;
    watch_ctx = ctx;
    watch_line = target.line0 + line_ptr_t'(1);
    watch_reads.delete();
    step_rays.delete();
  endfunction

  function automatic void watch_stop();
    watch_on = 1'b0;
    step_rays.delete();
  endfunction

  function automatic int must_wait_count();
    int count;
    count = 0;
    foreach (step_rays[serial]) if (step_rays[serial].must_wait) count++;
    return count;
  endfunction

  // Every line read must be one that an accepted ray may read. Line 1 of a motion record is read only
  // after an answer to line 0, so line 0 must have been read without error, by a read issued after
  // answer_floor, before line 1 is read. After merge_floor, two reads of one line are never open at
  // once unless the earlier one saw an error beat, because every lookup merges with the open read.
  always @(posedge clk) begin
    line_ptr_t line;
    int id;
    if (!rst_n) begin
      foreach (fill_open[i]) fill_open[i] = 1'b0;
      answer_floor = cycle;
      merge_floor  = cycle;
    end
    if (rst_n && line_check && m_axi_arvalid && m_axi_arready && (int'(m_axi_arid) < NUM_MSHR)) begin
      line = line_ptr_t'(m_axi_araddr >> LINE_OFFSET_W);
      for (int i = 0; i < NUM_MSHR; i++) begin
        if (fill_open[i] && (fill_line[i] == line) && !fill_failed[i] && (merge_floor != NEVER) &&
            (fill_issue[i] > merge_floor)) begin
          fail($sformatf(
               "line %h read again with ID %0d while its read with ID %0d, issued in cycle %0d, is open",
               m_axi_araddr,
               m_axi_arid,
               i,
               fill_issue[i]
               ));
        end
      end
      if ((merge_floor != NEVER) && (cycle > merge_floor)) merges_checked++;
    end
    if (rst_n && line_check && m_axi_rvalid && m_axi_rready && (int'(m_axi_rid) < NUM_MSHR)) begin
      id = int'(m_axi_rid);
      if (m_axi_rresp != AXI_OKAY) fill_failed[id] = 1'b1;
      if (m_axi_rlast) begin
        fill_open[id] = 1'b0;
        if (!fill_failed[id]) line_answer_issue[fill_line[id]] = fill_issue[id];
        if (watch_read_index[id] >= 0) begin
          watch_reads[watch_read_index[id]].answer = cycle;
          watch_reads[watch_read_index[id]].failed = fill_failed[id];
          watch_read_index[id] = -1;
        end
      end
    end
    if (rst_n && line_check && m_axi_arvalid && m_axi_arready && (int'(m_axi_arid) < NUM_MSHR)) begin
      id = int'(m_axi_arid);
      line = line_ptr_t'(m_axi_araddr >> LINE_OFFSET_W);
      fill_line[id] = line;
      fill_failed[id] = 1'b0;
      fill_open[id] = 1'b1;
      fill_issue[id] = cycle;
      watch_read_index[id] = -1;
      if (watch_on && (line == watch_line)) begin
        watch_reads.push_back('{issue: cycle, answer: NEVER, failed: 1'b0});
        watch_read_index[id] = watch_reads.size() - 1;
      end
      line_reads_checked++;
      if (line_reads.exists(line)) line_reads[line]++;
      else line_reads[line] = 1;
      if (!lines_allowed.exists(line)) begin
        fail($sformatf("line %h read, and no accepted ray may read it", m_axi_araddr));
      end
      if (second_lines.exists(line) && !(line_answer_issue.exists(line - line_ptr_t'(1)) &&
                                        (line_answer_issue[line-line_ptr_t'(1)] > answer_floor))) begin
        fail($sformatf(
             "line 1 of a motion record read at %h before an answer to its line 0 read after cycle %0d",
             m_axi_araddr,
             answer_floor
             ));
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
    line_answer_issue.delete();
    foreach (fill_open[i]) fill_open[i] = 1'b0;
    foreach (watch_read_index[i]) watch_read_index[i] = -1;
    lines_ray_masks = '0;
    answer_floor = 0;
    merge_floor = cycle;
    merges_checked = 0;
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
         "%0d line reads checked against the lines that the model's rays may read, %0d against open reads of the same line",
         line_reads_checked,
         merges_checked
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
  // of the model's own scene test. Where they agree on a hit, t must lie within the relative 1e-4
  // of that test too.
  function automatic void compare_brute();
    bhr_model_result model;
    int same;
    int moving;
    int moving_same;
    int distances;
    int outside;
    real error;
    real worst;
    logic agree;
    same = 0;
    moving = 0;
    moving_same = 0;
    distances = 0;
    outside = 0;
    worst = 0.0;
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

      // distance of an agreeing hit
      if (agree && brute[i].hit) begin
        distances++;
        error = sf_to_real(model.closest.t) - brute[i].t;
        if (error < 0.0) error = -error;
        error = error / ((brute[i].t > 1.0e-30) ? brute[i].t : 1.0e-30);
        if (error > worst) worst = error;
        if (error > MOTION_T_TOLERANCE) begin
          outside++;
          if (outside <= 3) begin
            fail($sformatf(
                 "scene ray %0d: model t %g, float64 t %g, relative error %g",
                 i,
                 sf_to_real(model.closest.t),
                 brute[i].t,
                 error
                 ));
          end
        end
      end
    end
    note($sformatf(
         "model against float64: %0d of %0d scene rays agree, %0d of %0d whose float64 hit is in a moving instance",
         same,
         scene.rays.size(),
         moving_same,
         moving
         ));
    note($sformatf(
         "model against float64: %0d of %0d distances of agreeing hits within %g relative, worst %g",
         distances - outside,
         distances,
         MOTION_T_TOLERANCE,
         worst
         ));
    if (real'(same) < 0.99 * real'(scene.rays.size())) fail("model and float64 agree on fewer than 99% of the rays");
    if (moving == 0) fail("no float64 hit in a moving instance");
    if (distances == 0) fail("no hit on which model and float64 agree");
    if (outside > 0) fail($sformatf("%0d distances outside the tolerance", outside));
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

  // A commit of the context drops its cached lines, so its next rays read the record again. The
  // other contexts are idle, so from here on an answer to line 0 counts only if it was read after the
  // commit, and every read is open to merges.
  task automatic fresh_lines(int ctx);
    longint done;
    commit_now(ctx, done);
    answer_floor = done + 1;
    merge_floor  = done + 1;
    while (cycle < done + 2) @(posedge clk);
  endtask

  // Abort with rays waiting for line 1 of the target, then the rays again while the abort is busy.
  // A ray that must read line 1 cannot finish while it is held, so its result is not on its way at
  // the abort and it must return ABORTED. A ray accepted two or more cycles after the write while the
  // context had a ray in flight in every cycle since the write was accepted while ABORT_BUSY was set,
  // so it must return ABORTED too. Any other ray may return ABORTED or its model result.
  task automatic step_abort(int ctx);
    int unsigned held_before;
    longint done;
    logic [31:0] status;
    int waiting;
    int waiting_aborted;
    int joined;
    int joined_aborted;
    int others;
    int others_aborted;
    fresh_lines(ctx);
    watch_start(ctx);
    hold_line(target.line0 + line_ptr_t'(1), held_before);
    queue_target(ctx);
    wait_held(held_before, "abort step");
    wait_sent();
    repeat ($urandom_range(40, 1)) @(posedge clk);
    u_apb.write_timed(creg(ctx, CREG_CMD), 32'h1 << CMD_ABORT, done);
    abort_from[ctx].push_back(done);
    abort_to[ctx].push_back(NEVER);
    queue_target(ctx);
    repeat (MOTION_HOLD_CYCLES) @(posedge clk);
    release_line();
    do read_reg(creg(ctx, CREG_STATUS), status); while (status[STATUS_ABORT_BUSY]);
    abort_to[ctx][abort_to[ctx].size()-1] = u_apb.done_cycle;
    drain("abort step");

    // every ray of the context against the rule
    waiting = 0;
    waiting_aborted = 0;
    joined = 0;
    joined_aborted = 0;
    others = 0;
    others_aborted = 0;
    foreach (step_rays[serial]) begin
      step_ray_t ray;
      ray = step_rays[serial];
      if (ray.result == NEVER) begin
        fail($sformatf("ray %0d of the abort step has no result", serial));
      end else if (ray.must_wait && (ray.accept <= done)) begin
        waiting++;
        if (ray.status == ST_ABORTED) waiting_aborted++;
      end else if ((ray.accept >= done + 2) && busy_between(done, ray.accept, serial)) begin
        joined++;
        if (ray.status == ST_ABORTED) joined_aborted++;
      end else begin
        others++;
        if (ray.status == ST_ABORTED) others_aborted++;
      end
    end
    note($sformatf(
         "abort of context %0d in cycle %0d with line 1 of the target held: %0d of %0d rays that must read it returned ABORTED, %0d of %0d accepted during the abort, %0d of %0d others",
         ctx,
         done,
         waiting_aborted,
         waiting,
         joined_aborted,
         joined,
         others_aborted,
         others
         ));
    if (waiting_aborted != waiting) fail("a ray that must read the held line 1 returned other than ABORTED");
    if (joined_aborted != joined) fail("a ray accepted during the abort returned other than ABORTED");
    if (waiting == 0) fail("no ray that must read line 1 was open at the abort");
    if (joined == 0) fail("no ray was accepted while the abort was busy");
    watch_stop();
  endtask

  // Commit while rays wait for line 1 of the target; rays after the commit take the same record.
  // The rays before the commit share the held read. The commit keeps the context from merging with
  // it and drops the line, so the rays after it read line 1 again, and those reads merge with each
  // other.
  task automatic step_commit(int ctx);
    int unsigned held_before;
    longint done;
    longint fire;
    int earlier_reads;
    int later_reads;
    int held_after;
    fresh_lines(ctx);
    watch_start(ctx);
    hold_line(target.line0 + line_ptr_t'(1), held_before);
    queue_target(ctx);
    wait_held(held_before, "commit step");
    repeat ($urandom_range(40, 1)) @(posedge clk);
    commit_now(ctx, done);
    fire = done + 1;

    // reads open at the commit may serve older lookups, so only the line 1 reads are checked here
    merge_floor = NEVER;
    queue_target(ctx);
    repeat (MOTION_HOLD_CYCLES) @(posedge clk);
    held_after = 0;
    foreach (watch_reads[i]) if (watch_reads[i].issue > fire) held_after++;
    release_line();
    drain("commit step");

    earlier_reads = 0;
    later_reads = 0;
    foreach (watch_reads[i]) begin
      if (watch_reads[i].issue <= fire) begin
        earlier_reads++;
        continue;
      end
      later_reads++;
      for (int j = 0; j < i; j++) begin
        if ((watch_reads[j].issue > fire) && !watch_reads[j].failed &&
            (watch_reads[j].answer >= watch_reads[i].issue)) begin
          fail($sformatf(
               "line 1 of the target read in cycle %0d while the read of cycle %0d, after the commit, was open",
               watch_reads[i].issue,
               watch_reads[j].issue
               ));
        end
      end
    end
    note($sformatf(
         "commit of context %0d in cycle %0d with line 1 of the target held: %0d reads of it before the commit, %0d after (%0d while held), %0d rays that must read it",
         ctx,
         fire,
         earlier_reads,
         later_reads,
         held_after,
         must_wait_count()
         ));
    if (earlier_reads != 1) fail($sformatf("%0d reads of line 1 before the commit, one expected", earlier_reads));
    if (later_reads == 0) fail("line 1 of the target was not read again after the commit");
    if (must_wait_count() == 0) fail("no ray of the commit step must read line 1");
    watch_stop();
  endtask

  // Hold line 0 of the target while its rays wait: no ray may read line 1 until line 0 is answered,
  // and the rays that must read line 1 read it once line 0 is released
  task automatic step_hold_line0(int ctx);
    int unsigned held_before;
    int held_reads;
    int later_reads;
    fresh_lines(ctx);
    watch_start(ctx);
    hold_line(target.line0, held_before);
    queue_target(ctx);
    wait_held(held_before, "line 0 step");
    repeat (MOTION_HOLD_CYCLES) @(posedge clk);
    held_reads = watch_reads.size();
    release_line();
    drain("line 0 step");
    later_reads = watch_reads.size() - held_reads;
    note($sformatf(
         "line 0 of the target held %0d cycles on context %0d: %0d reads of line 1 while held, %0d after, %0d rays that must read it",
         MOTION_HOLD_CYCLES,
         ctx,
         held_reads,
         later_reads,
         must_wait_count()
         ));
    if (held_reads != 0) fail("line 1 of the target read while its line 0 was held");
    if (must_wait_count() == 0) fail("no ray of the line 0 step must read line 1");
    else if (later_reads == 0) fail("line 1 of the target not read after line 0 was released");
    watch_stop();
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
    step_hold_line0(1);
    step_fill_error(3, 0, AXI_SLVERR);
    step_fill_error(3, 1, AXI_DECERR);
    step_fill_error(0, 1, AXI_SLVERR);

    // the record still answers on every context after all of it, and the contexts keep lines read
    // before their last commits
    answer_floor = 0;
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
