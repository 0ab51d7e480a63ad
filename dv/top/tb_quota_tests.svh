// Quota tests of the full build, included in tb_top

  localparam addr_t QUOTA_ROOT = 40'h56_0000_0000;
  localparam addr_t QUOTA_ROOT_STRIDE = 40'h00_0000_1000;
  localparam real QUOTA_PLANE_Z = 2.0;
  localparam int QUOTA_ACCEPT_LIMIT = 100;
  localparam int QUOTA_HOLD_CYCLES = 2000;
  localparam int QUOTA_COMMIT_LIMIT = 200;
  // Memory time L assumed by the return bound: the memory answers in 60 to 100 cycles with every
  // ready and valid high, and a line takes four beats
  localparam int QUOTA_MEMORY_TIME = 120;
  localparam real QUOTA_T_TOLERANCE = 1e-4;

  addr_t quota_root = '1;
  longint quota_root_reads;
  longint quota_reads;
  hit_t quota_hits[logic [TAG_W-1:0]];
  ray_t quota_sent[logic [TAG_W-1:0]];
  int quota_ctx = -1;
  longint quota_ctx_results;
  int quota_case_count;

  // Count line reads of the watched root, all reads, and the results of the watched context
  always @(posedge clk) begin
    hit_t taken;
    taken = hit_t'(hit_data);
    if (rst_n && m_axi_arvalid && m_axi_arready) begin
      quota_reads++;
      if (m_axi_araddr[ADDR_W-1:LINE_OFFSET_W] == quota_root[ADDR_W-1:LINE_OFFSET_W]) begin
        quota_root_reads++;
      end
    end
    if (rst_n && hit_valid && hit_ready) begin
      if (int'(taken.ctx) == quota_ctx) quota_ctx_results++;
      if (quota_sent.exists(taken.tag)) quota_hits[taken.tag] = taken;
    end
  end

  // A root box node whose child 0 is a leaf of one opaque triangle in the plane z = QUOTA_PLANE_Z,
  // under every ray that quota_ray draws
  function automatic void quota_tree(addr_t root, logic [31:0] prim_id);
    box_node_t node;
    tri_rec_t  record;
    line_ptr_t first;
    first = line_ptr_t'(root >> LINE_OFFSET_W);
    node  = '0;
    node.planes[0].lo_x = 8'd0;
    node.planes[0].hi_x = 8'd8;
    node.planes[0].lo_y = 8'd0;
    node.planes[0].hi_y = 8'd8;
    node.planes[0].lo_z = 8'd0;
    node.planes[0].hi_z = 8'd8;
    node.child[0].ptr = first + 1;
    node.child[0].kind = CHILD_TRI;
    node.child[0].count_m1 = '0;
    scene.mem.write_line({first, 6'b0}, line_t'(node));

    record = '0;
    record.v0 = vec_make(fp_bits(-1.0), fp_bits(-1.0), fp_bits(QUOTA_PLANE_Z));
    record.v1 = vec_make(fp_bits(17.0), fp_bits(-1.0), fp_bits(QUOTA_PLANE_Z));
    record.v2 = vec_make(fp_bits(-1.0), fp_bits(17.0), fp_bits(QUOTA_PLANE_Z));
    record.prim_id = prim_id;
    record.flags = 8'(1 << TRI_FLAG_OPAQUE);
    scene.mem.write_line({first + line_ptr_t'(1), 6'b0}, line_t'(record));
  endfunction

  // A ray along +z from below the box, slightly tilted, that meets the triangle at t = 3
  function automatic ray_t quota_ray(int ctx);
    ray_t ray;
    ray = '0;
    ray.org = vec_make(fp_bits(0.5 + 7.0 * u_ray.uniform()), fp_bits(0.5 + 7.0 * u_ray.uniform()),
                       fp_bits(-1.0));
    ray.dir = vec_make(fp_bits(0.02 * (u_ray.uniform() - 0.5)),
                       fp_bits(0.02 * (u_ray.uniform() - 0.5)), fp_bits(1.0));
    ray.tmin = FP_POS_ZERO;
    ray.tmax = fp_bits(100.0);
    ray.mask = 8'hff;
    ray.ctx = CTX_W'(ctx);
    return ray;
  endfunction

  task automatic read_inflight(int ctx, output logic [31:0] value);
    read_reg(creg(ctx, cur_seq[ctx][0] ? CREG_INFLIGHT1 : CREG_INFLIGHT0), value);
  endtask

  // Every ray must have returned HIT on the triangle at the float64 distance of its plane, and the
  // scoreboard has held each result against the model
  function automatic void check_quota_hits(logic [TAG_W-1:0] tags[$], logic [31:0] prim_id);
    hit_t hit;
    ray_t ray;
    real  expected;
    real  seen;
    int   good;
    good = 0;
    foreach (tags[i]) begin
      if (!quota_hits.exists(tags[i])) begin
        fail($sformatf("tag %h: no result seen at the hit port", tags[i]));
        continue;
      end
      hit = quota_hits[tags[i]];
      ray = quota_sent[tags[i]];
      expected = (QUOTA_PLANE_Z - sf_to_real(ray.org.z)) / sf_to_real(ray.dir.z);
      seen = sf_to_real(hit.t);
      if ((hit.status != ST_HIT) || (hit.prim_id != prim_id) || (hit.inst_id != INST_NONE)) begin
        fail($sformatf("tag %h returned status %0d, primitive %h, instance %h; expected a HIT on %h",
                       tags[i], hit.status, hit.prim_id, hit.inst_id, prim_id));
      end else if ((seen - expected > QUOTA_T_TOLERANCE * expected) ||
                   (expected - seen > QUOTA_T_TOLERANCE * expected)) begin
        fail($sformatf("tag %h hit at t %f, float64 gives %f", tags[i], seen, expected));
      end else begin
        good++;
      end
    end
    note($sformatf("%0d of %0d rays hit the triangle at their float64 distance", good, tags.size()));
  endfunction

  // One packet of threshold size on one context whose QUOTA is below it. With a QUOTA of 0 the
  // packet must wait QUOTA_HOLD_CYCLES with no result and no read, and must leave once QUOTA is
  // raised to raise_to.
  task automatic quota_case(int quota, logic threshold16, int raise_to = 0);
    logic [TAG_W-1:0] tags[$];
    logic [31:0] status;
    logic [31:0] inflight;
    logic [31:0] prim_id;
    logic all_in;
    longint done;
    longint start;
    longint bound;
    longint worst;
    longint reads_before;
    longint root_reads_before;
    int ctx;
    int rays;
    string what;
    ray_t ray;

    // reset, then one context with its own tree
    reset_block();
    wait_init();
    check_reset_regs();
    ctx = $urandom_range(NUM_CTX - 1, 0);
    rays = threshold16 ? 16 : 8;
    what = $sformatf("QUOTA %0d, threshold %0d, context %0d", quota, rays, ctx);
    quota_root = QUOTA_ROOT + QUOTA_ROOT_STRIDE * addr_t'(quota_case_count);
    prim_id = 32'h5100 + 32'(quota_case_count);
    quota_case_count++;
    quota_tree(quota_root, prim_id);
    note($sformatf("%s: root %h", what, quota_root));

    // bypass into BIN_BASE, threshold release only
    set_hash(ctx, 0.0, 16.0, 4, (16 * ctx) % BINS, 0, threshold16, 1'b1, 32'hffff);
    set_root(ctx, quota_root);
    commit_now(ctx, done);
    start = cycle;
    do read_reg(creg(ctx, CREG_STATUS), status); while (status[STATUS_COMMIT_PENDING] &&
                                                        (cycle - start < QUOTA_COMMIT_LIMIT));
    if (status[STATUS_COMMIT_PENDING]) begin
      fail($sformatf("%s: COMMIT_PENDING still set %0d cycles after the commit", what,
                     QUOTA_COMMIT_LIMIT));
      return;
    end
    check_epoch_regs(ctx);
    u_apb.write(creg(ctx, CREG_QUOTA), 32'(quota));
    u_apb.expect_read(creg(ctx, CREG_QUOTA), 32'(quota));
    if (u_apb.errors != 0) fail($sformatf("%s: QUOTA does not read back", what));
    u_apb.errors = 0;

    // one packet's rays back to back
    quota_hits.delete();
    quota_sent.delete();
    quota_ctx = ctx;
    quota_ctx_results = 0;
    reads_before = quota_reads;
    root_reads_before = quota_root_reads;
    for (int i = 0; i < rays; i++) begin
      ray = quota_ray(ctx);
      tags.push_back(queue_watched(ray));
      ray.tag = tags[$];
      quota_sent[tags[$]] = ray;
    end
    wait_accepted(tags, QUOTA_ACCEPT_LIMIT, all_in);
    if (!all_in) begin
      fail($sformatf("%s: the rays were not all accepted within %0d cycles", what,
                     QUOTA_ACCEPT_LIMIT));
      return;
    end
    start = leave_accept[tags[$]];
    note($sformatf("%s: %0d rays accepted from cycle %0d to %0d", what, rays,
                   leave_accept[tags[0]], start));

    // a QUOTA of 0 holds the packet until QUOTA is raised
    if (quota == 0) begin
      while (cycle < start + QUOTA_HOLD_CYCLES) @(posedge clk);
      read_inflight(ctx, inflight);
      note($sformatf(
           "%s: after %0d cycles %0d results of the context, %0d reads of the root, %0d AXI reads, INFLIGHT %0d",
           what, QUOTA_HOLD_CYCLES, quota_ctx_results, quota_root_reads - root_reads_before,
           quota_reads - reads_before, inflight));
      if (quota_ctx_results != 0) fail($sformatf("%s: a result came while QUOTA was 0", what));
      if (quota_reads != reads_before) fail($sformatf("%s: AXI read while QUOTA was 0", what));
      if (inflight != 32'(rays)) fail($sformatf("%s: INFLIGHT %0d while held", what, inflight));
      u_apb.write_timed(creg(ctx, CREG_QUOTA), 32'(raise_to), start);
      what = $sformatf("%s, QUOTA raised to %0d", what, raise_to);
      note($sformatf("%s at cycle %0d", what, start));
    end

    // every ray returns within the bound, from the release or the QUOTA write
    bound = ray_return_bound(0, 1, 2, 1, 1, 0, 0, QUOTA_MEMORY_TIME);
    wait_left(tags, start + bound);
    if (rays_left(tags) != rays) begin
      read_inflight(ctx, inflight);
      fail($sformatf(
           "%s: %0d of %0d results within %0d cycles, %0d reads of the root, %0d AXI reads, INFLIGHT %0d",
           what, rays_left(tags), rays, bound, quota_root_reads - root_reads_before,
           quota_reads - reads_before, inflight));
      return;
    end
    worst = 0;
    foreach (tags[i]) if (leave_watch[tags[i]] - start > worst) worst = leave_watch[tags[i]] - start;
    note($sformatf(
         "%s: every result within %0d cycles (bound %0d, memory time L %0d measured, %0d assumed), %0d reads of the root",
         what, worst, bound, mem_time_max, QUOTA_MEMORY_TIME, quota_root_reads - root_reads_before));
    if (quota_root_reads == root_reads_before) fail($sformatf("%s: no read of the root", what));
    check_quota_hits(tags, prim_id);

    // nothing more comes, and INFLIGHT is back to 0
    drain(what, QUOTA_ACCEPT_LIMIT);
    repeat (200) @(posedge clk);
    read_inflight(ctx, inflight);
    note($sformatf("%s: INFLIGHT %0d at the end", what, inflight));
    if (inflight != 0) fail($sformatf("%s: INFLIGHT %0d with every result taken", what, inflight));
    check_idle_regs();
    quota_ctx = -1;
  endtask

  // Packets larger than their context's QUOTA, and a QUOTA of 0 that holds a packet until raised
  task automatic full_quota_small();
    quota_case_count = 0;
    u_mem.latency_min = 60;
    u_mem.latency_max = 100;
    fast_readies();
    u_sink.hit_ready_percent = 70;
    quota_case(4, 1'b0);
    quota_case(15, 1'b1);
    quota_case(0, 1'b0, 1);
    note($sformatf("%0d cases, %0d closest hits compared with the model", quota_case_count,
                   hits_checked));
  endtask
