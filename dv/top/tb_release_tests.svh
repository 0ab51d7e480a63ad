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
