// Release tests of both builds, included in tb_top

  localparam int OPEN_RAYS = 5;
  localparam int OPEN_WAIT = 300;
  localparam int OPEN_LEAVE_LIMIT = 2000;
  localparam int OPEN_REPORT_LIMIT = 20000;

  // Rays of ctx that stay in one open list, below the threshold and far from the age limit
  task automatic open_list(int ctx, int first, output logic [TAG_W-1:0] tags[$]);
    tags.delete();
    for (int i = 0; i < OPEN_RAYS; i++) tags.push_back(queue_watched(flush_ray(ctx, first + i)));
    wait_sent();
    repeat (OPEN_WAIT) @(posedge clk);
  endtask

  function automatic int rays_left(logic [TAG_W-1:0] tags[$]);
    int count;
    count = 0;
    foreach (tags[i]) if (ray_left(tags[i])) count++;
    return count;
  endfunction

  // Open lists of contexts 0, 1 and 2 in their bypass bins with threshold 16. A commit of context 2
  // must release its old-epoch list, and an abort of context 1 must end its list with ABORTED and no
  // packet or traversal. Neither may release the list of context 0, which leaves with a flush. A
  // release shows in PERF_3 (packets drained), which does not count the rays of an abort.
  task automatic open_lists();
    logic [TAG_W-1:0] kept[$];
    logic [TAG_W-1:0] aborted[$];
    logic [TAG_W-1:0] committed[$];
    logic [31:0] status;
    logic [31:0] packets;
    logic [31:0] packets_before;
    longint done;
    longint committed_at;
    longint drained_at;
    longint when;
    longint fell;
    track_t entry;

    // bypass, threshold 16 and the longest age limit on contexts 0 to 2
    for (int c = 0; c < 3; c++) begin
      set_shadow(c, CREG_RELEASE, 32'h3);
      set_shadow(c, CREG_AGE_LIMIT, 32'hffff);
      wait_bank_idle(c);
      commit_now(c, done);
    end
    open_list(0, 0, kept);
    open_list(1, OPEN_RAYS, aborted);
    open_list(2, 2 * OPEN_RAYS, committed);
    if (rays_left(kept) + rays_left(aborted) + rays_left(committed) != 0) begin
      fail("a ray left its open list with no release due");
    end

    // a commit releases the old-epoch list of its context and no other
    wait_bank_idle(2);
    read_perf(PERF_PACKETS, packets_before, when);
    commit_now(2, committed_at);
    do read_perf(PERF_PACKETS, packets, drained_at); while ((packets == packets_before) &&
                                                            (drained_at < committed_at + OPEN_LEAVE_LIMIT));
    wait_left(committed, committed_at + OPEN_REPORT_LIMIT);
    note($sformatf(
         "commit of context 2: PERF_3 moved %0d cycles after it, and the last of the %0d rays of its old-epoch list left %0d cycles after it",
         drained_at - committed_at,
         rays_left(committed),
         last_left(committed) - committed_at
         ));
    if (packets == packets_before) begin
      fail($sformatf("no packet drained within %0d cycles of the commit of context 2", OPEN_LEAVE_LIMIT));
    end
    if (rays_left(committed) != OPEN_RAYS) fail("rays of context 2 stayed in their old-epoch list");
    read_perf(PERF_PACKETS, packets, when);
    if (packets != packets_before + 1) begin
      fail($sformatf("%0d packets drained after the commit of context 2, expected 1",
                     packets - packets_before));
    end

    // an abort ends the open list of its context without a packet or traversal
    foreach (aborted[i]) begin
      entry = live[aborted[i]];
      entry.must_abort = 1'b1;
      live[aborted[i]] = entry;
    end
    packets_before = packets;
    u_apb.write_timed(creg(1, CREG_CMD), 32'h1 << CMD_ABORT, done);
    abort_from[1].push_back(done);
    abort_to[1].push_back(NEVER);
    do read_reg(creg(1, CREG_STATUS), status); while (status[STATUS_ABORT_BUSY]);
    abort_to[1][abort_to[1].size()-1] = u_apb.done_cycle;
    note($sformatf("abort of context 1: ABORT_BUSY low %0d cycles after the write, %0d of %0d rays of its open list returned",
                   u_apb.done_cycle - done, rays_left(aborted), OPEN_RAYS));
    if (rays_left(aborted) != OPEN_RAYS) fail("ABORT_BUSY cleared with rays of the context open");
    repeat (OPEN_WAIT) @(posedge clk);
    read_perf(PERF_PACKETS, packets, when);
    if (packets != packets_before) begin
      fail($sformatf("%0d packets drained after the abort of context 1, expected none",
                     packets - packets_before));
    end

    // the list of context 0 is still open, and leaves with a flush
    note($sformatf("context 0: %0d of %0d rays left before its flush", rays_left(kept), OPEN_RAYS));
    if (rays_left(kept) != 0) fail("a commit or abort of another context released a list of context 0");
    flush_write(0, done);
    wait_flush_done(0, fell);
    wait_left(kept, done + OPEN_REPORT_LIMIT);
    note($sformatf("context 0: the last of %0d rays left %0d cycles after its flush", rays_left(kept),
                   last_left(kept) - done));
    if (rays_left(kept) != OPEN_RAYS) fail("the flush of context 0 left rays in its open list");
  endtask

  function automatic longint last_left(logic [TAG_W-1:0] tags[$]);
    longint last;
    last = -1;
    foreach (tags[i]) begin
      if (!ray_left(tags[i])) return NEVER;
      if (leave_watch[tags[i]] > last) last = leave_watch[tags[i]];
    end
    return last;
  endfunction

  task automatic sort_open_lists();
    reset_block();
    wait_init();
    sort_setup(32'hffff);
    start_consumers();
    open_lists();
    sort_finish("sort_open_lists");
  endtask

  task automatic full_open_lists();
    full_start("scene");
    random_backpressure();
    open_lists();
    full_finish("full_open_lists");
  endtask

  // First cycle of each of two resets with no traffic: a ray and an APB read first presented in the
  // first cycle after the reset ends, then an APB write held through the second reset. Each is
  // taken in the cycle in which initialization ends, and the write takes effect.
  task automatic reset_access();
    logic [31:0] data;
    logic slverr;
    longint apb_first;
    longint ray_first;
    ray_t ray;
    reset_block();
    wait_init();
    check_reset_regs();

    // start both accesses just after the last reset edge but one, so that the drivers put them on
    // the ports at the last edge, in the first cycle with rst_n high
    ray = u_ray.invalid_ray(u_ray.key_ray(u_ray.random_key(), 1), 1);
    apb_first = NEVER;
    ray_first = NEVER;
    fork
      reset_block(12, 1'b1);
      begin
        repeat (11) @(posedge clk);
        #1;
        u_ray.queue_ordered(ray);
        u_apb.access(1'b0, REG_ID, 32'h0, 4'h0, data, slverr);
      end
      begin
        @(posedge clk iff (rst_n && psel));
        apb_first = cycle;
      end
      begin
        @(posedge clk iff (rst_n && ray_valid));
        ray_first = cycle;
      end
    join
    while (!init_done) @(posedge clk);
    @(posedge clk);
    note($sformatf("reset ended at cycle %0d: APB read from cycle %0d, ray from cycle %0d, initialization ended at cycle %0d",
                   reset_release, apb_first, ray_first, init_cycle));
    if ((apb_first != reset_release) || (ray_first != reset_release)) begin
      fail("the accesses were not presented in the first cycle after the reset");
    end
    if (u_apb.done_cycle != init_cycle) begin
      fail($sformatf("APB read from the first cycle after reset completed at cycle %0d", u_apb.done_cycle));
    end
    if (slverr || (data != BHR_ID_VALUE)) fail($sformatf("ID read after reset gave %h", data));
    if (first_after_reset != init_cycle) begin
      fail($sformatf("ray from the first cycle after reset accepted at cycle %0d", first_after_reset));
    end
    drain("reset_access ray");

    // a shadow write held through a reset completes as initialization ends and takes effect
    fork
      reset_block(12);
      begin
        repeat (3) @(posedge clk);
        u_apb.access(1'b1, creg(1, CREG_AGE_LIMIT), 32'h123, 4'hf, data, slverr);
      end
    join
    while (!init_done) @(posedge clk);
    while (u_apb.busy) @(posedge clk);
    note($sformatf("APB write held through reset completed at cycle %0d, initialization ended at cycle %0d",
                   u_apb.done_cycle, init_cycle));
    if (u_apb.done_cycle != init_cycle) fail("APB write held through reset did not complete as it ended");
    if (slverr) fail("APB write held through reset returned PSLVERR");
    shadow[1][CREG_AGE_LIMIT/4] = 32'h123;
    u_apb.expect_read(creg(1, CREG_AGE_LIMIT), 32'h123);
    if (u_apb.errors != 0) fail("APB write held through reset did not take effect");
    u_apb.errors = 0;
    repeat (100) @(posedge clk);
    check_idle_regs();
  endtask

  task automatic sort_reset_access();
    reset_access();
  endtask

  task automatic full_reset_access();
    reset_access();
  endtask
