// Hit return and candidate ports under fixed ready patterns, included in tb_top

  localparam int STALL_PORTS = 2;
  localparam int STALL_HIT = 0;
  localparam int STALL_CAND = 1;
  localparam int STALL_SEGMENTS = 48;
  localparam int STALL_PREFIX = 400;
  localparam int STALL_BODY = 5000;
  localparam int STALL_RESET_HOLD = 600;
  localparam int STALL_LOW_STRETCH = 300;
  localparam int STALL_HIGH_STRETCH = 4;
  localparam int STALL_TERMINATE_PERCENT = 20;
  localparam int STALL_KIND3_PERCENT = 30;
  localparam int STALL_BACKLOG = 96;
  localparam string STALL_PORT_NAME[STALL_PORTS] = '{"hit", "candidate"};

  // Patterns in the order they run: long low stretches, alternate cycles, one cycle after each new
  // item, always high
  ready_pattern_e stall_patterns[4] = '{
      READY_LONG_LOW,
      READY_ALTERNATE,
      READY_AFTER_NEW,
      READY_HIGH
  };

  // Port figures of each segment; stall_segment < 0 counts nothing
  int stall_segment = -1;
  int stall_segments_used;
  string stall_label[STALL_SEGMENTS];
  ready_pattern_e stall_pattern_of[STALL_SEGMENTS][STALL_PORTS];
  longint stall_valid[STALL_SEGMENTS][STALL_PORTS];
  longint stall_cycles[STALL_SEGMENTS][STALL_PORTS];
  longint stall_longest[STALL_SEGMENTS][STALL_PORTS];
  longint stall_transfers[STALL_SEGMENTS][STALL_PORTS];
  longint stall_burst_longest[STALL_SEGMENTS][STALL_PORTS];
  longint stall_follow[STALL_SEGMENTS][STALL_PORTS];
  longint stall_intake[STALL_SEGMENTS];
  longint stall_run[STALL_PORTS];
  longint stall_burst[STALL_PORTS];
  logic stall_valid_before[STALL_PORTS];
  logic stall_lone_taken[STALL_PORTS];
  int stall_segment_last = -1;

  // Candidates taken and not yet answered, by tag and by slot
  logic [SLOT_W-1:0] cand_open_slot[logic [TAG_W-1:0]];
  logic [TAG_W-1:0] cand_open_tag[int];
  cand_t cand_taken_by_tag[logic [TAG_W-1:0]][$];
  longint verdict_kinds[4];
  longint verdicts_unmatched;
  longint hit_handshakes;
  longint cands_open_max;

  // Count the cycles of each port with valid high and ready low, and the handshakes in a row. A
  // stretch is counted within its segment.
  always @(posedge clk) begin
    logic valid[STALL_PORTS];
    logic ready[STALL_PORTS];
    valid = '{hit_valid, cand_valid};
    ready = '{hit_ready, cand_ready};
    if (!rst_n || (stall_segment != stall_segment_last)) begin
      foreach (stall_run[p]) begin
        stall_run[p] = 0;
        stall_burst[p] = 0;
        stall_valid_before[p] = 1'b0;
        stall_lone_taken[p] = 1'b0;
      end
      stall_segment_last = stall_segment;
    end
    if (rst_n && init_done) begin
      for (int p = 0; p < STALL_PORTS; p++) begin
        if (valid[p] && !ready[p]) stall_run[p]++;
        else stall_run[p] = 0;
        if (valid[p] && ready[p]) stall_burst[p]++;
        else stall_burst[p] = 0;

        // an item that came alone, was taken at once, and had the next one right behind it
        if ((stall_segment >= 0) && stall_lone_taken[p] && valid[p]) begin
          stall_follow[stall_segment][p]++;
        end
        stall_lone_taken[p]   = valid[p] && ready[p] && !stall_valid_before[p];
        stall_valid_before[p] = valid[p];
        if (stall_segment >= 0) begin
          if (valid[p]) stall_valid[stall_segment][p]++;
          if (valid[p] && !ready[p]) stall_cycles[stall_segment][p]++;
          if (valid[p] && ready[p]) stall_transfers[stall_segment][p]++;
          if (stall_run[p] > stall_longest[stall_segment][p]) begin
            stall_longest[stall_segment][p] = stall_run[p];
          end
          if (stall_burst[p] > stall_burst_longest[stall_segment][p]) begin
            stall_burst_longest[stall_segment][p] = stall_burst[p];
          end
        end
      end
      if ((stall_segment >= 0) && ray_valid && !ray_ready) stall_intake[stall_segment]++;
    end
  end

  // Times the model lets the ray present this candidate
  function automatic int offered_count(bhr_model_result model, cand_t cand);
    int count;
    count = 0;
    foreach (model.offered[i]) begin
      if ((cand.kind == CAND_PROCEDURAL) != model.offered[i].procedural) continue;
      if ((cand.t == model.offered[i].t) && (cand.u == model.offered[i].u) &&
          (cand.v == model.offered[i].v) && (cand.prim_id == model.offered[i].prim_id) &&
          (cand.inst_id == model.offered[i].inst_id) &&
          (cand.front_face == model.offered[i].front_face)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic logic same_candidate(cand_t a, cand_t b);
    return (a.kind == b.kind) && (a.t == b.t) && (a.u == b.u) && (a.v == b.v) &&
        (a.prim_id == b.prim_id) && (a.inst_id == b.inst_id) && (a.front_face == b.front_face);
  endfunction

  // A ray suspends at each candidate until its verdict is taken, so a second candidate of the ray
  // or of the slot before that verdict is one presented twice. Across suspensions a ray presents
  // a candidate no more often than the model offers it.
  always @(posedge clk) begin
    cand_t cand;
    verdict_t verdict;
    int same;
    if (!rst_n) begin
      cand_open_slot.delete();
      cand_open_tag.delete();
      cand_taken_by_tag.delete();
    end else begin
      if (hit_valid && hit_ready) hit_handshakes++;
      if (verdict_valid && verdict_ready) begin
        verdict = verdict_t'(verdict_data);
        verdict_kinds[verdict_data[41:40]]++;
        if (cand_open_tag.exists(int'(verdict.slot))) begin
          cand_open_slot.delete(cand_open_tag[int'(verdict.slot)]);
          cand_open_tag.delete(int'(verdict.slot));
        end else begin
          verdicts_unmatched++;
        end
      end
      if (cand_valid && cand_ready) begin
        cand = cand_t'(cand_data);
        if (cand_open_slot.exists(cand.tag)) begin
          fail($sformatf(
               "candidate %h for tag %h taken while its candidate of slot %0d awaits its verdict",
               cand,
               cand.tag,
               cand_open_slot[cand.tag]
               ));
        end
        if (cand_open_tag.exists(int'(cand.slot))) begin
          fail($sformatf(
               "candidate %h for slot %0d taken while the slot's candidate for tag %h awaits its verdict",
               cand,
               cand.slot,
               cand_open_tag[int'(cand.slot)]
               ));
        end
        cand_open_slot[cand.tag] = cand.slot;
        cand_open_tag[int'(cand.slot)] = cand.tag;
        if (cand_open_tag.size() > cands_open_max) cands_open_max = cand_open_tag.size();
        if (live.exists(cand.tag)) begin
          same = 1;
          if (cand_taken_by_tag.exists(cand.tag)) begin
            for (int i = 0; i < cand_taken_by_tag[cand.tag].size(); i++) begin
              if (same_candidate(cand_taken_by_tag[cand.tag][i], cand)) same++;
            end
          end
          if (same > offered_count(model_of(cand.tag), cand)) begin
            fail($sformatf(
                 "candidate %h for tag %h taken %0d times, the model offers it %0d times",
                 cand,
                 cand.tag,
                 same,
                 offered_count(
                     model_of(cand.tag), cand
                 )
                 ));
          end
          cand_taken_by_tag[cand.tag].push_back(cand);
        end
      end
    end
  end

  function automatic void stall_begin(string label, ready_pattern_e hit_pattern,
                                      ready_pattern_e cand_pattern);
    if (stall_segments_used >= STALL_SEGMENTS) $fatal(1, "too many stall segments");
    stall_segment = stall_segments_used++;
    stall_label[stall_segment] = label;
    stall_pattern_of[stall_segment][STALL_HIT] = hit_pattern;
    stall_pattern_of[stall_segment][STALL_CAND] = cand_pattern;
    u_sink.hit_pattern = hit_pattern;
    u_sink.cand_pattern = cand_pattern;
  endfunction

  function automatic void stall_report(int segment);
    for (int p = 0; p < STALL_PORTS; p++) begin
      note($sformatf(
           "%s: %s port %s: valid %0d cycles, valid and not ready %0d cycles, longest %0d, %0d taken, longest run taken %0d, %0d lone items taken at once with the next right behind",
           stall_label[segment],
           STALL_PORT_NAME[p],
           stall_pattern_of[segment][p].name(),
           stall_valid[segment][p],
           stall_cycles[segment][p],
           stall_longest[segment][p],
           stall_transfers[segment][p],
           stall_burst_longest[segment][p],
           stall_follow[segment][p]
           ));
    end
    note($sformatf("%s: intake stalled %0d cycles", stall_label[segment], stall_intake[segment]));
  endfunction

  // Scene rays on every context until traffic_stop is set, every other warp forced non-opaque
  task automatic stall_traffic();
    int first;
    logic [7:0] flags;
    traffic_running++;
    while (!traffic_stop) begin
      if (u_ray.queued() < STALL_BACKLOG) begin
        first = $urandom_range(scene.rays.size() - 32, 0);
        flags = $urandom_range(1, 0) ? FLAG_FORCE_NON_OPAQUE : 8'h00;
        queue_scene(first, first + 31, 1, '1, -1, flags);
      end else begin
        @(posedge clk);
      end
    end
    traffic_running--;
  endtask

  task automatic stall_traffic_stop();
    traffic_stop = 1'b1;
    while (traffic_running != 0) @(posedge clk);
  endtask

  // One segment: both ports held low so that the queues behind them fill, then the patterns
  task automatic stall_phase(int index, ready_pattern_e hit_pattern, ready_pattern_e cand_pattern);
    stall_begin($sformatf("phase %0d hold", index), READY_LOW, READY_LOW);
    repeat (STALL_PREFIX) @(posedge clk);
    stall_begin($sformatf("phase %0d", index), hit_pattern, cand_pattern);
    repeat (STALL_BODY) @(posedge clk);
    stall_segment = -1;
    stall_report(stall_segments_used - 2);
    stall_report(stall_segments_used - 1);
  endtask

  // Every pattern of the hit port against every pattern of the candidate port, a reset while both
  // ports hold full queues, then a pass of traffic after it
  task automatic full_port_stall();
    logic [31:0] results;
    longint when;
    int phase;
    longint wait_start;
    hit_t held_hit;
    cand_t held_cand;
    full_start("scene");
    policy.terminate_percent = STALL_TERMINATE_PERCENT;
    u_sink.kind3_percent = STALL_KIND3_PERCENT;
    u_sink.low_stretch = STALL_LOW_STRETCH;
    u_sink.high_stretch = STALL_HIGH_STRETCH;
    u_sink.verdict_delay_min = 1;
    u_sink.verdict_delay_max = 40;
    u_mem.latency_min = 30;
    u_mem.latency_max = 120;
    fast_readies();
    stall_segments_used = 0;

    // warm up until results and candidates flow
    traffic_stop = 1'b0;
    fork
      stall_traffic();
    join_none
    u_sink.hit_pattern  = READY_HIGH;
    u_sink.cand_pattern = READY_HIGH;
    repeat (3000) @(posedge clk);

    phase = 0;
    for (int offset = 0; offset < 4; offset++) begin
      for (int p = 0; p < 4; p++) begin
        stall_phase(phase, stall_patterns[p], stall_patterns[(p+offset)%4]);
        phase++;
      end
    end

    // reset while both ports present and hold full queues; hit_ready and cand_ready stay high
    // through the reset and in the first cycle after it
    stall_begin("reset hold", READY_LOW, READY_LOW);
    repeat (STALL_RESET_HOLD) @(posedge clk);
    wait_start = cycle;
    while (!(hit_valid && cand_valid) && (cycle - wait_start < 5000)) @(posedge clk);
    stall_segment = -1;
    stall_report(stall_segments_used - 1);
    if (!(hit_valid && cand_valid)) begin
      fail("hit and candidate ports were not both presenting before the reset");
    end
    held_hit  = hit_t'(hit_data);
    held_cand = cand_t'(cand_data);
    note($sformatf(
         "reset with result tag %h and candidate tag %h presented, %0d rays open, %0d candidates awaiting verdicts",
         held_hit.tag,
         held_cand.tag,
         live.size(),
         cand_open_tag.size()
         ));
    stall_traffic_stop();
    u_sink.ready_in_reset = 1'b1;
    u_sink.hit_pattern = READY_HIGH;
    u_sink.cand_pattern = READY_HIGH;
    reset_block(12);
    wait_init();
    u_sink.ready_in_reset = 1'b0;
    hit_handshakes = 0;
    check_reset_regs();
    full_setup();

    // after the reset: the patterns once more on both ports
    traffic_stop = 1'b0;
    fork
      stall_traffic();
    join_none
    repeat (1000) @(posedge clk);
    for (int p = 0; p < 4; p++) begin
      stall_phase(phase, stall_patterns[p], stall_patterns[p]);
      phase++;
    end
    stall_traffic_stop();
    wait_sent();
    u_sink.hit_pattern  = READY_HIGH;
    u_sink.cand_pattern = READY_HIGH;
    full_finish("full_port_stall");

    // results counted by the block since the reset
    read_perf(PERF_RESULTS, results, when);
    note($sformatf("PERF_1 %0d, %0d results taken since the reset", results, hit_handshakes));
    if (longint'(results) != hit_handshakes) begin
      fail($sformatf("PERF_1 reads %0d, %0d results were taken", results, hit_handshakes));
    end

    // every pattern under test must have stalled each port in each of its segments; the holds
    // before them only fill the queues
    for (int s = 0; s < stall_segments_used; s++) begin
      for (int p = 0; p < STALL_PORTS; p++) begin
        if (!(stall_pattern_of[s][p] inside {READY_LONG_LOW, READY_ALTERNATE, READY_AFTER_NEW}))
          continue;
        if (stall_cycles[s][p] == 0) begin
          fail($sformatf(
               "%s: %s pattern %s never stalled the port",
               stall_label[s],
               STALL_PORT_NAME[p],
               stall_pattern_of[s][p].name()
               ));
        end
        if ((stall_pattern_of[s][p] == READY_LONG_LOW) &&
            (stall_longest[s][p] < STALL_LOW_STRETCH / 2)) begin
          fail($sformatf(
               "%s: %s port held for at most %0d cycles under long low stretches",
               stall_label[s],
               STALL_PORT_NAME[p],
               stall_longest[s][p]
               ));
        end
      end
    end

    // verdicts of every kind, each candidate answered
    note($sformatf(
         "verdicts taken: IGNORE %0d, ACCEPT %0d, TERMINATE %0d, kind 3 %0d; %0d matched no candidate taken; at most %0d candidates awaited verdicts at once",
         verdict_kinds[0],
         verdict_kinds[1],
         verdict_kinds[2],
         verdict_kinds[3],
         verdicts_unmatched,
         cands_open_max
         ));
    foreach (verdict_kinds[k]) begin
      if (verdict_kinds[k] == 0) fail($sformatf("no verdict of kind %0d taken", k));
    end
    if (cand_open_tag.size() != 0) begin
      fail($sformatf("%0d candidates never had a verdict taken", cand_open_tag.size()));
    end
    note($sformatf("%0d candidates, %0d verdicts", u_sink.cand_count, u_sink.verdict_count));
  endtask
