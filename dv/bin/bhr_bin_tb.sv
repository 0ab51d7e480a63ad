// Bin manager testbench
module bhr_bin_tb
  import bhr_pkg::*;
  import bhr_bin_pkg::*;
#(
    parameter int BUILD_SEL = 0
);

  localparam build_e BUILD = build_e'(BUILD_SEL);
  localparam int DEPTH = store_depth(BUILD);
  localparam int BINS = num_bins(BUILD);
  localparam int LISTS = 2 * BINS;
  localparam int INIT_LIMIT = (BUILD == BUILD_SORT) ? 2100 : 1100;
  localparam int LIMIT_BASE = 200;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam string BUILD_NAME = (BUILD == BUILD_SORT) ? "sort-only" : "full";

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Unit and its interfaces
  bhr_vr_if #(.T(keyed_ray_t)) ray_in ();
  bhr_vr_if #(.T(hit_t)) aborted ();
  bhr_pkt_if pkt ();
  bhr_cfg_if cfg ();
  bhr_evt_if evt ();

  ctx_cfg_t   [  NUM_CTX-1:0][1:0] bank;
  logic       [  NUM_CTX-1:0]      epoch;
  logic       [  NUM_CTX-1:0]      abort;
  logic       [  NUM_CTX-1:0]      flush;
  logic       [  NUM_CTX-1:0]      commit;
  logic       [STORE_IDX_W:0]      store_hwm;
  logic       [  NUM_CTX-1:0]      take;
  logic                            pkt_ready;
  logic                            aborted_ready;
  logic                            ray_valid;
  keyed_ray_t                      ray_data;

  assign cfg.bank = bank;
  assign cfg.epoch = epoch;
  assign cfg.abort = abort;
  assign cfg.flush = flush;
  assign cfg.commit = commit;
  assign cfg.global_cfg = '{spill_base: '0, spill_stride: '0, store_hwm: store_hwm, quota: '0};
  assign cfg.ring = '0;
  assign cfg.init_done = '1;
  assign cfg.ring_rptr = '0;
  assign ray_in.valid = ray_valid;
  assign ray_in.data = ray_data;
  assign pkt.take = take;
  assign pkt.ready = pkt_ready;
  assign aborted.ready = aborted_ready;

  bhr_bin #(
      .BUILD(BUILD)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .ray_in (ray_in),
      .pkt    (pkt),
      .aborted(aborted),
      .cfg    (cfg),
      .evt    (evt)
  );

  bhr_bin_sb #(
      .BUILD(BUILD)
  ) u_sb (
      .clk           (clk),
      .rst_n         (rst_n),
      .ray_valid     (ray_in.valid),
      .ray_ready     (ray_in.ready),
      .ray_data      (ray_in.data),
      .pkt_valid     (pkt.valid),
      .pkt_ready     (pkt.ready),
      .pkt_data      (pkt.data),
      .head_count    (pkt.head_count),
      .aborted_valid (aborted.valid),
      .aborted_ready (aborted.ready),
      .aborted_data  (aborted.data),
      .bank          (bank),
      .abort         (abort),
      .flush         (flush),
      .commit        (commit),
      .epoch         (epoch),
      .store_hwm     (store_hwm),
      .release_valid (u_dut.release_valid),
      .release_ctx   (u_dut.release_ctx),
      .release_count (u_dut.release_count),
      .release_list  (u_dut.release_list),
      .release_reason(u_dut.release_reason)
  );

  // Ray source: the intake queue of the key generator, stamping the epoch at generation
  keyed_ray_t             source       [$];
  int                     send_percent;
  logic       [TAG_W-1:0] next_tag;

  // Valid rays only, as the key generator passes them: finite fields, a nonzero direction and
  // tmin not above tmax
  function automatic fp32_t finite(logic [7:0] exponent_max);
    return {1'($urandom), 8'($urandom_range(int'(exponent_max), 1)), 23'($urandom)};
  endfunction

  function automatic keyed_ray_t make_ray(int c, int b);
    keyed_ray_t ray;
    ray.ray.user  = {$urandom, $urandom, $urandom};
    ray.ray.ray_time = finite(8'd254);
    ray.ray.ctx   = CTX_W'(c);
    ray.ray.flags = 8'($urandom);
    ray.ray.mask  = 8'($urandom);
    ray.ray.tag   = next_tag;
    ray.ray.tmin  = {1'b0, 8'($urandom_range(100, 1)), 23'($urandom)};
    ray.ray.tmax  = {1'b0, 8'($urandom_range(250, 101)), 23'($urandom)};
    ray.ray.dir   = {finite(8'd254), finite(8'd254), finite(8'd254)};
    ray.ray.org   = {finite(8'd254), finite(8'd254), finite(8'd254)};
    ray.bin       = BIN_W'(b);
    ray.epoch     = epoch[c];
    next_tag++;
    return ray;
  endfunction

  task automatic send(int c, int b);
    source.push_back(make_ray(c, b));
  endtask

  // A test may take the source over around a reset
  logic source_enable;

  always @(posedge clk) begin
    logic done;
    done = ray_valid && ray_in.ready;
    if (done) void'(source.pop_front());
    if (source_enable) begin
      if (ray_valid && !done) begin
        ray_valid <= 1'b1;
      end else if (source.size() != 0 && $urandom_range(99) < send_percent) begin
        ray_valid <= 1'b1;
        ray_data  <= source[0];
      end else begin
        ray_valid <= 1'b0;
      end
    end
  end

  // Consumer with random take and ready
  logic drain_on;
  int take_percent;
  int ready_percent;
  int aborted_percent;

  logic [NUM_CTX-1:0] take_enable;

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      take[c] <= drain_on && take_enable[c] && ($urandom_range(99) < take_percent);
    end
    pkt_ready <= drain_on && ($urandom_range(99) < ready_percent);
    aborted_ready <= $urandom_range(99) < aborted_percent;
  end

  // Commands last one cycle
  task automatic pulse_flush(int c);
    @(posedge clk);
    flush[c] <= 1'b1;
    @(posedge clk);
    flush[c] <= 1'b0;
  endtask

  // A commit fires with the old epoch, and the new bank and epoch show from the next cycle
  task automatic pulse_commit(int c, ctx_cfg_t new_cfg);
    @(posedge clk);
    commit[c] <= 1'b1;
    @(posedge clk);
    commit[c] <= 1'b0;
    epoch[c] <= !epoch[c];
    bank[c][!epoch[c]] <= new_cfg;
  endtask

  function automatic ctx_cfg_t make_cfg(logic threshold16, int limit);
    ctx_cfg_t value;
    value = '0;
    value.threshold16 = threshold16;
    value.age_limit = AGE_W'(limit);
    return value;
  endfunction

  task automatic configure_all(logic threshold16, int limit);
    for (int c = 0; c < NUM_CTX; c++) begin
      bank[c][0] <= make_cfg(threshold16, limit);
      bank[c][1] <= make_cfg(threshold16, limit);
    end
  endtask

  // Reset the unit, then wait for its initialization
  int failures;
  int passes;
  int test_errors;
  string test_name;

  // Event pulses, compared with the scoreboard's counts once the unit is idle
  int age_events;
  int packet_events;

  task automatic reset_dut();
    int init_cycles;
    rst_n <= 1'b0;
    source.delete();
    source_enable = 1'b1;
    ray_valid <= 1'b0;
    flush <= '0;
    commit <= '0;
    abort <= '0;
    epoch <= '0;
    drain_on <= 1'b1;
    take_enable <= '1;
    take_percent <= 100;
    ready_percent <= 100;
    aborted_percent <= 100;
    send_percent <= 100;
    store_hwm <= '1;
    configure_all(1'b1, 16'hffff);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    init_cycles = 0;
    @(posedge clk);
    while (!evt.store_init_done) begin
      @(posedge clk);
      init_cycles++;
    end
    if (init_cycles > INIT_LIMIT) begin
      $error("initialization took %0d cycles, limit %0d", init_cycles, INIT_LIMIT);
      test_errors++;
    end
    u_sb.clear_stats();
    age_events <= 0;
    packet_events <= 0;
  endtask

  // Release everything and wait until every ray has left
  task automatic drain_all(int limit = 100_000);
    longint start;
    drain_on <= 1'b1;
    start = cycle;
    while ((u_sb.held() != 0 || source.size() != 0 || ray_valid) && cycle - start < limit) begin
      for (int c = 0; c < NUM_CTX; c++) pulse_flush(c);
      repeat (20) @(posedge clk);
    end
    if (u_sb.held() != 0 || source.size() != 0) begin
      $error("%0d rays still held after %0d cycles", u_sb.held(), limit);
      test_errors++;
    end
    if (u_sb.reference.waiting() != 0) begin
      $error("reference model still holds %0d rays", u_sb.reference.waiting());
      test_errors++;
    end
    repeat (10) @(posedge clk);
  endtask

  task automatic begin_test(string name);
    test_name   = name;
    test_errors = 0;
    $display("[%0d] %s build: test %s", cycle, BUILD_NAME, name);
    reset_dut();
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      age_events <= 0;
      packet_events <= 0;
    end else begin
      age_events <= age_events + int'(evt.perf_age_release);
      packet_events <= packet_events + int'(evt.perf_packet);
    end
  end

  task automatic end_test();
    int errors;
    repeat (3 * LISTS) @(posedge clk);
    expect_that(
        age_events == u_sb.reason_count[REASON_AGE], $sformatf(
        "%0d age release events for %0d age releases", age_events, u_sb.reason_count[REASON_AGE]));
    expect_that(packet_events == u_sb.packets, $sformatf(
                "%0d packet events for %0d packets", packet_events, u_sb.packets));
    expect_that(evt.flush_busy == '0, "flush busy while idle");
    errors = test_errors + u_sb.errors;
    if (errors == 0) begin
      passes++;
      $display("[%0d] PASS %s: %0d rays in, %0d packet rays and %0d aborted out, %0d packets",
               cycle, test_name, u_sb.accepted, u_sb.drained, u_sb.aborted_count, u_sb.packets);
    end else begin
      failures++;
      $display("[%0d] FAIL %s: %0d errors", cycle, test_name, errors);
    end
    u_sb.errors = 0;
  endtask

  function automatic void expect_that(logic condition, string message);
    if (!condition) begin
      test_errors++;
      $error("%s: %s", test_name, message);
    end
  endfunction

  // All rays to one bin until the store is full
  task automatic test_one_bin();
    int stalled;
    begin_test("one_bin");
    drain_on <= 1'b0;
    for (int i = 0; i < DEPTH + 40; i++) send(0, 5);
    stalled = 0;
    while (stalled < 300) begin
      @(posedge clk);
      stalled = (ray_valid && !ray_in.ready) ? stalled + 1 : 0;
    end
    // The intake takes a ray only with a free store entry for it
    expect_that(u_sb.accepted == DEPTH, $sformatf(
                "%0d rays taken into a store of %0d", u_sb.accepted, DEPTH));
    expect_that(u_sb.drained == 0, "rays left while the drain was stopped");
    expect_that(u_dut.used == (STORE_IDX_W + 1)'(DEPTH), "store not full");
    drain_all();
    expect_that(u_sb.accepted == DEPTH + 40, "rays lost");
    expect_that(u_sb.reason_count[REASON_THRESHOLD] == (DEPTH + 40) / 16, "threshold releases");
    end_test();
  endtask

  // Threshold releases give consecutive groups of each bin's arrivals
  logic [TAG_W-1:0] arrivals      [NUM_CTX] [BINS][$];
  logic [TAG_W-1:0] packet_tags   [      $];
  logic [TAG_W-1:0] observed      [NUM_CTX] [BINS][$];
  int               observed_sizes[NUM_CTX] [BINS][$];
  logic             record_on;

  always @(posedge clk) begin
    if (record_on && ray_valid && ray_in.ready) begin
      arrivals[ray_data.ray.ctx][int'(ray_data.bin)%BINS].push_back(ray_data.ray.tag);
    end
    if (record_on && pkt.valid && pkt.ready) begin
      if (pkt.data.sop) packet_tags.delete();
      packet_tags.push_back(pkt.data.ray.tag);
      if (pkt.data.eop) begin
        foreach (packet_tags[i]) begin
          observed[pkt.data.ray.ctx][int'(pkt.data.bin)%BINS].push_back(packet_tags[i]);
        end
        observed_sizes[pkt.data.ray.ctx][int'(pkt.data.bin)%BINS].push_back(packet_tags.size());
      end
    end
  end

  task automatic test_threshold();
    int threshold[NUM_CTX];
    begin_test("threshold");
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int b = 0; b < BINS; b++) begin
        arrivals[c][b].delete();
        observed[c][b].delete();
        observed_sizes[c][b].delete();
      end
      threshold[c] = (c % 2 == 0) ? THRESHOLD_SMALL : THRESHOLD_LARGE;
      bank[c][0] <= make_cfg(c % 2 == 1, 16'hffff);
    end
    record_on <= 1'b1;
    send_percent <= 70;
    take_percent <= 50;
    ready_percent <= 60;
    for (int i = 0; i < 3000; i++) begin
      int c;
      c = $urandom_range(NUM_CTX - 1);
      send(c, c * (BINS / NUM_CTX) + $urandom_range(BINS / NUM_CTX - 1));
    end
    while (source.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    drain_all();
    record_on <= 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int b = 0; b < BINS; b++) begin
        int left;
        expect_that(observed[c][b].size() == arrivals[c][b].size(), $sformatf(
                    "context %0d bin %0d: %0d rays out of %0d",
                    c,
                    b,
                    observed[c][b].size(),
                    arrivals[c][b].size()
                    ));
        for (int i = 0; i < arrivals[c][b].size() && i < observed[c][b].size(); i++) begin
          if (observed[c][b][i] != arrivals[c][b][i]) begin
            expect_that(1'b0, $sformatf("context %0d bin %0d: ray %0d out of order", c, b, i));
            break;
          end
        end
        left = arrivals[c][b].size();
        for (int p = 0; p < observed_sizes[c][b].size(); p++) begin
          int expect_size;
          expect_size = (left >= threshold[c]) ? threshold[c] : left;
          expect_that(observed_sizes[c][b][p] == expect_size, $sformatf(
                      "context %0d bin %0d: packet %0d of %0d rays, expected %0d",
                      c,
                      b,
                      p,
                      observed_sizes[c][b][p],
                      expect_size
                      ));
          left -= observed_sizes[c][b][p];
        end
      end
    end
    expect_that(u_sb.reason_count[REASON_THRESHOLD] != 0, "no threshold release");
    end_test();
  endtask

  // Released packets of one context leave grouped by bin: a list waits behind an earlier list of its
  // bin that the drain has not started, and never behind one that it has
  int packet_bins[$];

  always @(posedge clk) begin
    if (pkt.valid && pkt.ready && pkt.data.sop) packet_bins.push_back(int'(pkt.data.bin) % BINS);
  end

  task automatic release_full(int c, int b);
    int released_before;
    released_before = u_sb.reason_count[REASON_THRESHOLD];
    for (int i = 0; i < THRESHOLD_LARGE; i++) send(c, b);
    while (u_sb.reason_count[REASON_THRESHOLD] == released_before) @(posedge clk);
  endtask

  // Send one ray to a list and release the list by a flush once the ray is in
  task automatic release_by_flush(int c, int b);
    int flushes;
    send(c, b);
    while (source.size() != 0 || ray_valid) @(posedge clk);
    repeat (4) @(posedge clk);
    flushes = u_sb.reason_count[REASON_FLUSH];
    pulse_flush(c);
    while (u_sb.reason_count[REASON_FLUSH] == flushes) @(posedge clk);
  endtask

  function automatic void expect_bins(string what, int expected[$]);
    string seen;
    seen = "";
    foreach (packet_bins[i]) seen = {seen, $sformatf(" %0d", packet_bins[i])};
    expect_that(packet_bins == expected, $sformatf("%s: packets of bins%s", what, seen));
    $display("[%0d] %s: packets of bins%s", cycle, what, seen);
  endfunction

  task automatic test_drain_order();
    localparam int BinA = 3;
    localparam int BinB = 9;
    begin_test("drain_order");
    for (int c = 0; c < NUM_CTX; c++) bank[c][0] <= make_cfg(1'b1, 16'hffff);
    send_percent <= 100;
    take_percent <= 100;
    ready_percent <= 100;

    // Stop the drain, release A, B, A
    drain_on <= 1'b0;
    packet_bins.delete();
    release_full(0, BinA);
    release_full(0, BinB);
    release_full(0, BinA);
    drain_on <= 1'b1;
    while (packet_bins.size() < 3) @(posedge clk);
    repeat (40) @(posedge clk);
    expect_bins("A, B, A released with the drain stopped", '{BinA, BinA, BinB});

    // Stop the drain inside A's packet, then release A twice more
    drain_on <= 1'b0;
    repeat (40) @(posedge clk);
    packet_bins.delete();
    release_full(0, BinA);
    release_full(0, BinB);
    drain_on <= 1'b1;
    while (packet_bins.size() == 0) @(posedge clk);
    drain_on <= 1'b0;
    release_full(0, BinA);
    release_full(0, BinA);
    drain_on <= 1'b1;
    while (packet_bins.size() < 4) @(posedge clk);
    repeat (40) @(posedge clk);
    expect_bins("A, B released, A started, A, A released", '{BinA, BinB, BinA, BinA});
    drain_all();
    end_test();
  endtask

  // Record the first pick and the first link after the watch starts
  logic   pick_watch;
  longint pick_cycle;
  longint link_cycle;
  logic   link_joined;

  always @(posedge clk) begin
    if (!pick_watch) begin
      pick_cycle  <= -1;
      link_cycle  <= -1;
      link_joined <= 1'b0;
    end else begin
      if (pick_cycle < 0 && u_dut.u_chain.pick) pick_cycle <= cycle;
      if (link_cycle < 0 && u_dut.u_chain.link_release != '0) begin
        link_cycle  <= cycle;
        link_joined <= u_dut.u_chain.link_join != '0;
      end
    end
  end

  // Link a second packet of bin A in the cycles around the pick of A's group. The first packet of A
  // holds one ray, so the drain reads the link at its end in the cycle after the pick, where a join
  // linked in the pick cycle has not reached the link array yet. A packet of B waits behind A. Each
  // trial starts the drain one cycle later against the same release of A, and the trials must cover
  // the link in the cycle before, of and after the pick.
  task automatic test_join_pick();
    localparam int BinA = 5;
    localparam int BinB = 11;
    localparam int Trials = 26;
    logic [2:0] covered;
    int         offset;
    begin_test("join_pick");
    covered = '0;
    pick_watch <= 1'b0;
    for (int delay = 0; delay < Trials; delay++) begin
      // Release one ray of A by a flush, then a full list of B, with the drain stopped
      drain_on <= 1'b0;
      packet_bins.delete();
      release_by_flush(0, BinA);
      release_full(0, BinB);
      repeat (4) @(posedge clk);

      // Start the drain while the second list of A fills
      pick_watch <= 1'b1;
      fork
        begin
          repeat (delay) @(posedge clk);
          drain_on <= 1'b1;
        end
        for (int i = 0; i < THRESHOLD_LARGE; i++) send(0, BinA);
      join
      while (packet_bins.size() < 3 || pick_cycle < 0 || link_cycle < 0) @(posedge clk);
      repeat (40) @(posedge clk);

      // Check the join and the packet order against the offset of the link from the pick
      offset = int'(link_cycle - pick_cycle);
      $display("[%0d] join_pick: drain after %0d cycles, link %0d cycles after the pick, %s",
               cycle, delay, offset, link_joined ? "joined" : "not joined");
      if (offset >= -1 && offset <= 1) covered[offset+1] = 1'b1;
      expect_that(link_joined == (offset <= 0), $sformatf(
                  "a link %0d cycles after its group's pick %s",
                  offset,
                  link_joined ? "joined" : "did not join"
                  ));
      if (offset <= 0) expect_bins("A joined before the pick", '{BinA, BinA, BinB});
      else expect_bins("A released after the pick", '{BinA, BinB, BinA});
      pick_watch <= 1'b0;
      @(posedge clk);
    end
    expect_that(covered == 3'b111, $sformatf(
                "links before, at and after the pick covered as %b", covered));
    drain_all();
    end_test();
  endtask

  // Count the lists that one context releases in two cycles in a row, and those whose group closes in
  // the second of them
  int relink_seen;
  int relink_closing;
  int relink_prev[LISTS];

  always @(posedge clk) begin
    int released[LISTS];
    for (int l = 0; l < LISTS; l++) released[l] = -1;
    if (!rst_n) begin
      relink_seen = 0;
      relink_closing = 0;
    end else begin
      for (int k = 0; k < $bits(u_dut.release_valid); k++) begin
        if (u_dut.release_valid[k]) released[u_dut.release_list[k]] = int'(u_dut.release_ctx[k]);
      end
      for (int l = 0; l < LISTS; l++) begin
        if (released[l] >= 0 && released[l] == relink_prev[l]) begin
          relink_seen++;
          if (u_dut.u_chain.group_close[l]) relink_closing++;
        end
      end
    end
    relink_prev = released;
  end

  // Release a list by a flush in the cycle in which a ray of its own context opens it again, and by a
  // ray of another context in the next cycle. With a packet of another bin ahead and the drain
  // stopped, the group of the first release is open, so the second must join it. Each trial moves the
  // two rays one cycle later against the flush. The second part lets the drain pick the group in the
  // cycle of the second release, which then must not join.
  task automatic test_relink();
    localparam int BinX = 2;
    localparam int BinL = 6;
    localparam int Trials = 16;
    begin_test("relink");
    for (int delay = 0; delay < Trials; delay++) begin
      // Stop the drain and release a packet of X ahead
      drain_on <= 1'b0;
      release_by_flush(0, BinX);

      // Open L, then flush it while rays of contexts 0 and 1 arrive for it
      send(0, BinL);
      while (source.size() != 0 || ray_valid) @(posedge clk);
      repeat (4) @(posedge clk);
      fork
        pulse_flush(0);
        begin
          repeat (delay) @(posedge clk);
          send(0, BinL);
          send(1, BinL);
        end
      join
      while (source.size() != 0 || ray_valid) @(posedge clk);
      repeat (20) @(posedge clk);
      drain_all();
    end
    expect_that(relink_seen > 0, "no list was released twice in a row by one context");

    // Release a first packet of L alone, so that its group heads the chain, then the two releases as
    // before, and start the drain one cycle later in each trial, so that it picks the group in the
    // cycle of the second release
    for (int delay = 0; delay < Trials / 2; delay++) begin
      for (int start = 0; start < Trials; start++) begin
        drain_on <= 1'b0;
        release_by_flush(0, BinL);
        send(0, BinL);
        while (source.size() != 0 || ray_valid) @(posedge clk);
        repeat (4) @(posedge clk);
        fork
          pulse_flush(0);
          begin
            repeat (delay) @(posedge clk);
            send(0, BinL);
            send(1, BinL);
          end
          begin
            repeat (start) @(posedge clk);
            drain_on <= 1'b1;
          end
        join
        while (source.size() != 0 || ray_valid) @(posedge clk);
        repeat (20) @(posedge clk);
        drain_all();
      end
    end
    $display(
        "[%0d] relink: %0d lists released twice in a row by one context, %0d with their group closing",
        cycle, relink_seen, relink_closing);
    expect_that(relink_closing > 0, "no list was released twice in a row with its group closing");
    end_test();
  endtask

  // Count the releases of the intake's slot that are named by an abort in its first cycle
  localparam int IntakeSlot = releases_per_cycle(BUILD);
  int                 intake_aborts;
  logic [NUM_CTX-1:0] abort_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      intake_aborts = 0;
    end else if (u_dut.release_valid[IntakeSlot] &&
                 u_dut.release_reason[IntakeSlot] == REASON_ABORT &&
                 !abort_before[u_dut.release_ctx[IntakeSlot]]) begin
      intake_aborts++;
    end
    abort_before <= abort;
  end

  // Raise the abort of context 0 one cycle later in each trial against a ray that makes the intake
  // release the context's list, by a conflict and at the threshold. In one trial of each the abort
  // rises in the cycle of the intake's release, which must then be named by the abort.
  task automatic test_abort_intake();
    localparam int BinL = 7;
    localparam int Trials = 8;
    string kinds[2] = '{"conflict", "threshold"};
    begin_test("abort_intake");
    configure_all(1'b0, 16'hffff);
    for (int kind = 0; kind < 2; kind++) begin
      int hits;
      hits = 0;
      for (int delay = 0; delay < Trials; delay++) begin
        int earlier;

        // Open the list of context 0, one ray short of its threshold in the second part
        for (int i = 0; i < (kind == 0 ? 1 : THRESHOLD_SMALL - 1); i++) send(0, BinL);
        while (source.size() != 0 || ray_valid) @(posedge clk);
        repeat (4) @(posedge clk);

        // Send the releasing ray and raise the abort after the delay
        earlier = intake_aborts;
        fork
          send(kind == 0 ? 1 : 0, BinL);
          begin
            repeat (delay) @(posedge clk);
            abort[0] <= 1'b1;
          end
        join
        while (u_sb.held_ctx(0) != 0 || source.size() != 0 || ray_valid) @(posedge clk);
        abort[0] <= 1'b0;
        repeat (4) @(posedge clk);
        if (intake_aborts != earlier) begin
          hits++;
          $display("[%0d] abort_intake: %s release in the first cycle of an abort, delay %0d",
                   cycle, kinds[kind], delay);
        end
        drain_all();
      end
      expect_that(hits != 0, $sformatf(
                  "no %s release of the intake in the first cycle of an abort", kinds[kind]));
    end
    end_test();
  endtask

  // Count the link cycles in which a slot releases the tail group's list of another chain, a later
  // slot of its own context appends behind it, and a still later slot appends to that other chain
  int tail_taken_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_taken_seen = 0;
    end else begin
      for (int r = 0; r < $bits(u_dut.release_valid); r++) begin
        for (int t = r + 1; t < $bits(u_dut.release_valid); t++) begin
          for (int s = t + 1; s < $bits(u_dut.release_valid); s++) begin
            logic [CTX_W-1:0] c;
            c = u_dut.u_chain.release_ctx_q[s];
            if (u_dut.u_chain.release_valid_q[r] && u_dut.u_chain.release_valid_q[t] &&
                u_dut.u_chain.release_valid_q[s] &&
                u_dut.u_chain.release_ctx_q[t] == u_dut.u_chain.release_ctx_q[r] &&
                u_dut.u_chain.release_ctx_q[r] != c && u_dut.u_chain.tail_group_valid[c] &&
                u_dut.u_chain.tail_group[c] == u_dut.u_chain.release_list_q[r] &&
                u_dut.u_chain.tail_group_ctx[c] == c) begin
              tail_taken_seen++;
            end
          end
        end
      end
    end
  end

  // Context 0's chain ends with a group of L. In one cycle a flush of context 1 releases L and M, which
  // start groups there, M behind L, and the intake releases N of context 0 at its threshold, one cycle
  // later in each trial. Only M may become L's follower, because L's record now describes its group
  // in context 1. A second packet of L in context 1 then joins L's group and must link to M.
  task automatic test_tail_taken();
    localparam int BinL = 9;
    localparam int BinM = 10;
    localparam int BinN = 12;
    localparam int Trials = 16;
    begin_test("tail_taken");
    for (int delay = 0; delay < Trials; delay++) begin
      // Stop the drain, end context 0's chain with L, and open L and M in context 1
      drain_on <= 1'b0;
      release_by_flush(0, BinL);
      send(1, BinL);
      send(1, BinM);
      for (int i = 0; i < THRESHOLD_LARGE - 1; i++) send(0, BinN);
      while (source.size() != 0 || ray_valid) @(posedge clk);
      repeat (4) @(posedge clk);

      // Flush context 1 while the last ray of N arrives
      fork
        pulse_flush(1);
        begin
          repeat (delay) @(posedge clk);
          send(0, BinN);
        end
      join
      while (source.size() != 0 || ray_valid) @(posedge clk);
      repeat (20) @(posedge clk);

      // Join a second packet of L to its group in context 1, ahead of M
      release_by_flush(1, BinL);
      repeat (20) @(posedge clk);
      drain_all();
    end
    $display("[%0d] tail_taken: %0d link cycles with the tail group's list taken by another context",
             cycle, tail_taken_seen);
    expect_that(tail_taken_seen > 0, "no tail group's list was taken by another context in its cycle");
    end_test();
  endtask

  // Push one packet toward the bound on the rays that may pass it. With the drain stopped, lists of
  // bins A and B are released, then the packet of bin P, then lists of A until the store is full,
  // all of which join the group of A ahead of P. The drain then starts on A, the first window of
  // DEPTH decisions after the reset, while every entry it frees is refilled with a list of B, which
  // joins the group of B, still ahead of P, until the drain picks it.
  task automatic test_chain_bound();
    localparam int BinA = 3;
    localparam int BinB = 9;
    localparam int BinP = 17;
    int fill;
    int worst;
    begin_test("chain_bound");
    send_percent <= 100;
    take_percent <= 100;
    ready_percent <= 100;
    take_enable <= 4'b0001;

    // Stop the drain and release A, B and P
    drain_on <= 1'b0;
    packet_bins.delete();
    release_full(0, BinA);
    release_full(0, BinB);
    release_full(0, BinP);

    // Fill the store with lists of A
    fill = (DEPTH - 3 * THRESHOLD_LARGE) / THRESHOLD_LARGE;
    for (int i = 0; i < fill; i++) release_full(0, BinA);
    expect_that(u_dut.used == (STORE_IDX_W + 1)'(DEPTH), "store not full before the drain starts");

    // Drain A and refill with B, one list per packet of A
    drain_on <= 1'b1;
    for (int i = 0; i < fill + 1; i++) begin
      for (int j = 0; j < THRESHOLD_LARGE; j++) send(0, BinB);
    end
    while (source.size() != 0) @(posedge clk);
    drain_all();
    worst = u_sb.worst_passed;
    $display("[%0d] chain_bound: a packet was passed by %0d rays released after it (bound %0d)",
             cycle, worst, 2 * DEPTH);
    expect_that(worst > DEPTH, $sformatf(
                "the packet of P was passed by %0d rays, not more than one store", worst));
    expect_that(packet_bins.size() != 0 && packet_bins[0] == BinA, "the drain did not start on A");
    end_test();
  endtask

  // Random traffic over bins, contexts and commands
  int   limit_low;
  int   limit_high;
  int   bins_per_ctx;
  logic overlap;
  int   flush_every;
  int   commit_every;
  int   abort_every;

  function automatic int pick_bin(int c);
    if (overlap) return $urandom_range(bins_per_ctx - 1);
    return (c * (BINS / NUM_CTX) + $urandom_range(bins_per_ctx - 1)) % BINS;
  endfunction

  task automatic traffic(int rays);
    fork
      begin
        for (int i = 0; i < rays; i++) begin
          int c;
          c = $urandom_range(NUM_CTX - 1);
          send(c, pick_bin(c));
          while (source.size() > 8) @(posedge clk);
        end
        while (source.size() != 0) @(posedge clk);
      end
      begin
        while (source.size() == 0) @(posedge clk);
        while (source.size() != 0) begin
          @(posedge clk);
          if (flush_every != 0 && $urandom_range(flush_every - 1) == 0) begin
            pulse_flush($urandom_range(NUM_CTX - 1));
          end
        end
      end
      begin
        while (source.size() == 0) @(posedge clk);
        while (source.size() != 0) begin
          @(posedge clk);
          if (commit_every != 0 && $urandom_range(commit_every - 1) == 0) begin
            int c;
            c = $urandom_range(NUM_CTX - 1);
            // A commit waits until the bank it overwrites has no ray in flight
            if (u_sb.held_ctx_epoch(c, !epoch[c]) == 0 && !source_holds(c, !epoch[c])) begin
              pulse_commit(c, make_cfg($urandom_range(1), $urandom_range(limit_low, limit_high)));
            end
          end
        end
      end
      begin
        while (source.size() == 0) @(posedge clk);
        while (source.size() != 0) begin
          @(posedge clk);
          if (abort_every != 0 && $urandom_range(abort_every - 1) == 0) begin
            int c;
            c = $urandom_range(NUM_CTX - 1);
            abort[c] <= 1'b1;
            repeat ($urandom_range(20, 200)) @(posedge clk);
            // The abort ends when the context has no ray left
            while (u_sb.held_ctx(
                c
            ) != 0 || source_holds_ctx(
                c
            )) begin
              @(posedge clk);
              if (source.size() == 0) break;
            end
            if (u_sb.held_ctx(c) == 0 && !source_holds_ctx(c)) abort[c] <= 1'b0;
          end
        end
      end
    join
  endtask

  function automatic logic source_holds(int c, logic e);
    foreach (source[i]) if (int'(source[i].ray.ctx) == c && source[i].epoch == e) return 1'b1;
    return ray_valid && int'(ray_data.ray.ctx) == c && ray_data.epoch == e;
  endfunction

  function automatic logic source_holds_ctx(int c);
    return source_holds(c, 1'b0) || source_holds(c, 1'b1);
  endfunction

  task automatic random_settings();
    limit_low = 40;
    limit_high = 400;
    bins_per_ctx = BINS / NUM_CTX;
    overlap = 1'b0;
    flush_every = 0;
    commit_every = 0;
    abort_every = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int e = 0; e < 2; e++) begin
        bank[c][e] <= make_cfg($urandom_range(1), $urandom_range(limit_low, limit_high));
      end
    end
    send_percent  <= 80;
    take_percent  <= 70;
    ready_percent <= 80;
  endtask

  // Finish an abort that is still running, then release everything
  task automatic finish_traffic();
    for (int c = 0; c < NUM_CTX; c++) begin
      if (abort[c]) begin
        while (u_sb.held_ctx(c) != 0) @(posedge clk);
        abort[c] <= 1'b0;
      end
    end
    drain_all();
  endtask

  task automatic test_order();
    begin_test("order");
    random_settings();
    bins_per_ctx = 5;
    traffic(4000);
    finish_traffic();
    expect_that(u_sb.reason_count[REASON_AGE] != 0, "no age release");
    end_test();
  endtask

  task automatic test_flush();
    longint start;
    begin_test("flush");
    random_settings();
    for (int c = 0; c < NUM_CTX; c++) bank[c][0] <= make_cfg(1'b1, 16'hffff);
    flush_every = 40;
    traffic(3000);
    // A flush ends once its lists are released
    pulse_flush(1);
    start = cycle;
    @(posedge clk);
    while (evt.flush_busy[1] && cycle - start < 100) @(posedge clk);
    expect_that(!evt.flush_busy[1], "flush still busy after 100 cycles");
    finish_traffic();
    expect_that(u_sb.reason_count[REASON_FLUSH] != 0, "no flush release");
    end_test();
  endtask

  // A ray ahead of the bins when its context is flushed: the context manager keeps the flush level
  // up from the pulse until the cycle after the bin manager takes the ray, or pulses it alone when
  // the ray was taken before the write. Each must leave in a flush release, long before its age.
  localparam int INTAKE_AGE = 600;
  localparam int INTAKE_WAIT = 200;

  task automatic hold_flush_until_taken(int c);
    do @(posedge clk); while (!(ray_valid && ray_in.ready));
    @(posedge clk);
    flush[c] <= 1'b0;
  endtask

  // Wait for the release of the ray's list, and require a flush as its reason
  task automatic expect_flush_release(string stage, int c, int b, int log_start);
    longint start;
    int list;
    int found;
    list  = int'(epoch[c]) * BINS + b;
    start = cycle;
    found = -1;
    while (found < 0 && cycle - start < INTAKE_WAIT) begin
      @(posedge clk);
      for (int i = log_start; i < u_sb.release_log_list.size(); i++) begin
        if (u_sb.release_log_list[i] == list) found = i;
      end
    end
    if (found < 0) begin
      expect_that(1'b0, $sformatf(
                  "ray %s at the flush: its list %0d not released within %0d cycles",
                  stage,
                  list,
                  INTAKE_WAIT
                  ));
    end else begin
      expect_that(u_sb.release_log_reason[found] == REASON_FLUSH, $sformatf(
                  "ray %s at the flush: list %0d released by %s",
                  stage,
                  list,
                  u_sb.release_log_reason[found].name()
                  ));
      $display("[%0d] ray %s at the flush: list %0d released by %s after %0d cycles", cycle, stage,
               list, u_sb.release_log_reason[found].name(), cycle - start);
    end
  endtask

  task automatic test_flush_intake();
    int log_start;
    longint start;
    begin_test("flush_intake");
    for (int c = 1; c < NUM_CTX; c++) begin
      for (int e = 0; e < 2; e++) bank[c][e] <= make_cfg(1'b1, INTAKE_AGE);
    end
    repeat (2) @(posedge clk);

    // In the key pipeline: the flush level rises before the ray reaches the intake queue
    log_start = u_sb.release_log_list.size();
    @(posedge clk);
    flush[1] <= 1'b1;
    repeat (8) @(posedge clk);
    send(1, 3);
    hold_flush_until_taken(1);
    expect_flush_release("in the key pipeline", 1, 3, log_start);

    // In the bin manager's intake register: taken in the cycle before the pulse
    log_start = u_sb.release_log_list.size();
    send(2, 4);
    do @(posedge clk); while (!(ray_valid && ray_in.ready));
    flush[2] <= 1'b1;
    @(posedge clk);
    flush[2] <= 1'b0;
    expect_flush_release("in the intake register", 2, 4, log_start);

    // In the intake queue behind a full store: the level stays up until the store takes the ray
    drain_on <= 1'b0;
    for (int i = 0; i < DEPTH; i++) send(3, i % 8);
    start = cycle;
    while (u_dut.used != (STORE_IDX_W + 1)'(DEPTH) && cycle - start < 4 * DEPTH) @(posedge clk);
    expect_that(u_dut.used == (STORE_IDX_W + 1)'(DEPTH), "store not full");
    log_start = u_sb.release_log_list.size();
    send(3, 20);
    repeat (4) @(posedge clk);
    flush[3] <= 1'b1;
    repeat (60) @(posedge clk);
    expect_that(source.size() != 0, "ray taken into a full store");
    drain_on <= 1'b1;
    hold_flush_until_taken(3);
    expect_flush_release("in the intake queue", 3, 20, log_start);
    drain_all();
    end_test();
  endtask

  task automatic test_backpressure();
    begin_test("backpressure");
    random_settings();
    take_percent <= 15;
    ready_percent <= 30;
    aborted_percent <= 30;
    abort_every = 2000;
    traffic(4000);
    finish_traffic();
    end_test();
  endtask

  task automatic test_conflict();
    begin_test("conflict");
    random_settings();
    overlap = 1'b1;
    bins_per_ctx = 6;
    traffic(4000);
    finish_traffic();
    expect_that(u_sb.reason_count[REASON_CONFLICT] != 0, "no conflict release");
    end_test();
  endtask

  task automatic test_commit();
    begin_test("commit");
    random_settings();
    for (int c = 0; c < NUM_CTX; c++) bank[c][0] <= make_cfg(1'b1, 16'hffff);
    commit_every = 60;
    traffic(4000);
    finish_traffic();
    expect_that(u_sb.reason_count[REASON_COMMIT] != 0, "no commit release");
    end_test();
  endtask

  task automatic test_abort();
    begin_test("abort");
    random_settings();
    aborted_percent <= 60;
    abort_every = 300;
    traffic(4000);
    finish_traffic();
    expect_that(u_sb.aborted_count != 0, "no aborted ray");
    expect_that(u_sb.reason_count[REASON_ABORT] != 0, "no abort release");
    end_test();
  endtask

  // Watermark releases take the oldest lists: no list released later and no list still open is older
  task automatic check_oldest_first();
    for (int i = 0; i < u_sb.release_log_reason.size(); i++) begin
      if (u_sb.release_log_reason[i] != REASON_HWM) continue;
      for (int j = i + 1; j < u_sb.release_log_reason.size(); j++) begin
        if (u_sb.release_log_arrival[j] < u_sb.release_log_arrival[i] &&
            u_sb.release_log_cycle[j] != u_sb.release_log_cycle[i]) begin
          expect_that(1'b0, $sformatf(
                      "list of release %0d, older than watermark release %0d, left later", j, i));
          break;
        end
      end
      for (int e = 0; e < 2; e++) begin
        for (int b = 0; b < BINS; b++) begin
          if (u_sb.waiting[e][b].size() != 0 &&
              u_sb.waiting[e][b][0].arrival < u_sb.release_log_arrival[i]) begin
            expect_that(
                1'b0, $sformatf(
                "list of bin %0d epoch %0d, older than watermark release %0d, still open", b, e, i
                ));
          end
        end
      end
    end
  endtask

  // With the drain stopped the watermark releases the lists oldest first
  task automatic test_hwm();
    begin_test("hwm");
    drain_on <= 1'b0;
    store_hwm <= (STORE_IDX_W + 1)'(BINS / 2);
    send_percent <= 60;
    for (int i = 0; i < 2 * BINS; i++) send(0, (i * 5) % (BINS / 4));
    for (int i = 0; i < 2 * BINS; i++) send(1, BINS / 2 + (i * 3) % (BINS / 2));
    while (source.size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    check_oldest_first();
    expect_that(u_sb.reason_count[REASON_HWM] > BINS / 2, "too few watermark releases");
    expect_that(u_sb.open_count() <= BINS / 2, $sformatf(
                "%0d rays in open lists, watermark %0d", u_sb.open_count(), BINS / 2));
    drain_all();
    end_test();
  endtask

  // Released rays do not count against the watermark: a store nearly full of released rays and a
  // few open lists release nothing, and open rays past the watermark release exactly the excess,
  // oldest lists first
  localparam int CHAINED_HWM = 32;
  localparam int CHAINED_FEW = 24;
  localparam int CHAINED_MORE = 16;

  task automatic test_hwm_chained();
    int chained;
    begin_test("hwm_chained");
    drain_on  <= 1'b0;
    store_hwm <= (STORE_IDX_W + 1)'(CHAINED_HWM);
    chained = DEPTH - 64;
    for (int i = 0; i < chained; i++) send(0, (i / THRESHOLD_LARGE) % BINS);
    for (int b = 0; b < CHAINED_FEW; b++) send(0, b);
    while (source.size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    $display("[%0d] %s build, hwm_chained: %0d rays stored, %0d in open lists, watermark %0d",
             cycle, BUILD_NAME, u_sb.held(), u_sb.open_count(), CHAINED_HWM);
    expect_that(u_sb.held() == chained + CHAINED_FEW, "rays missing with the drain stopped");
    expect_that(u_sb.open_count() == CHAINED_FEW, "open lists released");
    expect_that(
        u_sb.reason_count[REASON_HWM] == 0, $sformatf(
        "%0d watermark releases with %0d open rays", u_sb.reason_count[REASON_HWM], CHAINED_FEW));

    // One ray each to more bins, so that the open rays pass the watermark
    for (int b = 0; b < CHAINED_MORE; b++) send(0, CHAINED_FEW + b);
    while (source.size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    $display("[%0d] %s build, hwm_chained: %0d watermark releases, %0d rays in open lists", cycle,
             BUILD_NAME, u_sb.reason_count[REASON_HWM], u_sb.open_count());
    expect_that(u_sb.reason_count[REASON_HWM] == CHAINED_FEW + CHAINED_MORE - CHAINED_HWM,
                $sformatf(
                "%0d watermark releases, expected %0d",
                u_sb.reason_count[REASON_HWM],
                CHAINED_FEW + CHAINED_MORE - CHAINED_HWM
                ));
    expect_that(u_sb.open_count() == CHAINED_HWM, "open rays not at the watermark");
    for (int i = 0; i < u_sb.release_log_reason.size(); i++) begin
      if (u_sb.release_log_reason[i] == REASON_HWM && u_sb.release_log_list[i] >=
          longint'(CHAINED_FEW + CHAINED_MORE - CHAINED_HWM)) begin
        expect_that(1'b0, $sformatf(
                    "watermark release of list %0d, not among the oldest", u_sb.release_log_list[i]
                    ));
      end
    end
    check_oldest_first();
    drain_all();
    end_test();
  endtask

  // Four contexts whose deadlines fall together, lists opened one per cycle, drain stopped
  task automatic test_age(string name, int spacing, int per_ctx);
    int rounds;
    begin_test(name);
    drain_on <= 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      epoch[c] <= 1'(c / 2);
      bank[c][c/2] <= make_cfg(1'b1, LIMIT_BASE + spacing * (NUM_CTX - 1 - c));
    end
    @(posedge clk);
    rounds = LISTS / (NUM_CTX * per_ctx);
    for (int r = 0; r < rounds; r++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int i = 0; i < per_ctx; i++) send(c, (c % 2) * (BINS / 2) + r * per_ctx + i);
      end
    end
    while (source.size() != 0) @(posedge clk);
    repeat (LIMIT_BASE + 4 * spacing + 200) @(posedge clk);
    expect_that(u_sb.reason_count[REASON_AGE] == LISTS, $sformatf(
                "%0d age releases of %0d lists", u_sb.reason_count[REASON_AGE], LISTS));
    expect_that(u_sb.worst_overshoot >= 0 && u_sb.worst_overshoot <= AGE_MARGIN,
                "age bound exceeded");
    $display(
        "[%0d] %s build, %s: %0d lists, deadlines %0d cycles apart: worst age overshoot %0d cycles (limit %0d)",
        cycle, BUILD_NAME, name, LISTS, spacing, u_sb.worst_overshoot, AGE_MARGIN);
    drain_all();
    end_test();
  endtask

  // A context that the consumer never takes, sharing bins with another and committing, costs the
  // other no intake stall
  int stall_cycles;

  always @(posedge clk) stall_cycles <= stall_cycles + int'(ray_valid && !ray_in.ready);

  task automatic test_isolation();
    int stalls;
    begin_test("isolation");
    configure_all(1'b0, 16'hffff);
    take_enable <= 4'b1110;
    @(posedge clk);
    stalls = stall_cycles;
    for (int i = 0; i < DEPTH / 2; i++) begin
      send(i % 2, $urandom_range(7));
      if (i == DEPTH / 4) begin
        while (source.size() != 0) @(posedge clk);
        repeat (4) @(posedge clk);
        pulse_commit(0, make_cfg(1'b0, 16'hffff));
      end
    end
    while (source.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    expect_that(stall_cycles == stalls, $sformatf("%0d intake stall cycles", stall_cycles - stalls
                ));
    expect_that(u_sb.reason_count[REASON_CONFLICT] != 0, "no conflict release");
    expect_that(u_sb.reason_count[REASON_COMMIT] != 0, "no commit release");
    take_enable <= '1;
    drain_all();
    end_test();
  endtask

  // Short age limits on every context while the drain is stopped, then slow: the open lists pass the
  // watermark, the store fills and stalls the intake, and every list must still leave in time
  task automatic test_age_load();
    int stalls;
    int limit  [NUM_CTX];
    begin_test("age_load");
    for (int c = 0; c < NUM_CTX; c++) begin
      limit[c] = 16 + 24 * c;
      bank[c][0] <= make_cfg(c % 2 == 1, limit[c]);
      bank[c][1] <= make_cfg(c % 2 == 1, limit[c]);
    end
    store_hwm <= (STORE_IDX_W + 1)'(BINS / 4);
    drain_on  <= 1'b0;
    @(posedge clk);
    stalls = stall_cycles;
    for (int i = 0; i < 3 * DEPTH; i++) begin
      int c;
      c = $urandom_range(NUM_CTX - 1);
      send(c, (c * (BINS / NUM_CTX) + $urandom_range(BINS / NUM_CTX - 1)) % BINS);
    end
    while (u_dut.used != (STORE_IDX_W + 1)'(DEPTH)) @(posedge clk);
    $display("[%0d] %s build, age_load: store full, drain stopped for %0d cycles", cycle,
             BUILD_NAME, 4 * DEPTH);
    repeat (4 * DEPTH) @(posedge clk);
    expect_that(u_dut.used == (STORE_IDX_W + 1)'(DEPTH), "store not full with the drain stopped");
    drain_on <= 1'b1;
    take_percent <= 20;
    ready_percent <= 25;
    while (source.size() != 0) @(posedge clk);
    $display("[%0d] %s build, age_load: %0d rays in, %0d intake stall cycles, %0d age releases",
             cycle, BUILD_NAME, u_sb.accepted, stall_cycles - stalls,
             u_sb.reason_count[REASON_AGE]);
    expect_that(stall_cycles - stalls > 4 * DEPTH, "intake not stalled");
    expect_that(u_sb.reason_count[REASON_AGE] != 0, "no age release");
    expect_that(u_sb.reason_count[REASON_HWM] != 0, "no watermark release");
    expect_that(u_sb.worst_overshoot <= AGE_MARGIN, "age bound exceeded");
    $display(
        "[%0d] %s build, age_load: limits %0d to %0d cycles: worst age overshoot %0d cycles (limit %0d)",
        cycle, BUILD_NAME, limit[0], limit[NUM_CTX-1], u_sb.worst_overshoot, AGE_MARGIN);
    drain_all();
    end_test();
  endtask

  // Abort one context holding a list in every bin of its epoch while the lists of another context
  // reach their age limit in the next cycle
  localparam int ABORT_AGE_LIMIT = 300;
  localparam int ABORT_AGE_LISTS = 8;

  longint first_arrival;

  always @(posedge clk) begin
    if (!rst_n) first_arrival <= -1;
    else if (ray_valid && ray_in.ready && int'(ray_data.ray.ctx) == 1 && first_arrival < 0)
      first_arrival <= cycle;
  end

  task automatic test_abort_age();
    begin_test("abort_age");
    epoch[1]   <= 1'b1;
    bank[0][0] <= make_cfg(1'b1, 16'hffff);
    bank[1][1] <= make_cfg(1'b1, ABORT_AGE_LIMIT);
    @(posedge clk);
    for (int b = 0; b < BINS; b++) send(0, b);
    while (source.size() != 0) @(posedge clk);
    for (int b = 0; b < ABORT_AGE_LISTS; b++) send(1, b);
    while (source.size() != 0) @(posedge clk);
    while (cycle < first_arrival + ABORT_AGE_LIMIT - 2) @(posedge clk);
    // Seen by the unit in the cycle before the first deadline
    abort[0] <= 1'b1;
    @(posedge clk);
    $display(
        "[%0d] %s build, abort_age: context 0 aborted with %0d open lists, first deadline of context 1 at %0d",
        cycle, BUILD_NAME, BINS, first_arrival + ABORT_AGE_LIMIT);
    while (u_sb.held_ctx(0) != 0) @(posedge clk);
    abort[0] <= 1'b0;
    repeat (ABORT_AGE_LISTS + 2 * AGE_MARGIN) @(posedge clk);
    expect_that(u_sb.reason_count[REASON_ABORT] == BINS, $sformatf(
                "%0d abort releases of %0d lists", u_sb.reason_count[REASON_ABORT], BINS));
    expect_that(u_sb.reason_count[REASON_AGE] == ABORT_AGE_LISTS, $sformatf(
                "%0d age releases of %0d lists", u_sb.reason_count[REASON_AGE], ABORT_AGE_LISTS));
    expect_that(u_sb.worst_overshoot >= 0 && u_sb.worst_overshoot <= AGE_MARGIN,
                "age bound exceeded");
    $display("[%0d] %s build, abort_age: worst age overshoot %0d cycles (limit %0d)", cycle,
             BUILD_NAME, u_sb.worst_overshoot, AGE_MARGIN);
    drain_all();
    end_test();
  endtask

  // Reset in mid-traffic, with a ray offered in the first cycle after it
  task automatic test_reset();
    int init_cycles;
    keyed_ray_t first_ray;
    begin_test("reset");
    random_settings();
    fork
      traffic(3000);
      begin
        repeat ($urandom_range(800, 2000)) @(posedge clk);
      end
    join_any
    disable fork;
    source_enable = 1'b0;
    source.delete();
    rst_n <= 1'b0;
    ray_valid <= 1'b0;
    abort <= '0;
    flush <= '0;
    commit <= '0;
    // Two cycles at least, because the FIFO checker compares counts across a one-cycle reset
    repeat ($urandom_range(2, 6)) @(posedge clk);
    first_ray = make_ray(2, 3);
    rst_n <= 1'b1;
    ray_valid <= 1'b1;
    ray_data <= first_ray;
    source.push_back(first_ray);
    @(posedge clk);
    source_enable = 1'b1;
    init_cycles   = 0;
    while (!ray_in.ready) begin
      expect_that(ray_valid, "offered ray withdrawn");
      @(posedge clk);
      init_cycles++;
    end
    expect_that(init_cycles > 0, "intake ready in the first cycle after reset");
    $display("[%0d] %s build: intake ready %0d cycles after reset (limit %0d)", cycle, BUILD_NAME,
             init_cycles, INIT_LIMIT);
    expect_that(init_cycles <= INIT_LIMIT, $sformatf(
                "initialization took %0d cycles, limit %0d", init_cycles, INIT_LIMIT));
    u_sb.clear_stats();
    age_events <= 0;
    packet_events <= 0;
    traffic(2000);
    finish_traffic();
    expect_that(u_sb.accepted >= 2000, "rays after the reset lost");
    end_test();
  endtask

  task automatic test_random();
    begin_test("random");
    random_settings();
    limit_low  = 0;
    limit_high = 120;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int e = 0; e < 2; e++) bank[c][e] <= make_cfg($urandom_range(1), $urandom_range(0, 120));
    end
    overlap = 1'b1;
    bins_per_ctx = BINS / 2;
    flush_every = 300;
    commit_every = 200;
    abort_every = 3000;
    store_hwm <= (STORE_IDX_W + 1)'(DEPTH / 8);
    take_percent <= 40;
    ready_percent <= 60;
    aborted_percent <= 70;
    traffic(8000);
    finish_traffic();
    end_test();
  endtask

  // Test sequence
  initial begin
    string which;
    rst_n = 1'b0;
    cycle = 0;
    next_tag = '0;
    record_on = 1'b0;
    stall_cycles = 0;
    failures = 0;
    passes = 0;
    if (!$value$plusargs("test=%s", which)) which = "all";
    fork
      begin
        if (which == "all" || which == "one_bin") test_one_bin();
        if (which == "all" || which == "threshold") test_threshold();
        if (which == "all" || which == "drain_order") test_drain_order();
        if (which == "all" || which == "chain_bound") test_chain_bound();
        if (which == "all" || which == "order") test_order();
        if (which == "all" || which == "flush") test_flush();
        if (which == "all" || which == "flush_intake") test_flush_intake();
        if (which == "all" || which == "backpressure") test_backpressure();
        if (which == "all" || which == "conflict") test_conflict();
        if (which == "all" || which == "commit") test_commit();
        if (which == "all" || which == "abort") test_abort();
        if (which == "all" || which == "hwm") test_hwm();
        if (which == "all" || which == "hwm_chained") test_hwm_chained();
        if (which == "all" || which == "isolation") test_isolation();
        if (which == "all" || which == "age") test_age("age_aligned", 16, 16);
        if (which == "all" || which == "age") test_age("age_worst", 4 * LISTS / 16, LISTS / 4);
        if (which == "all" || which == "age_load") test_age_load();
        if (which == "all" || which == "abort_age") test_abort_age();
        if (which == "all" || which == "reset") test_reset();
        if (which == "all" || which == "random") test_random();
        // Last, so that the random draws of the scenarios before it stay as they were
        if (which == "all" || which == "join_pick") test_join_pick();
        if (which == "all" || which == "relink") test_relink();
        if (which == "all" || which == "abort_intake") test_abort_intake();
        if (which == "all" || which == "tail_taken") test_tail_taken();
      end
      begin
        wait (cycle >= WATCHDOG_CYCLES);
        failures++;
        $display("FAIL watchdog expired after %0d cycles in test %s", WATCHDOG_CYCLES, test_name);
      end
    join_any
    $display("bin: %0d passed, %0d failed", passes, failures);
    if (failures != 0 || passes == 0) begin
      $display("FAIL bhr_bin_tb %s build", BUILD_NAME);
      $error("bhr_bin_tb %s build failed", BUILD_NAME);
    end else begin
      $display("PASS bhr_bin_tb %s build", BUILD_NAME);
    end
    $finish;
  end

endmodule
