// Full-build performance tests

  // Node-line fetches of the team scene's rays (primary rays and their diffuse bounce) with sorting,
  // against the same rays with sorting bypassed; the bounce rays alone are measured as well
  task automatic perf_fetches(logic bypass, int only_kind, output longint fetches);
    logic [31:0] perf_start;
    logic [31:0] perf_end;
    longint when;
    reset_block();
    wait_init();
    full_setup(bypass, 6);
    u_mem.latency_min = 100;
    u_mem.latency_max = 100;
    u_mem.ar_ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.r_valid_percent = 100;
    u_mem.b_valid_percent = 100;
    u_sink.hit_ready_percent = 100;
    u_mem.clear_stats();
    read_perf(PERF_NODE_FETCHES, perf_start, when);
    queue_scene(0, -1, 0, 4'b0001, only_kind);
    wait_sent();
    drain("full_perf_sort");
    read_perf(PERF_NODE_FETCHES, perf_end, when);
    fetches = u_mem.node_reads;
    note($sformatf(
         "%s, %s rays: %0d node-line reads with ID below 32, PERF_4 %0d",
         bypass ? "bypass" : "sorted",
         (only_kind < 0) ? "all" : "bounce",
         u_mem.node_reads,
         perf_end - perf_start
         ));
    if (longint'(perf_end - perf_start) != u_mem.node_reads) begin
      fail("PERF_4 differs from the reads the memory saw");
    end
  endtask

  task automatic full_perf_sort();
    longint sorted;
    longint bypassed;
    longint bounce_sorted;
    longint bounce_bypassed;
    real cut;
    real bounce_cut;
    load_scene("scene");
    perf_fetches(1'b0, -1, sorted);
    perf_fetches(1'b1, -1, bypassed);
    perf_fetches(1'b0, KIND_SECONDARY, bounce_sorted);
    perf_fetches(1'b1, KIND_SECONDARY, bounce_bypassed);
    cut = (bypassed == 0) ? 0.0 : 1.0 - real'(sorted) / real'(bypassed);
    bounce_cut = (bounce_bypassed == 0) ? 0.0 : 1.0 - real'(bounce_sorted) / real'(bounce_bypassed);
    note($sformatf(
         "sorting cut node-line fetches by %0.1f%% over all rays (target at least %0.0f%%), by %0.1f%% over the bounce rays alone",
         100.0 * cut,
         100.0 * SORT_CUT_TARGET,
         100.0 * bounce_cut
         ));
    if (cut < SORT_CUT_TARGET) fail("sorting cut node-line fetches by less than the target");
    check_idle_regs();
  endtask

  // Box tester busy with every slot taken and a 100-cycle memory
  task automatic full_perf_box();
    logic [31:0] boxes_start;
    logic [31:0] boxes_end;
    longint start_cycle;
    longint end_cycle;
    longint min_open;
    real busy;
    reset_block();
    wait_init();
    load_scene("scene");
    full_setup();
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
    fork
      begin
        for (int pass = 0; pass < 3; pass++) queue_scene();
      end
      begin
        // the window opens once more rays are open than there are slots
        start_cycle = cycle;
        while ((live.size() < NUM_SLOTS + 64) && (cycle - start_cycle < BOX_WINDOW)) @(posedge clk);
        repeat (500) @(posedge clk);
        read_perf(PERF_BOX_NODES, boxes_start, start_cycle);
        min_open = live.size();
        while (cycle < start_cycle + BOX_WINDOW) begin
          @(posedge clk);
          if (live.size() < min_open) min_open = live.size();
        end
        read_perf(PERF_BOX_NODES, boxes_end, end_cycle);
      end
    join
    busy = real'(boxes_end - boxes_start) / real'(end_cycle - start_cycle);
    note($sformatf(
         "box tester took %0d nodes in %0d cycles: %0.1f%% busy (target %0.0f%%), at least %0d rays open in the window",
         boxes_end - boxes_start,
         end_cycle - start_cycle,
         100.0 * busy,
         100.0 * BOX_BUSY_TARGET,
         min_open
         ));
    if (min_open < NUM_SLOTS) fail("fewer rays open than slots during the window");
    if (busy < BOX_BUSY_TARGET) fail("box tester busy below the target");
    wait_sent();
    full_finish("full_perf_box");
  endtask
