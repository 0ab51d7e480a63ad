// Sort-only build tests, included in tb_top

  localparam real SORT_DRAIN_RATE = 1.0 / 3.0;
  localparam real SCENE_SIDE = 16.0;

  int ring_size_log2 = 5;

  // Four contexts with their own bin ranges (a shared one with overlap), threshold 16 on the odd
  // contexts, and a ring each
  task automatic sort_setup(int age_limit = 32'h400, logic overlap = 1'b0, int ring_log2 = 5,
                            int watermark = 0);
    int base;
    int width;
    ring_size_log2 = ring_log2;
    for (int c = 0; c < NUM_CTX; c++) begin
      base  = 32 * c;
      width = 5;
      if (overlap && (c == 3)) base = 80;
      set_hash(c, 0.0, SCENE_SIDE, 4, base, width, c[0], 1'b0, age_limit);
      set_ring(c, ring_log2, watermark);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      longint done;
      commit_now(c, done);
    end
    u_ray.scene_low = '{0.0, 0.0, 0.0};
    u_ray.scene_extent = '{SCENE_SIDE, SCENE_SIDE, SCENE_SIDE};
    u_ray.grid_bits = 4;
    for (int c = 0; c < NUM_CTX; c++) check_epoch_regs(c);
  endtask

  // Queue coherent warps of random contexts from mask, keeping the driver's queue short
  task automatic feed(int warps, logic [NUM_CTX-1:0] mask = '1, int warp_max = 32);
    int ctx;
    for (int w = 0; w < warps; w++) begin
      while (u_ray.queued() > 128) @(posedge clk);
      do ctx = $urandom_range(NUM_CTX - 1, 0); while (!mask[ctx]);
      u_ray.queue_coherent_warp(ctx, $urandom_range(warp_max, 1));
    end
  endtask

  task automatic wait_sent();
    while ((u_ray.queued() != 0) || ray_valid) @(posedge clk);
  endtask

  task automatic sort_finish(string what);
    flush_all();
    drain(what);
    repeat (100) @(posedge clk);
    check_idle_regs();
    stop_consumers();
  endtask

  // Packets of a (context, epoch, bin) are the threshold groups of its arrivals, then the rest
  function automatic void check_groups();
    int threshold;
    int lists;
    lists = 0;
    foreach (list_sizes[key]) begin
      threshold = cfg_hist[key/(65536*256)][(key/256)%65536].threshold16 ? 16 : 8;
      for (int i = 0; i < list_sizes[key].size(); i++) begin
        if ((i < list_sizes[key].size() - 1) && (list_sizes[key][i] != threshold)) begin
          fail($sformatf(
               "list %h packet %0d has %0d rays, threshold %0d", key, i, list_sizes[key][i], threshold
               ));
        end
        if (list_sizes[key][i] > threshold) fail($sformatf("list %h packet over threshold", key));
      end
      lists++;
    end
    note($sformatf("packet sizes of %0d lists are threshold groups", lists));
  endfunction

  // Random warps on four contexts with invalid rays, idle cycles and backpressure everywhere
  task automatic sort_basic(int warps = 160);
    reset_block();
    wait_init();
    check_reset_regs();
    sort_setup(32'h400, 1'b1);
    start_consumers();
    u_ray.invalid_percent = 3;
    u_ray.idle_percent = 20;
    u_sink.hit_ready_percent = 60;
    start_measure();
    feed(warps);
    wait_sent();
    report_queues(SORT_DRAIN_RATE);
    sort_finish("sort_basic");
    if (published == 0) fail("no ray published");
  endtask

  // Threshold and flush releases only: packets are exact groups, and bypass keeps arrival order
  task automatic sort_order();
    logic [31:0] value;
    reset_block();
    wait_init();
    sort_setup(32'hffff, 1'b0, 6);
    set_shadow(3, CREG_RELEASE, 32'h3);
    begin
      longint done;
      commit_now(3, done);
    end
    consume_gap_min = 20;
    consume_gap_max = 60;
    start_consumers();
    u_ray.idle_percent = 75;
    u_mem.aw_ready_percent = 90;
    u_mem.w_ready_percent = 90;
    start_measure();
    feed(120);
    wait_sent();
    report_queues(SORT_DRAIN_RATE);
    sort_finish("sort_order");
    check_groups();
    read_reg(REG_PERF_BASE + 4 * PERF_AGE_RELEASES, value);
    if (value != 0) fail($sformatf("%0d age releases with the age limit at its maximum", value));
  endtask

  // Commits mid-stream: epochs, the zero-stall and 8-cycle targets, a held commit
  task automatic sort_commit();
    longint done;
    longint stalls;
    longint worst_first;
    longint first_new;
    logic [31:0] status;
    logic [31:0] inflight;
    logic [31:0] value;
    int ctx;

    reset_block();
    wait_init();
    sort_setup();
    start_consumers();
    u_ray.idle_percent = 50;
    worst_first = 0;

    // one commit per context while every context keeps sending rays back to back
    for (int round = 0; round < 2 * NUM_CTX; round++) begin
      ctx = round % NUM_CTX;
      feed(20);
      wait_sent();
      repeat (200) @(posedge clk);
      wait_bank_idle(ctx);
      set_hash(ctx, 0.0, SCENE_SIDE, 2 + round % 3, 32 * ctx + 16 * (round % 2), 4, round[0], 1'b0,
               32'h200 + 32'h40 * round);
      u_ray.idle_percent = 0;
      u_ray.idle_bursts  = 1'b0;
      for (int i = 0; i < 96; i++) begin
        u_ray.queue_ordered(u_ray.key_ray(u_ray.random_key(), (i % 2 == 0) ? ctx : (i / 2) % NUM_CTX
                            ));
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
      u_ray.idle_percent = 50;
      u_ray.idle_bursts = 1'b1;

      // first ray of the context that the block took after the commit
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
      check_epoch_regs(ctx);
    end
    note($sformatf(
         "commit targets: zero stall cycles held, first new-epoch ray at most %0d cycles (limit %0d)",
         worst_first,
         COMMIT_FIRST_RAY_LIMIT
         ));

    // a commit held by old-epoch rays: shadow writes are refused and a second COMMIT does nothing
    feed(30, 4'b0001);
    wait_sent();
    wait_bank_idle(0);
    u_mem.aw_ready_percent = 0;
    repeat (20) @(posedge clk);
    commit_now(0, done);
    u_ray.hold[0] = 1'b1;
    while (u_ray.presenting(0)) @(posedge clk);
    read_reg(creg(0, cur_seq[0][0] ? CREG_INFLIGHT0 : CREG_INFLIGHT1), inflight);
    u_apb.write(creg(0, CREG_CMD), 32'h1 << CMD_COMMIT);
    read_reg(creg(0, CREG_STATUS), status);
    if (inflight == 0) fail("no old-epoch ray in flight with the ring writes held");
    if (!status[STATUS_COMMIT_PENDING]) fail("commit with old-epoch rays in flight is not pending");
    u_apb.write_expect_error(creg(0, CREG_AGE_LIMIT), 32'h123);
    u_apb.write(creg(0, CREG_CMD), 32'h1 << CMD_COMMIT);
    read_reg(creg(0, CREG_STATUS), status);
    if (!status[STATUS_COMMIT_PENDING]) fail("commit fired with old-epoch rays unwritten");
    u_mem.aw_ready_percent = 70;
    do begin
      repeat (20) @(posedge clk);
      read_reg(creg(0, CREG_STATUS), status);
    end while (status[STATUS_COMMIT_PENDING]);
    commit_fired(0, u_apb.done_cycle);
    u_ray.hold[0] = 1'b0;
    check_epoch_regs(0);
    read_reg(creg(0, CREG_AGE_LIMIT), value);
    if (value == 32'h123) fail("a shadow write while the commit was pending took effect");
    if (u_apb.errors != 0) fail("shadow write during a pending commit was not refused");
    u_apb.errors = 0;

    // retire bits: set once the old epochs drained, cleared by writing one
    feed(40);
    wait_sent();
    sort_finish("sort_commit");
    read_reg(REG_IRQ_STATUS, value);
    if (value[11:8] != 4'hf) fail($sformatf("retire bits %b after the commits", value[11:8]));
    u_apb.write(REG_IRQ_STATUS, 32'h0000_0f00);
    read_reg(REG_IRQ_STATUS, value);
    if (value[11:8] != 4'h0) fail("retire bits not cleared by writing one");
  endtask

  // A commit while a threshold packet is written: context 2 in bypass with threshold 16 takes 16
  // rays back to back and commits 0 to 38 cycles after the last of them, moving its bypass bin. The
  // next group is the first of the new epoch. Every ring entry is checked against the epoch and bin
  // of its rays, and each group of 16 must leave in its own list sequence. A commit that fires
  // before the last rays of the group reach the store releases the list early, so the group may
  // leave in two entries.
  task automatic sort_commit_issue();
    longint done;
    longint accept16;
    longint fire[$];
    longint last_ray[$];
    logic [TAG_W-1:0] tag;
    int packet_lists[$];
    int list;
    int total;
    int mid_write;
    string sizes;
    reset_block();
    wait_init();
    sort_setup(32'h100);
    set_shadow(2, CREG_RELEASE, 32'h3);
    set_shadow(2, CREG_BIN_RANGE, {21'b0, 3'd5, 8'd64});
    wait_bank_idle(2);
    commit_now(2, done);
    start_consumers();
    u_ray.idle_percent = 0;
    u_ray.idle_bursts = 1'b0;
    for (int offset = 0; offset <= 38; offset += 2) begin
      wait_bank_idle(2);
      set_shadow(2, CREG_BIN_RANGE, {21'b0, 3'd5, 8'(64 + 8 * ((offset / 2 + 1) % 2))});
      for (int i = 0; i < 16; i++) u_ray.queue_ordered(u_ray.key_ray(u_ray.random_key(), 2));
      tag = u_ray.ordered[$].ray.tag;
      while (!live.exists(tag)) @(posedge clk);
      accept16 = live[tag].accept_cycle;
      last_ray.push_back(accept16);
      packet_lists.push_back(live[tag].list);

      // the commit is free to fire, so it fires in the cycle after the write
      repeat (offset) @(posedge clk);
      u_apb.write_timed(creg(2, CREG_CMD), 32'h1 << CMD_COMMIT, done);
      commit_fired(2, done + 1);
      fire.push_back(done + 1);
    end

    // rays of the last epoch, after the cycle in which a ray would keep the old bit
    repeat (4) @(posedge clk);
    for (int i = 0; i < 4; i++) u_ray.queue_ordered(u_ray.key_ray(u_ray.random_key(), 2));
    wait_sent();
    sort_finish("sort_commit_issue");

    // every group left whole in its old-epoch list; count the commits that fired during its write
    mid_write = 0;
    foreach (packet_lists[i]) begin
      total = 0;
      sizes = "";
      list = packet_lists[i];
      if (list_sizes.exists(list)) begin
        for (int j = 0; j < list_sizes[list].size(); j++) begin
          total += list_sizes[list][j];
          sizes = {sizes, $sformatf(" %0d", list_sizes[list][j])};
          if ((fire[i] >= list_write_from[list][j]) && (fire[i] <= list_write_to[list][j])) mid_write++;
        end
      end
      note($sformatf("group %0d: commit %0d cycles after its last ray, entries of%s rays", i,
                     fire[i] - 1 - last_ray[i], sizes));
      if (total != 16) fail($sformatf("group %0d left %0d rays in its old-epoch list", i, total));
    end
    note($sformatf("%0d of %0d commits fired while an entry of their group was written", mid_write,
                   packet_lists.size()));
    if (mid_write == 0) fail("no commit fired while its group was written");
  endtask

  // Abort mid-traffic, with a commit written while the abort is busy
  task automatic sort_abort();
    longint done;
    logic [31:0] status;
    int ctx;
    reset_block();
    wait_init();
    sort_setup(32'h300);
    start_consumers();
    u_ray.idle_percent = 10;
    for (int round = 0; round < 3; round++) begin
      ctx = 1 + round % 3;
      feed(40);
      repeat (300) @(posedge clk);

      // abort; rays of the context keep coming for a while and must all come back ABORTED
      u_apb.write_timed(creg(ctx, CREG_CMD), 32'h1 << CMD_ABORT, done);
      abort_from[ctx].push_back(done);
      abort_to[ctx].push_back(NEVER);
      for (int i = 0; i < 40; i++) u_ray.queue_coherent_warp(ctx, 1);
      u_apb.write(creg(ctx, CREG_CMD), 32'h1 << CMD_COMMIT);
      repeat (60) @(posedge clk);
      u_ray.hold[ctx] = 1'b1;
      while (u_ray.presenting(ctx)) @(posedge clk);
      do read_reg(creg(ctx, CREG_STATUS), status); while (status[STATUS_ABORT_BUSY]);
      abort_to[ctx][abort_to[ctx].size()-1] = u_apb.done_cycle;

      // the commit was held by the abort and fires once it ends
      while (status[STATUS_COMMIT_PENDING]) read_reg(creg(ctx, CREG_STATUS), status);
      commit_fired(ctx, u_apb.done_cycle);
      u_ray.hold[ctx] = 1'b0;
      check_epoch_regs(ctx);
      note($sformatf("abort of context %0d from cycle %0d to %0d", ctx, done, abort_to[ctx][$]));
    end
    feed(40);
    wait_sent();
    sort_finish("sort_abort");
    if (status_count[ST_ABORTED] == 0) fail("no ray returned ABORTED");
  endtask

  // Valid rays not yet written: of ctx when own is set, else of every other context
  function automatic int open_rays_of(int ctx, logic own, longint accepted_before);
    int count;
    count = 0;
    foreach (live[tag]) begin
      if (((int'(live[tag].ray.ctx) == ctx) == own) && live[tag].valid_ray && !live[tag].written &&
            (live[tag].accept_cycle < accepted_before)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Wait until the bank that the next commit of ctx overwrites holds no ray
  task automatic wait_bank_idle(int ctx);
    logic [31:0] inflight;
    do begin
      read_reg(creg(ctx, cur_seq[ctx][0] ? CREG_INFLIGHT0 : CREG_INFLIGHT1), inflight);
      if (inflight != 0) repeat (50) @(posedge clk);
    end while (inflight != 0);
  endtask

  // Flush of one context releases its open lists and no other context's
  task automatic sort_flush();
    logic [31:0] status;
    longint done;
    int open_rays;
    int others_before;
    int others_after;
    reset_block();
    wait_init();
    sort_setup(32'hffff);
    start_consumers();
    u_ray.idle_percent = 60;
    for (int round = 0; round < 4; round++) begin
      feed(12, 4'b1111, 6);
      wait_sent();
      repeat (1500) @(posedge clk);
      others_before = open_rays_of(round, 1'b0, NEVER);
      u_apb.write_timed(creg(round, CREG_CMD), 32'h1 << CMD_FLUSH, done);
      do read_reg(creg(round, CREG_STATUS), status); while (status[STATUS_FLUSH_BUSY]);
      repeat (1500) @(posedge clk);
      open_rays = open_rays_of(round, 1'b1, done);
      others_after = open_rays_of(round, 1'b0, NEVER);
      note($sformatf(
           "flush of context %0d: %0d of its rays accepted before it still unwritten, other contexts %0d open before and %0d after",
           round,
           open_rays,
           others_before,
           others_after
           ));
      if (open_rays != 0)
        fail($sformatf("flush of context %0d left %0d rays in bins", round, open_rays));
      if (others_after != others_before)
        fail($sformatf("flush of context %0d released other contexts' lists", round));
    end
    sort_finish("sort_flush");
  endtask

  // SLVERR and DECERR on ring entry writes: the entry's rays and later ones come back FAULT
  task automatic sort_ring_error();
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    logic [31:0] value;
    addr_t first_addr[NUM_CTX];
    logic seen[NUM_CTX];
    reset_block();
    wait_init();
    sort_setup(32'h300, 1'b0, 3);
    u_apb.write(REG_IRQ_ENABLE, 32'h0f0);
    start_consumers();
    u_mem.add_error_rule(ring_base[2] + 40'd3 * RING_ENTRY_BYTES,
                         ring_base[2] + 40'd3 * RING_ENTRY_BYTES + RING_ENTRY_BYTES - 1, 1'b1,
                         AXI_SLVERR, 1);
    u_mem.add_error_rule(ring_base[0] + 40'd5 * RING_ENTRY_BYTES,
                         ring_base[0] + 40'd5 * RING_ENTRY_BYTES + RING_ENTRY_BYTES - 1, 1'b1,
                         AXI_DECERR, 2);
    u_ray.idle_percent = 10;
    feed(80);
    wait_sent();

    // random packet errors as well
    u_mem.error_id_low = AXI_WID_PACKET_BASE;
    u_mem.error_id_high = AXI_WID_PACKET_BASE + NUM_CTX - 1;
    u_mem.write_error_permille = 30;
    feed(80);
    wait_sent();
    u_mem.write_error_permille = 0;
    sort_finish("sort_ring_error");
    if (status_count[ST_FAULT] == 0) fail("no ray returned FAULT");

    // fault records: first error's address and response, count of errors
    foreach (seen[c]) seen[c] = 1'b0;
    foreach (u_mem.injected[i]) begin
      int c;
      c = int'(u_mem.injected[i].id) - AXI_WID_PACKET_BASE;
      if ((c >= 0) && (c < NUM_CTX) && !seen[c]) begin
        seen[c] = 1'b1;
        first_addr[c] = u_mem.injected[i].addr;
      end
    end
    read_reg(REG_IRQ_STATUS, value);
    for (int c = 0; c < NUM_CTX; c++) begin
      read_reg(creg(c, CREG_FAULT_INFO), info);
      read_reg(creg(c, CREG_FAULT_ADDR_LO), addr_lo);
      read_reg(creg(c, CREG_FAULT_ADDR_HI), addr_hi);
      note($sformatf(
           "context %0d: %0d failed entry writes, FAULT_INFO %h, FAULT_ADDR %h",
           c,
           ring_errors[c],
           info,
           {
             addr_hi[7:0], addr_lo
           }
           ));
      if (int'(info[31:16]) != ((ring_errors[c] > 65535) ? 65535 : int'(ring_errors[c]))) begin
        fail($sformatf("context %0d fault count %0d, %0d errors given", c, info[31:16], ring_errors[c]
             ));
      end
      if (!seen[c]) continue;
      if (info[2:0] != FAULT_PACKET) fail($sformatf("context %0d fault kind %0d", c, info[2:0]));
      if ({addr_hi[7:0], addr_lo} != first_addr[c]) begin
        fail($sformatf(
             "context %0d fault address %h, first error at %h",
             c,
             {
               addr_hi[7:0], addr_lo
             },
             first_addr[c]
             ));
      end
      // the record keeps the response of the first error, and a rewound entry may fail again with another
      foreach (u_mem.injected[i]) begin
        if ((int'(u_mem.injected[i].id) == AXI_WID_PACKET_BASE + c) &&
            (u_mem.injected[i].addr == first_addr[c])) begin
          if (info[4:3] != u_mem.injected[i].resp) begin
            fail($sformatf("context %0d fault response %0d, first error answered %0d", c, info[4:3],
                           u_mem.injected[i].resp));
          end
          break;
        end
      end
      if (!value[4+c]) fail($sformatf("context %0d fault bit clear in IRQ_STATUS", c));
      u_apb.write(creg(c, CREG_FAULT_INFO), 32'h0);
      u_apb.expect_read(creg(c, CREG_FAULT_INFO), 32'h0);
    end
    read_reg(REG_IRQ_STATUS, value);
    if (value[7:4] != 0) fail("fault bits still set after the records were cleared");
    @(posedge clk);
    if (irq) fail("irq still high after the fault records were cleared");
  endtask

  // A full ring holds only its own context; the ring interrupt; RING_RPTR rules; drain
  task automatic sort_ring_full();
    logic [31:0] wptr;
    logic [31:0] value;
    longint other_before;
    reset_block();
    wait_init();
    sort_setup(32'h200, 1'b0, 2, 3);
    u_apb.write(REG_IRQ_ENABLE, 32'h00f);
    consume_on[0] = 1'b0;
    start_consumers();
    u_ray.idle_percent = 30;
    feed(60, 4'b0011);
    wait_sent();
    repeat (3000) @(posedge clk);

    // context 0 stops at four entries while context 1 goes on
    read_reg(creg(0, CREG_RING_WPTR), wptr);
    if (wptr != 4) fail($sformatf("full ring of four entries has RING_WPTR %0d", wptr));
    if (!irq) fail("irq low with the ring at its watermark");
    read_reg(REG_IRQ_STATUS, value);
    if (!value[0]) fail("ring bit of context 0 clear at the watermark");
    other_before = packets_written[1];
    feed(20, 4'b0010);
    wait_sent();
    repeat (2000) @(posedge clk);
    if (packets_written[1] == other_before)
      fail("context 1 stopped behind the full ring of context 0");
    read_reg(creg(0, CREG_STATUS), value);
    if (value[STATUS_RING_EMPTY]) fail("RING_EMPTY set with a full ring");

    // RING_RPTR may not pass RING_WPTR or move back
    u_apb.write_expect_error(creg(0, CREG_RING_RPTR), 32'd5);
    consume_ring(0, 1'b0);
    u_apb.write(creg(0, CREG_RING_RPTR), 32'd2);
    u_apb.write_expect_error(creg(0, CREG_RING_RPTR), 32'd1);
    u_apb.expect_read(creg(0, CREG_RING_RPTR), 32'd2);
    repeat (200) @(posedge clk);
    u_apb.write(creg(0, CREG_RING_RPTR), sw_rptr[0]);
    consume_on[0] = 1'b1;
    if (u_apb.errors != 0) fail("RING_RPTR rules");
    u_apb.errors = 0;
    sort_finish("sort_ring_full");
    @(posedge clk);
    if (irq) fail("irq high with every ring consumed");
  endtask

  // Resets in mid-traffic; every port is tried in the first cycle after initialization
  task automatic sort_reset(int rounds = 3);
    logic [31:0] data;
    logic slverr;
    int reset_cycles;
    reset_block();
    wait_init();
    for (int round = 0; round <= rounds; round++) begin
      sort_setup(32'h300);
      start_consumers();
      u_ray.idle_percent = 15;
      u_sink.hit_ready_percent = 70;
      feed(40 + 20 * round);
      if (round == rounds) break;
      repeat ($urandom_range(3000, 500)) @(posedge clk);

      // reset with traffic open: a ray, an APB read, hit_ready, a stray verdict, the AXI readies
      // and a stray write response all wait through it
      stop_consumers();
      reset_cycles = (round == 0) ? RESET_MIN_CYCLES : $urandom_range(24, RESET_MIN_CYCLES);
      note($sformatf(
           "reset %0d of %0d cycles with %0d rays open, %0d AXI transactions outstanding",
           round + 1,
           reset_cycles,
           live.size(),
           u_mem.outstanding()
           ));
      u_sink.ready_in_reset  = 1'b1;
      u_sink.verdict_in_reset = 1'b1;
      u_mem.ready_in_reset = 1'b1;
      u_mem.stray_in_reset = 1'b1;
      u_mem.aw_ready_percent = 100;
      u_mem.w_ready_percent  = 100;
      u_mem.b_valid_percent  = 100;
      u_mem.latency_min = 1;
      u_mem.latency_max = 4;

      // offer an invalid ray and reset in the cycle it is on the port, so that the reset meets a ray
      u_ray.queue_ray(u_ray.invalid_ray(u_ray.key_ray(u_ray.random_key(), 0), 1));
      @(posedge clk iff ray_valid);
      fork
        reset_block(reset_cycles);
        begin
          // an invalid ray, so that its context is idle again before the ring is set up
          repeat (3) @(posedge clk);
          u_ray.queue_ray(u_ray.invalid_ray(u_ray.key_ray(u_ray.random_key(), 0), 1));
          u_apb.access(1'b0, REG_ID, 32'h0, 4'h0, data, slverr);
        end
      join
      while (!init_done) @(posedge clk);
      while (u_apb.busy) @(posedge clk);
      if (u_apb.done_cycle != init_cycle) begin
        fail($sformatf(
             "APB read in reset completed at cycle %0d, initialization ended at %0d",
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
      u_sink.ready_in_reset  = 1'b0;
      u_sink.verdict_in_reset = 1'b0;
      u_mem.ready_in_reset = 1'b0;
      u_mem.stray_in_reset = 1'b0;
      check_reset_regs();
      drain("sort_reset held ray");
      u_mem.aw_ready_percent = 70;
      u_mem.w_ready_percent  = 70;
      u_mem.b_valid_percent  = 80;
      u_mem.latency_min = 60;
      u_mem.latency_max = 200;
    end
    wait_sent();
    sort_finish("sort_reset");
  endtask

  // Invalid rays of every kind and valid rays at the edges of the rules
  task automatic sort_invalid();
    ray_t  base;
    ray_t  ray;
    fp32_t nans [4];
    reset_block();
    wait_init();
    sort_setup();
    start_consumers();
    nans = '{32'h7fc0_0000, 32'hffc0_0000, 32'h7f80_0001, 32'hffbf_ffff};
    for (int c = 0; c < NUM_CTX; c++) begin
      base = u_ray.key_ray(u_ray.random_key(), c);

      // a NaN in each of the eight fields
      for (int field = 0; field < 8; field++) begin
        foreach (nans[n]) begin
          ray = base;
          case (field)
            0: ray.org.x = nans[n];
            1: ray.org.y = nans[n];
            2: ray.org.z = nans[n];
            3: ray.tmin = nans[n];
            4: ray.dir.x = nans[n];
            5: ray.dir.y = nans[n];
            6: ray.dir.z = nans[n];
            default: ray.tmax = nans[n];
          endcase
          u_ray.queue_ray(ray);
        end
      end

      // zero directions with every sign, tmin above tmax
      for (int signs = 0; signs < 8; signs++) begin
        ray = base;
        ray.dir = vec_make({signs[0], 31'b0}, {signs[1], 31'b0}, {signs[2], 31'b0});
        u_ray.queue_ray(ray);
      end
      ray = base;
      ray.tmin = fp_bits(2.0);
      ray.tmax = fp_bits(1.5);
      u_ray.queue_ray(ray);
      ray.tmin = 32'h0000_0002;
      ray.tmax = 32'h0000_0001;
      u_ray.queue_ray(ray);

      // valid: tmin equal to tmax, signed zeros, infinities, denormal and single-axis directions,
      // origins outside the scene box
      ray = base;
      ray.tmin = fp_bits(3.0);
      ray.tmax = fp_bits(3.0);
      u_ray.queue_ray(ray);
      ray.tmin = FP_POS_ZERO;
      ray.tmax = FP_NEG_ZERO;
      u_ray.queue_ray(ray);
      ray.tmin = FP_NEG_INF;
      ray.tmax = FP_POS_INF;
      u_ray.queue_ray(ray);
      ray = base;
      ray.dir = vec_make(32'h0000_0001, FP_NEG_ZERO, FP_POS_ZERO);
      u_ray.queue_ray(ray);
      ray.dir = vec_make(FP_NEG_ZERO, 32'h8000_0003, 32'h007f_ffff);
      u_ray.queue_ray(ray);
      ray.dir = vec_make(FP_NEG_ZERO, FP_NEG_ZERO, FP_NEG_INF);
      u_ray.queue_ray(ray);
      ray = base;
      ray.org = vec_make(fp_bits(-5.0), fp_bits(1.0e30), FP_POS_INF);
      u_ray.queue_ray(ray);
      ray.org = vec_make(FP_NEG_INF, FP_NEG_ZERO, fp_bits(SCENE_SIDE));
      u_ray.queue_ray(ray);
      ray.dir = vec_make(fp_bits(1.0), fp_bits(-1.0), fp_bits(1.0));
      u_ray.queue_ray(ray);
    end
    wait_sent();
    sort_finish("sort_invalid");
    if (status_count[ST_INVALID] != 4 * (32 + 8 + 2)) begin
      fail($sformatf("%0d INVALID results, expected %0d", status_count[ST_INVALID], 4 * 42));
    end
  endtask

  // Sparse rays: lists leave by age, within the age limit plus 40 cycles
  task automatic sort_age();
    logic [31:0] value;
    reset_block();
    wait_init();
    sort_setup();
    for (int c = 0; c < NUM_CTX; c++) set_shadow(c, CREG_AGE_LIMIT, 32'(60 + 150 * c));
    for (int c = 0; c < NUM_CTX; c++) begin
      longint done;
      commit_now(c, done);
    end
    consume_gap_min = 20;
    consume_gap_max = 80;
    start_consumers();
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.latency_min = 60;
    u_mem.latency_max = 120;
    u_ray.idle_bursts = 1'b1;
    u_ray.idle_p = 0.02;
    u_ray.burst_p = 0.5;
    check_age = 1'b1;
    start_measure();
    feed(60, 4'b1111, 8);
    wait_sent();
    report_queues(SORT_DRAIN_RATE);
    drain("sort_age");
    check_age = 1'b0;
    read_reg(REG_PERF_BASE + 4 * PERF_AGE_RELEASES, value);
    note($sformatf(
         "%0d lists released by age, oldest ray %0d cycles at its packet write, at most %0d cycles past the age limit when the write port was free",
         value,
         age_max,
         age_excess_max
         ));
    if (value == 0) fail("no list released by age");
    sort_finish("sort_age");
  endtask

  // Fill the store through one bin of context 0, whose two-entry ring is left unread, and return
  // the rays held when the intake has stalled: those accepted and not in a written ring entry. The
  // rays come in coherent warps for a bypassed bin, or all with one key.
  task automatic fill_one_bin(int fill, logic one_key, output longint held);
    longint stall_cycles;
    longint accepted_before;
    longint written_before;
    ray_t same;
    logic used_bins[int];
    // start after the cycle in which a ray would keep the epoch before the last commit
    repeat (4) @(posedge clk);
    accepted_before = accepted_valid;
    written_before = written_rays;
    consume_on[0] = 1'b0;
    same = u_ray.key_ray(u_ray.random_key(), 0);
    for (int i = 0; i < (STORE_RAYS + 200) / 32; i++) begin
      if (!one_key) u_ray.queue_coherent_warp(0);
      else for (int j = 0; j < 32; j++) u_ray.queue_ray(same, 0, j == 31);
    end
    stall_cycles = 0;
    repeat (STORE_RAYS + 2000) begin
      @(posedge clk);
      if (ray_valid && !ray_ready) stall_cycles++;
    end
    held = (accepted_valid - accepted_before) - (written_rays - written_before);
    note($sformatf(
         "store full %0d: %0d rays accepted, %0d written to the ring, %0d held, %0d stall cycles",
         fill,
         accepted_valid - accepted_before,
         written_rays - written_before,
         held,
         stall_cycles
         ));
    if (stall_cycles == 0) fail("the intake never stalled with the store full");
    foreach (live[tag]) if (live[tag].valid_ray) used_bins[live[tag].bin] = 1'b1;
    if (used_bins.size() != 1) begin
      fail($sformatf("the rays of fill %0d are in %0d bins", fill, used_bins.size()));
    end

    // a stall with fewer rays held than the store has entries means an entry was lost
    if (held < STORE_RAYS)
      fail($sformatf("intake stalled with %0d rays held, the store has %0d entries", held, STORE_RAYS));
    consume_on[0] = 1'b1;
    wait_sent();
    drain($sformatf("sort_store_full one bin, fill %0d", fill));
  endtask

  // One bin until the store is full, twice, then a low high watermark with many open lists
  task automatic sort_store_full();
    longint held[2];
    int small_packets;
    logic [31:0] value;
    reset_block();
    wait_init();
    sort_setup(32'hffff, 1'b0, 6);
    set_shadow(0, CREG_RELEASE, 32'h3);
    set_ring(0, 1, 0);
    begin
      longint done;
      commit_now(0, done);
    end
    consume_on[0] = 1'b0;
    start_consumers();

    // context 0 in bypass: the store fills and the intake stops, and after the drain it fills again
    // to the same level, with every ray hashing to one bin
    u_ray.idle_percent = 0;
    u_ray.idle_bursts  = 1'b0;
    consume_gap_min = 10;
    consume_gap_max = 40;
    fill_one_bin(1, 1'b0, held[0]);
    set_shadow(0, CREG_RELEASE, 32'h1);
    begin
      longint done;
      wait_bank_idle(0);
      commit_now(0, done);
    end
    fill_one_bin(2, 1'b1, held[1]);
    consume_gap_min = 50;
    consume_gap_max = 400;
    if (held[1] != held[0]) begin
      fail($sformatf("second fill held %0d rays, the first %0d", held[1], held[0]));
    end

    // a high watermark of 256 releases the oldest open lists while the writes are held
    u_apb.write(REG_STORE_HWM, 32'd256);
    u_mem.aw_ready_percent = 0;
    u_ray.idle_percent = 5;
    feed(60, 4'b1110, 16);
    wait_sent();
    repeat (500) @(posedge clk);
    u_mem.aw_ready_percent = 70;
    repeat (4000) @(posedge clk);
    small_packets = 0;
    foreach (list_sizes[key]) begin
      if (key < 65536 * 256) continue;
      for (int i = 0; i < list_sizes[key].size(); i++) if (list_sizes[key][i] < 8) small_packets++;
    end
    note($sformatf(
         "%0d packets under eight rays left by the watermark before any flush", small_packets));
    if (small_packets == 0) fail("no release below the threshold with the store over its watermark");
    read_reg(REG_PERF_BASE + 4 * PERF_INTAKE_STALL, value);
    note($sformatf("PERF_2 intake stall cycles %0d", value));
    sort_finish("sort_store_full");
  endtask

  // Bits 321:290 are user bits in this build: NaN patterns, negatives and infinities there make no
  // ray invalid and reach the ring bit for bit, which the ring checks compare
  task automatic sort_user_time();
    ray_t ray;
    fp32_t patterns[12];
    int count;
    patterns = '{
        32'h7fc0_0000,
        32'hffc0_0000,
        32'h7f80_0001,
        32'hffff_ffff,
        32'h7fff_ffff,
        32'hff80_0000,
        32'h7f80_0000,
        32'h8000_0000,
        32'h8000_0001,
        32'hbf80_0000,
        32'hc2c8_0000,
        32'h3f80_0001
    };
    reset_block();
    wait_init();
    sort_setup();
    start_consumers();
    count = 0;
    for (int i = 0; i < 480; i++) begin
      ray = u_ray.key_ray(u_ray.random_key(), i % NUM_CTX);
      if (i % 2 == 0) ray.ray_time = patterns[(i/2)%12];
      u_ray.queue_ray(ray, 0, (i % 16) == 15);
      if (sf_is_nan(ray.ray_time) || ray.ray_time[31]) count++;
    end
    note($sformatf("%0d of 480 rays with a NaN pattern or the sign bit in bits 321:290", count));
    wait_sent();
    sort_finish("sort_user_time");
    if (status_count[ST_INVALID] != 0) fail($sformatf("%0d rays returned INVALID", status_count[ST_INVALID]));
    if (published != accepted) fail($sformatf("%0d rays published of %0d accepted", published, accepted));
  endtask

  task automatic run_sort_test(string name);
    case (name)
      "sort_basic": begin
        int warps;
        if (!$value$plusargs("warps=%d", warps)) warps = 160;
        sort_basic(warps);
      end
      "sort_order": sort_order();
      "sort_commit": sort_commit();
      "sort_commit_issue": sort_commit_issue();
      "sort_abort": sort_abort();
      "sort_flush": sort_flush();
      "sort_flush_intake": sort_flush_intake();
      "sort_open_lists": sort_open_lists();
      "sort_reset_access": sort_reset_access();
      "sort_ring_error": sort_ring_error();
      "sort_ring_full": sort_ring_full();
      "sort_reset": sort_reset();
      "sort_invalid": sort_invalid();
      "sort_age": sort_age();
      "sort_store_full": sort_store_full();
      "sort_user_time": sort_user_time();
      default: $fatal(1, "no sort-only test %s", name);
    endcase
  endtask
