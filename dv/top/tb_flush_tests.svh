// Flush coverage tests of both builds, included in tb_top

  // A ray accepted up to this many cycles after the edge that completes the FLUSH write is covered
  localparam int FLUSH_COVER_OFFSET = 0;
  localparam int FLUSH_AGE_LIMIT = 32'hffff;
  localparam int FLUSH_SWEEP_RAYS = 24;
  localparam int FLUSH_SWEEP_ROUNDS = 10;
  localparam int FLUSH_STUCK_RAYS = 10;
  localparam int FLUSH_HOLD_CYCLES = 1000;
  localparam int FLUSH_POLL_GAP = 2;
  // A covered ray must leave this soon after the flush, or after the store has room again, far
  // inside the age limit that a ray missed by the flush waits for
  localparam int FLUSH_LEAVE_LIMIT = 2000;
  // A flush of the context whose own rays fill the store must end while its packets keep leaving
  localparam int FLUSH_OWN_LIMIT = 10000;

  int flush_flushed;
  int flush_missed;
  longint flush_leave_worst;
  longint flush_busy_worst;

  function automatic logic ray_left(logic [TAG_W-1:0] tag);
    return leave_watch.exists(tag) && (leave_watch[tag] >= 0);
  endfunction

  // Rays that leave quickly once released: TLAS only in the full build
  function automatic ray_t flush_ray(int ctx, int index);
    if (SORT) return u_ray.key_ray(u_ray.random_key(), ctx);
    return scene_ray(index, ctx, 1'b1);
  endfunction

  function automatic logic [TAG_W-1:0] queue_watched(ray_t ray);
    u_ray.queue_ordered(ray);
    leave_watch[u_ray.ordered[$].ray.tag] = -1;
    return u_ray.ordered[$].ray.tag;
  endfunction

  task automatic wait_accepted(logic [TAG_W-1:0] tags[$], int limit, output logic all_in);
    longint start;
    start = cycle;
    do begin
      all_in = 1'b1;
      foreach (tags[i]) if (!leave_accept.exists(tags[i])) all_in = 1'b0;
      if (!all_in) @(posedge clk);
    end while (!all_in && (cycle - start < limit));
  endtask

  task automatic wait_left(logic [TAG_W-1:0] tags[$], longint deadline);
    logic all_left;
    do begin
      all_left = 1'b1;
      foreach (tags[i]) if (!ray_left(tags[i])) all_left = 1'b0;
      if (!all_left) @(posedge clk);
    end while (!all_left && (cycle < deadline));
  endtask

  // Rays covered by the flush written at done must have left by deadline; one error per flush
  function automatic void check_covered(logic [TAG_W-1:0] tags[$], longint done, longint from,
                                        longint deadline, string what);
    longint offset;
    int missed;
    longint missed_first;
    longint missed_last;
    missed = 0;
    missed_first = NEVER;
    missed_last = -NEVER;
    foreach (tags[i]) begin
      if (!leave_accept.exists(tags[i])) continue;
      offset = leave_accept[tags[i]] - done;
      if (offset > FLUSH_COVER_OFFSET) continue;
      flush_flushed++;
      if (!ray_left(tags[i]) || (leave_watch[tags[i]] > deadline)) begin
        missed++;
        if (offset < missed_first) missed_first = offset;
        if (offset > missed_last) missed_last = offset;
      end else if (leave_watch[tags[i]] - from > flush_leave_worst) begin
        flush_leave_worst = leave_watch[tags[i]] - from;
      end
    end
    flush_missed += missed;
    if (missed != 0) begin
      fail($sformatf(
           "%s: %0d covered rays, accepted from %0d to %0d cycles after the FLUSH write, did not leave within %0d cycles",
           what,
           missed,
           missed_first,
           missed_last,
           deadline - from
           ));
    end
  endfunction

  task automatic flush_write(int ctx, output longint done);
    u_apb.write_timed(creg(ctx, CREG_CMD), 32'h1 << CMD_FLUSH, done);
  endtask

  // Poll FLUSH_BUSY with the APB port left free for a few cycles after each read, so that the ring
  // consumers get it, because a flush behind a full store waits for them
  task automatic wait_flush_done(int ctx, output longint fell);
    logic ended;
    wait_flush_limited(ctx, NEVER, fell, ended);
  endtask

  task automatic wait_flush_limited(int ctx, longint limit, output longint fell, output logic ended);
    logic [31:0] status;
    longint start;
    start = cycle;
    do begin
      read_reg(creg(ctx, CREG_STATUS), status);
      if (status[STATUS_FLUSH_BUSY]) repeat (FLUSH_POLL_GAP) @(posedge clk);
    end while (status[STATUS_FLUSH_BUSY] && (cycle - start < limit));
    fell = u_apb.done_cycle;
    ended = !status[STATUS_FLUSH_BUSY];
  endtask

  // Context 0 fills the store with its own released packets and waits in the intake; its flush
  // must end once the rays ahead of the store have left, with the store draining at its own pace
  task automatic flush_own_full();
    longint done;
    longint fell;
    longint left_before;
    logic ended;
    left_before = SORT ? written_rays : results_total;
    flush_write(0, done);
    if (!SORT) u_sink.hit_ready_percent = 100;
    wait_flush_limited(0, FLUSH_OWN_LIMIT, fell, ended);
    note($sformatf(
         "flush of context 0 with its own rays filling the store: FLUSH_BUSY %s %0d cycles after the write, %0d rays %s meanwhile",
         ended ? "read low" : "still set",
         fell - done,
         (SORT ? written_rays : results_total) - left_before,
         SORT ? "written" : "returned"
         ));
    if (!ended) begin
      fail($sformatf("FLUSH_BUSY of context 0 still set %0d cycles after its flush", fell - done));
    end
  endtask

  // A burst of rays of ctx, back to back, with the FLUSH write completing while they pass through
  // the intake: the round sets where the write falls in the burst
  task automatic flush_sweep(int ctx);
    logic [TAG_W-1:0] tags[$];
    ray_t rays[$];
    longint done;
    longint fell;
    longint first_offset;
    longint last_offset;
    int covered;
    u_ray.idle_percent = 0;
    for (int round = 0; round < FLUSH_SWEEP_ROUNDS; round++) begin
      rays.delete();
      tags.delete();
      for (int i = 0; i < FLUSH_SWEEP_RAYS; i++) begin
        rays.push_back(flush_ray(ctx, FLUSH_SWEEP_RAYS * round + i));
      end
      fork
        foreach (rays[i]) tags.push_back(queue_watched(rays[i]));
        begin
          repeat (16 + round) @(posedge clk);
          flush_write(ctx, done);
        end
      join
      wait_flush_done(ctx, fell);
      wait_left(tags, done + FLUSH_LEAVE_LIMIT);

      // offsets of the burst from the write, and the rays it covers
      first_offset = NEVER;
      last_offset = -NEVER;
      covered = 0;
      foreach (tags[i]) begin
        if (!leave_accept.exists(tags[i])) continue;
        if (leave_accept[tags[i]] - done < first_offset) first_offset = leave_accept[tags[i]] - done;
        if (leave_accept[tags[i]] - done > last_offset) last_offset = leave_accept[tags[i]] - done;
        if (leave_accept[tags[i]] - done <= FLUSH_COVER_OFFSET) covered++;
      end
      note($sformatf(
           "flush %0d of context %0d: rays accepted from %0d to %0d cycles after the write, %0d covered, FLUSH_BUSY read low %0d cycles after the write",
           round,
           ctx,
           first_offset,
           last_offset,
           covered,
           fell - done
           ));
      if (fell - done > flush_busy_worst) flush_busy_worst = fell - done;
      check_covered(tags, done, done, done + FLUSH_LEAVE_LIMIT, "flush sweep");

      // the rays after the write go with a second flush
      flush_write(ctx, done);
      wait_flush_done(ctx, fell);
      wait_left(tags, done + FLUSH_LEAVE_LIMIT);
      foreach (tags[i]) begin
        if (!ray_left(tags[i])) fail($sformatf("tag %h did not leave with a second flush", tags[i]));
        leave_watch.delete(tags[i]);
        leave_accept.delete(tags[i]);
      end
    end
  endtask

  task automatic wait_intake_stall(int cycles, int limit, output logic stalled);
    longint start;
    int run;
    start = cycle;
    run = 0;
    while ((run < cycles) && (cycle - start < limit)) begin
      @(posedge clk);
      if (ray_valid && !ray_ready) run++;
      else run = 0;
    end
    stalled = (run >= cycles);
  endtask

  // Rays of ctx wait in the intake in front of a full store when the flush is written: FLUSH_BUSY
  // stays set while the store stays full, and the rays leave in the flush once it has room. The
  // caller has filled the store with rays of context 0, and let_one_packet opens it by one packet.
  task automatic flush_stuck(int ctx, output logic [TAG_W-1:0] tags[$], output longint done);
    logic [31:0] status;
    logic all_in;
    int busy_reads;
    tags.delete();
    u_ray.hold[0] = 1'b1;
    for (int i = 0; i < FLUSH_STUCK_RAYS; i++) tags.push_back(queue_watched(flush_ray(ctx, i)));
    let_one_packet();
    wait_accepted(tags, 4000, all_in);
    if (!all_in) fail("the rays of the flushed context were not taken behind one packet");
    repeat (50) @(posedge clk);
    foreach (tags[i]) begin
      if (ray_left(tags[i])) fail($sformatf("tag %h left with the store full", tags[i]));
    end

    // the store stays full: every read of STATUS must show FLUSH_BUSY
    flush_write(ctx, done);
    busy_reads = 0;
    while (cycle < done + FLUSH_HOLD_CYCLES) begin
      read_reg(creg(ctx, CREG_STATUS), status);
      if (!status[STATUS_FLUSH_BUSY]) begin
        fail($sformatf(
             "FLUSH_BUSY low %0d cycles after the write with %0d rays of context %0d in front of the full store",
             u_apb.done_cycle - done,
             tags.size(),
             ctx
             ));
        break;
      end
      busy_reads++;
      repeat (10) @(posedge clk);
    end
    note($sformatf(
         "%0d rays of context %0d taken in front of the full store, FLUSH_BUSY set in %0d reads over %0d cycles",
         tags.size(),
         ctx,
         busy_reads,
         cycle - done
         ));
  endtask

  // One packet of context 0 leaves the full store: a ring entry read in the sort-only build,
  // sixteen results taken in the full build
  task automatic let_one_packet();
    longint base;
    if (SORT) begin
      consume_ring(0);
    end else begin
      base = u_sink.hit_count;
      u_sink.hit_ready_percent = 100;
      while (u_sink.hit_count < base + PACKET_MAX) @(posedge clk);
      u_sink.hit_ready_percent = 0;
    end
  endtask

  // The rest of the stuck case once the store drains
  task automatic flush_stuck_release(int ctx, logic [TAG_W-1:0] tags[$], longint done);
    longint opened;
    longint fell;
    opened = cycle;
    wait_left(tags, opened + FLUSH_LEAVE_LIMIT);
    wait_flush_done(ctx, fell);
    check_covered(tags, done, opened, opened + FLUSH_LEAVE_LIMIT, "flush in front of a full store");
    note($sformatf(
         "store opened %0d cycles after the flush, FLUSH_BUSY read low %0d cycles after that",
         opened - done,
         fell - opened
         ));
    foreach (tags[i]) begin
      if (ray_left(tags[i]) && (leave_watch[tags[i]] > fell)) begin
        note($sformatf("tag %h left %0d cycles after FLUSH_BUSY read low", tags[i],
                       leave_watch[tags[i]] - fell));
      end
    end
    foreach (tags[i]) begin
      if (!ray_left(tags[i])) begin
        // a second flush takes the rays that the first one missed, so that the test goes on
        flush_write(ctx, done);
        wait_flush_done(ctx, fell);
        wait_left(tags, cycle + FLUSH_LEAVE_LIMIT);
        break;
      end
    end
  endtask

  function automatic void flush_report();
    note($sformatf(
         "flush coverage: %0d covered rays, %0d missed, worst leave %0d cycles after the flush or the store opening (limit %0d, age limit %0d), FLUSH_BUSY read low at most %0d cycles after a sweep write",
         flush_flushed,
         flush_missed,
         flush_leave_worst,
         FLUSH_LEAVE_LIMIT,
         FLUSH_AGE_LIMIT,
         flush_busy_worst
         ));
    if (flush_flushed == 0) fail("no ray was covered by a flush");
  endfunction

  // Sort-only build: the sweep on context 1, then context 1 in front of a store that context 0
  // holds full through a one-entry ring left unread
  task automatic sort_flush_intake();
    logic [TAG_W-1:0] tags[$];
    logic stalled;
    longint done;
    reset_block();
    wait_init();
    sort_setup(FLUSH_AGE_LIMIT);
    consume_gap_min = 20;
    consume_gap_max = 60;
    start_consumers();
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_ray.idle_bursts = 1'b0;
    flush_sweep(1);

    consume_on[0] = 1'b0;
    set_shadow(0, CREG_RELEASE, 32'h3);
    set_ring(0, 0, 0);
    commit_now(0, done);
    for (int i = 0; i < (STORE_RAYS + 256) / 32; i++) u_ray.queue_coherent_warp(0);
    wait_intake_stall(200, 8 * STORE_RAYS, stalled);
    if (!stalled) fail("the store did not fill");
    flush_stuck(1, tags, done);
    consume_on[0] = 1'b1;
    u_ray.hold[0] = 1'b0;
    flush_stuck_release(1, tags, done);
    flush_own_full();
    flush_report();
    sort_finish("sort_flush_intake");
  endtask

  // Full build: the sweep on context 1, then context 1 in front of a store that context 0 holds
  // full while the hit port takes nothing
  task automatic full_flush_intake();
    logic [TAG_W-1:0] tags[$];
    logic stalled;
    longint done;
    full_start("scene");
    u_mem.latency_min = 20;
    u_mem.latency_max = 40;
    fast_readies();
    u_sink.hit_ready_percent = 100;
    for (int c = 0; c < NUM_CTX; c++) set_shadow(c, CREG_AGE_LIMIT, FLUSH_AGE_LIMIT);
    set_shadow(0, CREG_RELEASE, 32'h3);
    for (int c = 0; c < NUM_CTX; c++) commit_now(c, done);
    flush_sweep(1);

    u_sink.hit_ready_percent = 0;
    for (int i = 0; i < STORE_RAYS + 2 * NUM_SLOTS; i++) begin
      u_ray.queue_ray(scene_ray(i, 0, 1'b1), 0, (i % 32 == 31));
    end
    wait_intake_stall(200, 8 * STORE_RAYS, stalled);
    if (!stalled) fail("the store did not fill");
    flush_stuck(1, tags, done);
    u_sink.hit_ready_percent = 100;
    u_ray.hold[0] = 1'b0;
    flush_stuck_release(1, tags, done);

    // context 0 fills the store and the intake again while the hit port takes nothing
    drain("full_flush_intake store full");
    u_sink.hit_ready_percent = 0;
    for (int i = 0; i < STORE_RAYS + 2 * NUM_SLOTS; i++) begin
      u_ray.queue_ray(scene_ray(i, 0, 1'b1), 0, (i % 32 == 31));
    end
    wait_intake_stall(200, 8 * STORE_RAYS, stalled);
    if (!stalled) fail("the store did not fill again");
    flush_own_full();
    flush_report();
    wait_sent();
    full_finish("full_flush_intake");
  endtask
