// Node cache testbench
module bhr_ncache_tb;
  import bhr_pkg::*;

  localparam int NUM_BANKS = 2;
  localparam int NUM_TESTERS = 3;
  localparam int QUEUE_DEPTH = 16;
  localparam int RESET_CYCLES = 5;
  localparam int SHOW_ERRORS = 20;

  typedef struct {
    line_ptr_t        line;
    step_kind_e       kind;
    inst_line_e       inst_line;
    tri_pick_t        tri_pick;
    logic             level;
    logic [CTX_W-1:0] ctx;
  } want_t;

  typedef struct {
    logic             busy;
    line_ptr_t        line;
    step_kind_e       kind;
    inst_line_e       inst_line;
    tri_pick_t        tri_pick;
    logic             level;
    logic [CTX_W-1:0] ctx;
    longint           issued;
  } slot_rec_t;

  // Memory versions at a commit; lookups of the context issued after it must see at least these
  typedef struct {
    longint cycle;
    int     versions[line_ptr_t];
  } commit_rec_t;

  // A read that ended in an error
  typedef struct {
    longint    cycle;
    axi_resp_e resp;
  } failure_t;

  typedef struct {
    axi_id_t   id;
    line_ptr_t line;
    line_t     data;
    longint    due;
    int        sent;
    int        error_beat;
    axi_resp_e error_resp;
  } burst_t;

  logic   clk;
  logic   rst_n;
  logic   reset_ending = 1'b0;
  logic   first_after_reset = 1'b0;
  longint cycle;
  int     errors;
  string  test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Design under test

  bhr_vr_if #(.T(lookup_req_t)) lookup[NUM_BANKS] ();
  bhr_credit_if #(.T(box_in_t)) box_in ();
  bhr_credit_if #(.T(tri_in_t)) tri_in ();
  bhr_credit_if #(.T(inst_in_t)) inst_in ();
  bhr_pipe_if #(.T(fill_fault_t)) fill_fault ();
  bhr_axi_rd_if fill_rd ();
  bhr_cfg_if cfg ();
  bhr_evt_if evt ();

  bhr_ncache u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .lookup    (lookup),
      .box_out   (box_in),
      .tri_out   (tri_in),
      .inst_out  (inst_in),
      .fill_fault(fill_fault),
      .fill_rd   (fill_rd),
      .cfg       (cfg),
      .evt       (evt)
  );

  assign cfg.bank       = '0;
  assign cfg.ring       = '0;
  assign cfg.global_cfg = '0;
  assign cfg.epoch      = '0;
  assign cfg.init_done  = '1;
  assign cfg.abort      = '0;
  assign cfg.flush      = '0;
  assign cfg.ring_rptr  = '0;

  // Scheduler side

  logic        [NUM_BANKS-1:0] lookup_valid = '0;
  lookup_req_t                 lookup_data       [NUM_BANKS];
  logic        [NUM_BANKS-1:0] lookup_ready;
  logic        [  NUM_CTX-1:0] commit;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_lookup
    assign lookup[bank].valid = lookup_valid[bank];
    assign lookup[bank].data  = lookup_data[bank];
    assign lookup_ready[bank] = lookup[bank].ready;
  end

  assign cfg.commit = commit;

  want_t                       wants            [  NUM_BANKS] [$];
  slot_rec_t                   slots            [  NUM_SLOTS];
  int                          free_slots       [          $];
  longint                      inst_lines       [          3];
  longint                      tri_picks        [          8];
  int                          outstanding;
  longint                      answered;
  longint                      faults;

  // Memory

  int                          version          [ line_ptr_t];
  int                          fetches          [ line_ptr_t];
  failure_t                    failures         [ line_ptr_t] [$];
  axi_resp_e                   inject_error     [ line_ptr_t] [$];
  commit_rec_t                 commits          [    NUM_CTX] [$];
  longint                      fault_count      [ axi_resp_e];
  burst_t                      bursts           [          $];
  logic      [           63:0] id_busy;
  int                          latency_min;
  int                          latency_max;
  int                          ar_ready_percent;
  int                          error_permille;
  longint                      bursts_done;
  longint                      beats_sent;
  int                          error_beat_pick;
  logic                        beat_round_robin;
  int                          last_beat_id;

  // Testers

  int                          queue_count      [NUM_TESTERS];
  int                          pop_percent      [NUM_TESTERS];
  logic      [NUM_TESTERS-1:0] tester_credit;
  longint                      hit_pulses;
  longint                      miss_pulses;

  assign box_in.credit  = tester_credit[0];
  assign tri_in.credit  = tester_credit[1];
  assign inst_in.credit = tester_credit[2];

  // Occupancy
  longint occupancy_sum;
  longint occupancy_cycles;

  // Timing probes of the merge tests. Edges are numbered by the cycle count at the clock edge that
  // samples the event, and the search edge of a lookup or install is the edge at which the
  // statistics module counts it.
  typedef struct {
    int        bank;
    int        slot;
    line_ptr_t line;
    longint    taken;
    longint    search;
    logic      hit;
    int        answers;
    logic      faulted;
    axi_resp_e resp;
    longint    answer_edge;
  } probe_t;

  typedef struct {
    line_ptr_t line;
    axi_id_t   id;
    longint    ar_edge;
    longint    last_edge;
    longint    install_edge;
    axi_resp_e resp;
  } read_rec_t;

  logic      probe_on = 1'b0;
  probe_t    probes       [$];
  int        probe_of_slot[NUM_SLOTS];
  int        to_search    [NUM_BANKS] [$];
  read_rec_t reads        [$];
  int        read_of_id   [NUM_MSHR];
  int        to_install   [NUM_BANKS] [$];
  longint    replay_edges [NUM_BANKS] [$];
  longint    stat_lookups [NUM_BANKS];
  longint    stat_hits    [NUM_BANKS];
  longint    stat_replays [NUM_BANKS];
  longint    stat_installs[NUM_BANKS];
  int        covered      [string];

  // Line contents, a hash of the line pointer, the word and the version

  function automatic logic [31:0] mix(logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic line_t line_data(line_ptr_t line, int line_version);
    line_t data;
    for (int word = 0; word < LINE_W / 32; word++) begin
      data[word*32+:32] = mix(line[31:0] ^ mix({line[33:32], 14'(line_version), 16'(word)}));
    end
    return data;
  endfunction

  function automatic int version_of(line_ptr_t line);
    return version.exists(line) ? version[line] : 0;
  endfunction

  longint waiting_first = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= SHOW_ERRORS) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Record a lookup as it is taken
  function automatic void probe_taken(int bank, int slot);
    probe_of_slot[slot] = probes.size();
    to_search[bank].push_back(probes.size());
    probes.push_back('{bank: bank, slot: slot, line: slots[slot].line, taken: cycle, search: -1,
                       hit: 1'b0, answers: 0, faulted: 1'b0, resp: AXI_OKAY, answer_edge: -1});
  endfunction

  // Count every answer, so that a second one for a lookup shows
  function automatic void probe_answer(int slot, logic fault, axi_resp_e resp);
    int index;
    index = probe_of_slot[slot];
    if (index < 0) return;
    probes[index].answers++;
    if (probes[index].answers == 1) begin
      probes[index].faulted = fault;
      probes[index].resp = resp;
      probes[index].answer_edge = cycle;
    end
  endfunction

  // Note the edge of a read's last beat; an OKAY read then waits for its install
  function automatic void probe_last_beat(burst_t burst, longint sampled);
    int index;
    index = read_of_id[burst.id];
    if (index < 0) return;
    reads[index].last_edge = sampled;
    reads[index].resp = (burst.error_beat >= 0) ? burst.error_resp : AXI_OKAY;
    if (burst.error_beat < 0) to_install[int'(burst.line[0])].push_back(index);
  endfunction

  // Serve the due burst whose ID comes next after the last beat's ID
  function automatic int next_in_turn(int ready_bursts[$]);
    int best;
    int best_gap;
    best = ready_bursts[0];
    best_gap = 2 * NUM_MSHR;
    foreach (ready_bursts[index]) begin
      int gap;
      gap = (int'(bursts[ready_bursts[index]].id) - last_beat_id - 1 + 2 * NUM_MSHR) % (2 * NUM_MSHR);
      if (gap < best_gap) begin
        best_gap = gap;
        best = ready_bursts[index];
      end
    end
    return best;
  endfunction

  // Give each new lookup its search edge and each OKAY read its install edge, from the statistics
  // counters. New lookups of a bank reach the search stage in the order they were taken, and
  // installs follow the order in which their reads completed.
  always @(negedge clk) begin
    if (rst_n && probe_on) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        longint lookups;
        longint hits;
        longint replays;
        longint installs;
        lookups  = longint'(u_dut.u_ncache_stats.lookups[bank]);
        hits     = longint'(u_dut.u_ncache_stats.hits[bank]);
        replays  = longint'(u_dut.u_ncache_stats.replays[bank]);
        installs = longint'(u_dut.u_ncache_stats.installs[bank]);
        if (lookups - stat_lookups[bank] > 1 || installs - stat_installs[bank] > 1) begin
          fail($sformatf("bank %0d counted two lookups or two installs in one cycle", bank));
        end
        if (lookups != stat_lookups[bank]) begin
          if (to_search[bank].size() == 0) begin
            fail($sformatf("bank %0d searched a lookup that was never taken", bank));
          end else begin
            int index;
            index = to_search[bank].pop_front();
            probes[index].search = cycle - 1;
            probes[index].hit = (hits != stat_hits[bank]);
          end
        end
        for (longint count = stat_replays[bank]; count < replays; count++) begin
          replay_edges[bank].push_back(cycle - 1);
        end
        if (installs != stat_installs[bank]) begin
          if (to_install[bank].size() == 0) begin
            fail($sformatf("bank %0d installed with no complete read", bank));
          end else begin
            reads[to_install[bank].pop_front()].install_edge = cycle - 1;
          end
        end
        stat_lookups[bank]  = lookups;
        stat_hits[bank]     = hits;
        stat_replays[bank]  = replays;
        stat_installs[bank] = installs;
      end
    end
  end

  // Cycle count
  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Check that waiting work goes ahead of a new lookup when both banks want one tester
  always @(negedge clk) begin
    if (rst_n && u_dut.tester_clash) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if ((u_dut.candidate[bank].kind == bhr_ncache_pkg::OP_REPLAY ||
             u_dut.candidate[bank].kind == bhr_ncache_pkg::OP_REISSUE) &&
            u_dut.candidate[1-bank].kind == bhr_ncache_pkg::OP_LOOKUP) begin
          waiting_first++;
          if (!u_dut.tester_win[bank]) begin
            fail($sformatf("bank %0d: a waiting step lost its tester to a lookup", bank));
          end
        end
      end
    end
  end

  // Present requests and record the accepted ones. In the last cycle of a reset the first request
  // is presented, so that it is valid in the first cycle after the reset.
  always @(posedge clk) begin
    if (!rst_n && !reset_ending) begin
      lookup_valid <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        logic free;
        free = !lookup_valid[bank] || lookup_ready[bank] || !rst_n;
        if (lookup_valid[bank] && lookup_ready[bank]) begin
          int slot;
          slot = int'(lookup_data[bank].slot);
          if (!rst_n) fail("lookup taken in reset");
          if (first_after_reset) begin
            first_after_reset = 1'b0;
            if (cycle != 0) fail("first lookup after a reset not taken in its first cycle");
          end
          if (slots[slot].busy) fail($sformatf("slot %0d issued twice", slot));
          slots[slot].busy   = 1'b1;
          slots[slot].line   = lookup_data[bank].line;
          slots[slot].kind   = lookup_data[bank].kind;
          slots[slot].inst_line = lookup_data[bank].inst_line;
          slots[slot].tri_pick = lookup_data[bank].tri_pick;
          slots[slot].level  = lookup_data[bank].level;
          slots[slot].ctx    = lookup_data[bank].ctx;
          slots[slot].issued = cycle;
          outstanding++;
          if (probe_on) probe_taken(bank, slot);
        end
        if (free) begin
          if (wants[bank].size() != 0 && free_slots.size() != 0) begin
            want_t want;
            want = wants[bank].pop_front();
            lookup_valid[bank] <= 1'b1;
            lookup_data[bank] <= '{
                slot: SLOT_W'(free_slots.pop_front()),
                ctx: want.ctx,
                level: want.level,
                kind: want.kind,
                inst_line: want.inst_line,
                tri_pick: want.tri_pick,
                line: want.line
            };
          end else begin
            lookup_valid[bank] <= 1'b0;
            lookup_data[bank]  <= 'x;
          end
        end
      end
    end
  end

  // The oldest version a lookup may return: the version at the latest commit of its context that
  // came before it. A lookup taken in the cycle of the commit already reads for the new epoch.
  function automatic int oldest_version(int slot);
    line_ptr_t line;
    int ctx;
    line = slots[slot].line;
    ctx  = int'(slots[slot].ctx);
    for (int index = commits[ctx].size() - 1; index >= 0; index--) begin
      if (commits[ctx][index].cycle + 1 <= slots[slot].issued) begin
        return commits[ctx][index].versions.exists(line) ? commits[ctx][index].versions[line] : 0;
      end
    end
    return 0;
  endfunction

  // Check an answer against the slot's request and the memory
  task automatic take_answer(int tester, int slot, logic level, line_t data,
                            inst_line_e inst_line = INST_LINE_STATIC, tri_pick_t tri_pick = '0);
    step_kind_e expected_kind;
    logic matched;
    int oldest;
    if (probe_on) probe_answer(slot, 1'b0, AXI_OKAY);
    if (!slots[slot].busy) begin
      fail($sformatf("answer for idle slot %0d", slot));
      return;
    end
    expected_kind = slots[slot].kind;
    if ((tester == 0 && expected_kind != STEP_BOX) || (tester == 1 && expected_kind != STEP_TRI) ||
        (tester == 2 && expected_kind != STEP_INST)) begin
      fail($sformatf("slot %0d answered on tester %0d", slot, tester));
    end
    if (tester != 2 && level != slots[slot].level) begin
      fail($sformatf("slot %0d level changed", slot));
    end
    if (tester == 2 && inst_line != slots[slot].inst_line) begin
      fail($sformatf("slot %0d record line %0d answered as %0d", slot, slots[slot].inst_line,
                     inst_line));
    end
    if (tester == 2) inst_lines[slots[slot].inst_line]++;
    if (tester == 1 && tri_pick != slots[slot].tri_pick) begin
      fail($sformatf("slot %0d triangle pick %h answered as %h", slot, slots[slot].tri_pick,
                     tri_pick));
    end
    if (tester == 1) tri_picks[slots[slot].tri_pick]++;
    oldest  = oldest_version(slot);
    matched = 1'b0;
    for (int line_version = oldest; line_version <= version_of(slots[slot].line); line_version++) begin
      if (data === line_data(slots[slot].line, line_version)) matched = 1'b1;
    end
    if (!matched) begin
      fail($sformatf("slot %0d context %0d line %h: data of another line or of a version before %0d",
                     slot, slots[slot].ctx, slots[slot].line, oldest));
    end
    slots[slot].busy = 1'b0;
    free_slots.push_back(slot);
    outstanding--;
    answered++;
  endtask

  // Testers: queues of 16, popped at random, a credit back per pop
  always @(posedge clk) begin
    if (!rst_n) begin
      tester_credit <= '0;
      for (int tester = 0; tester < NUM_TESTERS; tester++) queue_count[tester] = 0;
    end else begin
      logic [NUM_TESTERS-1:0] arrive;
      arrive = {inst_in.valid, tri_in.valid, box_in.valid};
      if (box_in.valid)
        take_answer(0, int'(box_in.data.slot), box_in.data.level, line_t'(box_in.data.node));
      if (tri_in.valid)
        take_answer(1, int'(tri_in.data.slot), tri_in.data.level, line_t'(tri_in.data.rec),
                    INST_LINE_STATIC, tri_in.data.pick);
      if (inst_in.valid) begin
        take_answer(2, int'(inst_in.data.slot), 1'b0, line_t'(inst_in.data.rec), inst_in.data.line);
      end
      for (int tester = 0; tester < NUM_TESTERS; tester++) begin
        logic pop;
        pop = queue_count[tester] != 0 && ($urandom_range(99) < pop_percent[tester]);
        tester_credit[tester] <= pop;
        queue_count[tester] = queue_count[tester] - int'(pop) + int'(arrive[tester]);
        if (queue_count[tester] > QUEUE_DEPTH) begin
          fail($sformatf("tester %0d queue overflow", tester));
        end
      end
    end
  end

  // Fill faults
  always @(posedge clk) begin
    if (rst_n && fill_fault.valid) begin
      int slot;
      slot = int'(fill_fault.data.slot);
      if (probe_on) probe_answer(slot, 1'b1, fill_fault.data.resp);
      if (!slots[slot].busy) begin
        fail($sformatf("fault for idle slot %0d", slot));
      end else begin
        line_ptr_t line;
        logic found;
        line  = slots[slot].line;
        found = 1'b0;
        if (failures.exists(line)) begin
          for (int index = 0; index < failures[line].size(); index++) begin
            if (failures[line][index].cycle >= slots[slot].issued &&
                failures[line][index].resp == fill_fault.data.resp) begin
              found = 1'b1;
            end
          end
        end
        if (!found) begin
          fail($sformatf("fault %s for slot %0d, line %h had no read failing so since its lookup",
                         fill_fault.data.resp.name(), slot, line));
        end
        fault_count[fill_fault.data.resp] = fault_count.exists(fill_fault.data.resp) ?
            fault_count[fill_fault.data.resp] + 1 : 1;
        slots[slot].busy = 1'b0;
        free_slots.push_back(slot);
        outstanding--;
        faults++;
      end
    end
  end

  // Memory: address channel
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_rd.ar_ready <= 1'b0;
      id_busy = '0;
    end else begin
      if (fill_rd.ar_valid && fill_rd.ar_ready) begin
        burst_t burst;
        line_ptr_t line;
        line = fill_rd.ar_addr[ADDR_W-1:LINE_OFFSET_W];
        if (fill_rd.ar_addr[LINE_OFFSET_W-1:0] != '0) fail("unaligned line read");
        if (fill_rd.ar_len != 8'd3) fail($sformatf("read of %0d beats", fill_rd.ar_len + 1));
        if (int'(fill_rd.ar_id) >= NUM_MSHR) fail($sformatf("read ID %0d", fill_rd.ar_id));
        if (id_busy[fill_rd.ar_id]) fail($sformatf("read ID %0d reused in flight", fill_rd.ar_id));
        id_busy[fill_rd.ar_id] = 1'b1;
        burst.id = fill_rd.ar_id;
        burst.line = line;
        burst.data = line_data(line, version_of(line));
        burst.due = cycle + $urandom_range(latency_max, latency_min);
        burst.sent = 0;
        burst.error_beat = -1;
        burst.error_resp = AXI_SLVERR;
        if (inject_error.exists(line) && inject_error[line].size() != 0) begin
          burst.error_resp = inject_error[line].pop_front();
          burst.error_beat = (error_beat_pick >= 0) ? error_beat_pick : $urandom_range(3);
        end else if ($urandom_range(999) < error_permille) begin
          burst.error_beat = $urandom_range(3);
          burst.error_resp = $urandom_range(1) ? AXI_SLVERR : AXI_DECERR;
        end
        fetches[line] = fetches.exists(line) ? fetches[line] + 1 : 1;
        bursts.push_back(burst);
        if (probe_on) begin
          read_of_id[fill_rd.ar_id] = reads.size();
          reads.push_back('{line: line, id: fill_rd.ar_id, ar_edge: cycle, last_edge: -1,
                            install_edge: -1, resp: AXI_OKAY});
        end
      end
      fill_rd.ar_ready <= ($urandom_range(99) < ar_ready_percent);
    end
  end

  // Memory: read data, one beat a cycle from any burst that is due
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_rd.r_valid <= 1'b0;
    end else begin
      int ready_bursts[$];
      ready_bursts.delete();
      fill_rd.r_valid <= 1'b0;
      for (int index = 0; index < bursts.size(); index++) begin
        if (bursts[index].due <= cycle) ready_bursts.push_back(index);
      end
      if (ready_bursts.size() != 0) begin
        int index;
        int beat;
        if (beat_round_robin) index = next_in_turn(ready_bursts);
        else index = ready_bursts[$urandom_range(ready_bursts.size()-1)];
        beat = bursts[index].sent;
        last_beat_id = int'(bursts[index].id);
        fill_rd.r_valid <= 1'b1;
        fill_rd.r_id <= bursts[index].id;
        fill_rd.r_data <= bursts[index].data[beat*AXI_DATA_W+:AXI_DATA_W];
        fill_rd.r_resp <= (beat == bursts[index].error_beat) ? bursts[index].error_resp : AXI_OKAY;
        fill_rd.r_last <= (beat == 3);
        beats_sent++;
        bursts[index].sent++;
        if (beat == 3) begin
          if (bursts[index].error_beat >= 0) begin
            failures[bursts[index].line].push_back('{cycle + 1, bursts[index].error_resp});
          end
          if (probe_on) probe_last_beat(bursts[index], cycle + 1);
          id_busy[bursts[index].id] = 1'b0;
          bursts_done++;
          bursts.delete(index);
        end
      end
    end
  end

  // Performance events and MSHR occupancy
  always @(posedge clk) begin
    if (rst_n) begin
      hit_pulses += longint'(evt.perf_cache_hit);
      miss_pulses += longint'(evt.perf_cache_miss);
      occupancy_sum += longint'($countones(u_dut.u_mshr.busy));
      occupancy_cycles++;
    end
  end

  // Helpers for the scenarios

  function automatic line_ptr_t make_line(int bank, int set, int tag);
    return {27'(tag), 6'(set), 1'(bank)};
  endfunction

  task automatic want(int bank, line_ptr_t line, step_kind_e kind = STEP_BOX, logic level = 1'b0,
                      int ctx = 0);
    if (line[0] != 1'(bank)) $fatal(1, "line %h does not belong to bank %0d", line, bank);
    wants[bank].push_back('{line: line, kind: kind, inst_line: record_line_of(kind),
                            tri_pick: tri_pick_of(kind), level: level, ctx: CTX_W'(ctx)});
  endtask

  // Triangle steps carry a random pick, the others none
  function automatic tri_pick_t tri_pick_of(step_kind_e kind);
    if (kind != STEP_TRI) return '0;
    return tri_pick_t'($urandom_range(7));
  endfunction

  function automatic logic every_pick_seen();
    foreach (tri_picks[pick]) begin
      if (tri_picks[pick] == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Instance steps name one of the three record lines, the others the static one
  function automatic inst_line_e record_line_of(step_kind_e kind);
    if (kind != STEP_INST) return INST_LINE_STATIC;
    return inst_line_e'($urandom_range(2));
  endfunction

  function automatic step_kind_e random_kind();
    int pick;
    pick = $urandom_range(9);
    return (pick < 6) ? STEP_BOX : (pick < 9) ? STEP_TRI : STEP_INST;
  endfunction

  task automatic wait_idle(int limit = 20000);
    int waited;
    waited = 0;
    while ((outstanding != 0 || wants[0].size() != 0 || wants[1].size() != 0 ||
            lookup_valid != '0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf("watchdog: %0d lookups still outstanding after %0d cycles", outstanding, limit
           ));
    end
    repeat (8) @(posedge clk);
  endtask

  // Commit and record the memory versions that the contexts must see from now on
  task automatic do_commit(logic [NUM_CTX-1:0] mask);
    @(posedge clk);
    commit <= mask;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (mask[ctx]) begin
        commit_rec_t record;
        record.cycle = cycle;
        record.versions = version;
        commits[ctx].push_back(record);
      end
    end
    @(posedge clk);
    commit <= '0;
  endtask

  function automatic int fetch_count(line_ptr_t line);
    return fetches.exists(line) ? fetches[line] : 0;
  endfunction

  function automatic longint total_fetches();
    longint total;
    total = 0;
    foreach (fetches[line]) total += fetches[line];
    return total;
  endfunction

  // Scenarios

  // First touches miss once each, second touches all hit
  task automatic test_basic();
    line_ptr_t lines[$];
    longint fetches_before;
    $display("basic: 64 lines, each set of both banks filled to its four ways");
    for (int set = 0; set < 8; set++) begin
      for (int tag = 0; tag < 4; tag++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) lines.push_back(make_line(bank, set, tag + 1));
      end
    end
    foreach (lines[index]) want(int'(lines[index][0]), lines[index], random_kind());
    wait_idle();
    foreach (lines[index]) begin
      if (fetch_count(lines[index]) != 1) begin
        fail($sformatf(
             "line %h fetched %0d times on first touch", lines[index], fetch_count(lines[index])));
      end
    end
    $display("basic: second touch in random order");
    fetches_before = total_fetches();
    lines.shuffle();
    foreach (lines[index]) want(int'(lines[index][0]), lines[index], random_kind());
    wait_idle();
    if (total_fetches() != fetches_before) fail("second touch of resident lines fetched again");
    // Two events in a cycle leave as pulses in later cycles
    repeat (64) @(posedge clk);
    if (hit_pulses != 64 || miss_pulses != 64) begin
      fail($sformatf("counted %0d hits and %0d misses, expected 64 and 64", hit_pulses, miss_pulses
           ));
    end
    $display("basic: a fifth line per set evicts round robin, then everything is read back");
    for (int set = 0; set < 8; set++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) want(bank, make_line(bank, set, 9), STEP_TRI);
    end
    wait_idle();
    foreach (lines[index]) want(int'(lines[index][0]), lines[index], random_kind());
    wait_idle();
  endtask

  // Two rays of one packet one cycle apart to one line, then a burst of sixteen
  task automatic test_same_line();
    line_ptr_t line;
    $display("same_line: two lookups of one line in consecutive cycles");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      line = make_line(bank, 5, 100);
      want(bank, line);
      want(bank, line);
    end
    wait_idle();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      line = make_line(bank, 5, 100);
      if (fetch_count(line) != 1) begin
        fail($sformatf("bank %0d: line fetched %0d times", bank, fetch_count(line)));
      end
    end
    $display("same_line: sixteen lookups of one line back to back, mixed kinds");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      line = make_line(bank, 7, 200);
      for (int index = 0; index < 16; index++) want(bank, line, random_kind(), 1'(index));
    end
    wait_idle();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      line = make_line(bank, 7, 200);
      if (fetch_count(line) != 1) begin
        fail($sformatf("bank %0d: line fetched %0d times", bank, fetch_count(line)));
      end
    end
  endtask

  // A lookup of one line in every cycle from its miss through its install and after
  task automatic test_install_window();
    $display("install_window: a lookup of the missing line in every cycle, ten lines");
    for (int round = 0; round < 10; round++) begin
      line_ptr_t line;
      int bank;
      bank = round % 2;
      line = make_line(bank, round, 300 + round);
      latency_min = 60 + 10 * round;
      latency_max = latency_min;
      for (int index = 0; index < 230; index++) want(bank, line, STEP_BOX);
      wait_idle();
      if (fetch_count(line) != 1) begin
        fail($sformatf("line %h fetched %0d times", line, fetch_count(line)));
      end
    end
    $display("install_window: both banks at once, tri and box lookups alternating");
    latency_min = 60;
    latency_max = 200;
    for (int round = 0; round < 4; round++) begin
      for (int index = 0; index < 120; index++) begin
        want(0, make_line(0, 20 + round, 400), (index % 2) ? STEP_TRI : STEP_BOX);
        want(1, make_line(1, 20 + round, 400), (index % 2) ? STEP_BOX : STEP_TRI);
      end
      wait_idle();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (fetch_count(make_line(bank, 20 + round, 400)) != 1) begin
          fail($sformatf(
               "round %0d bank %0d: line fetched %0d times",
               round,
               bank,
               fetch_count(
                   make_line(bank, 20 + round, 400)
               )
               ));
        end
      end
    end
  endtask

  // Hits to a set while other lines of the same set are installed into it
  task automatic test_fill_hit_set();
    $display(
        "fill_hit_set: four resident lines of a set are read every cycle while fills evict them");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int tag = 0; tag < 4; tag++) want(bank, make_line(bank, 3, tag + 1));
    end
    wait_idle();
    latency_min = 60;
    latency_max = 120;
    for (int index = 0; index < 3000; index++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (index % 25 == 0) want(bank, make_line(bank, 3, 1000 + index));
        else want(bank, make_line(bank, 3, 1 + $urandom_range(3)), random_kind());
      end
    end
    wait_idle(60000);
  endtask

  // Sibling nodes in both banks fill together and replay 32 box lines through 16 credits
  task automatic test_siblings();
    $display("siblings: 16 waiters on a line in each bank, fills completing together");
    pop_percent[0] = 20;
    for (int round = 0; round < 6; round++) begin
      latency_min = 100;
      latency_max = 100;
      for (int index = 0; index < 16; index++) begin
        want(0, make_line(0, 40 + round, 500));
        want(1, make_line(1, 40 + round, 500));
      end
      wait_idle();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (fetch_count(make_line(bank, 40 + round, 500)) != 1) fail("sibling fetched twice");
      end
    end
    pop_percent[0] = 100;
  endtask

  // Triangle steps of one line merge on its miss and replay through a slow triangle tester, each
  // with its own pick
  task automatic test_tri_pick();
    $display("tri_pick: 16 triangle steps on a missing line in each bank, a slow triangle tester");
    pop_percent[1] = 15;
    for (int round = 0; round < 6; round++) begin
      latency_min = 100;
      latency_max = 100;
      for (int index = 0; index < 16; index++) begin
        want(0, make_line(0, 50 + round, 550), STEP_TRI, 1'(index));
        want(1, make_line(1, 50 + round, 550), index % 3 == 0 ? STEP_BOX : STEP_TRI);
      end
      wait_idle();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (fetch_count(make_line(bank, 50 + round, 550)) != 1) begin
          fail($sformatf("round %0d bank %0d: line fetched %0d times", round, bank,
                         fetch_count(make_line(bank, 50 + round, 550))));
        end
      end
    end
    $display("tri_pick: the same lines read again as hits, beside new misses");
    latency_min = 60;
    latency_max = 200;
    for (int index = 0; index < 400; index++) begin
      int bank;
      bank = index % 2;
      if (index % 10 == 0) want(bank, make_line(bank, 60 + index % 4, 600 + index), STEP_TRI);
      else want(bank, make_line(bank, 50 + index % 6, 550), random_kind());
    end
    wait_idle(60000);
    pop_percent[1] = 100;
  endtask

  // Memory is rewritten, then committed, and must be read fresh. Rays in flight at a commit may
  // still fill old data, so a rewrite is always followed by a commit before the next reads.
  task automatic rewrite_and_commit(line_ptr_t lines[$], int ctx);
    foreach (lines[index]) version[lines[index]] = version_of(lines[index]) + 1;
    do_commit(NUM_CTX'(1) << ctx);
  endtask

  task automatic test_commit();
    line_ptr_t lines[$];
    line_ptr_t one  [$];
    $display("commit: lines read, memory rewritten and committed, lines read again");
    for (int index = 0; index < 48; index++) lines.push_back(make_line(index % 2, index, 700));
    foreach (lines[index]) want(int'(lines[index][0]), lines[index], random_kind());
    wait_idle();
    for (int round = 0; round < NUM_CTX; round++) begin
      rewrite_and_commit(lines, round);
      foreach (lines[index]) want(int'(lines[index][0]), lines[index], random_kind(), 1'b0, round);
      wait_idle();
      foreach (lines[index]) begin
        if (fetch_count(lines[index]) != round + 2) begin
          fail($sformatf(
               "line %h fetched %0d times after %0d commits",
               lines[index],
               fetch_count(
                   lines[index]
               ),
               round + 1
               ));
        end
      end
    end
    $display("commit: commit while the reads are in flight, their lines are not installed");
    latency_min = 150;
    latency_max = 200;
    lines = lines[0:23];
    foreach (lines[index]) begin
      lines[index] = make_line(index % 2, index, 800);
      want(int'(lines[index][0]), lines[index], random_kind(), 1'b0, 2);
    end
    repeat (60) @(posedge clk);
    do_commit(4'b0100);
    foreach (lines[index]) want(int'(lines[index][0]), lines[index], random_kind(), 1'b0, 2);
    wait_idle();
    foreach (lines[index]) begin
      // A third read follows when the older read lands last and clears the context again
      if (fetch_count(lines[index]) < 2 || fetch_count(lines[index]) > 3) begin
        fail($sformatf("line %h fetched %0d times, expected once on each side of the commit",
                       lines[index], fetch_count(lines[index])));
      end
    end
    rewrite_and_commit(lines, 1);
    foreach (lines[index]) want(int'(lines[index][0]), lines[index], random_kind(), 1'b0, 1);
    wait_idle();
    $display("commit: commits in the cycles around installs, with reads of the same lines");
    latency_min = 60;
    latency_max = 200;
    for (int round = 0; round < 20; round++) begin
      line_ptr_t line;
      line = make_line(round % 2, 50 + round % 10, 900 + round);
      for (int index = 0; index < 40; index++) begin
        want(round % 2, line, STEP_BOX, 1'b0, (round + index) % NUM_CTX);
      end
      repeat (55 + $urandom_range(150)) @(posedge clk);
      do_commit(NUM_CTX'(1) << (round % NUM_CTX));
      wait_idle();
      one.delete();
      one.push_back(line);
      rewrite_and_commit(one, round % NUM_CTX);
      for (int index = 0; index < 4; index++) want(round % 2, line, STEP_BOX, 1'b0, round % NUM_CTX);
      wait_idle();
    end
  endtask

  // An error on a fill faults every waiter and installs nothing
  task automatic test_slverr();
    $display("slverr: eight waiters on a line whose read fails");
    for (int round = 0; round < 8; round++) begin
      line_ptr_t line;
      longint faults_before;
      line = make_line(round % 2, 30 + round, 600);
      inject_error[line].push_back((round % 4 < 2) ? AXI_SLVERR : AXI_DECERR);
      faults_before = faults;
      for (int index = 0; index < 8; index++) want(round % 2, line, random_kind());
      wait_idle();
      if (faults - faults_before != 8) begin
        fail($sformatf("%0d faults for 8 waiters", faults - faults_before));
      end
      want(round % 2, line);
      wait_idle();
      if (fetch_count(line) != 2) fail("line with a failed read was installed");
    end
    if (fault_count[AXI_SLVERR] != 32 || fault_count[AXI_DECERR] != 32) begin
      fail($sformatf("%0d SLVERR and %0d DECERR faults, expected 32 of each",
                     fault_count[AXI_SLVERR], fault_count[AXI_DECERR]));
    end
  endtask

  // A lookup of a line in every cycle across the completion of its failed read
  task automatic test_fault_window();
    $display("fault_window: a lookup of a failing line in every cycle across the fault");
    for (int round = 0; round < 8; round++) begin
      line_ptr_t line;
      int bank;
      bank = round % 2;
      line = make_line(bank, 12 + round, 650);
      inject_error[line].push_back(round[0] ? AXI_DECERR : AXI_SLVERR);
      latency_min = 60 + 15 * round;
      latency_max = latency_min;
      for (int index = 0; index < 200; index++) want(bank, line, random_kind());
      wait_idle();
      if (fetch_count(line) != 2) begin
        fail($sformatf(
             "line %h fetched %0d times, expected the failed read and one more",
             line,
             fetch_count(
                 line
             )
             ));
      end
    end
  endtask

  // Both banks deliver resident box lines in the same cycles to a tester that does not pop, until
  // the box queue and the tester hold all 16 credits
  task automatic test_box_pair();
    line_ptr_t lines[NUM_BANKS][$];
    longint pairs;
    int peak_queue;
    int bound_cycles;
    longint answered_start;
    int held;
    $display("box_pair: eight resident box lines in each bank");
    for (int index = 0; index < 8; index++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        lines[bank].push_back(make_line(bank, 20 + index, 700));
        want(bank, lines[bank][index]);
      end
    end
    wait_idle();

    // Start bank 0 one lookup ahead, so that both banks offer a box step with one credit left
    $display("box_pair: one box lookup in bank 0, then twelve in each bank, box tester stopped");
    pop_percent[0] = 0;
    answered_start = answered;
    pairs = 0;
    peak_queue = 0;
    bound_cycles = 0;
    want(0, lines[0][7]);
    repeat (2) @(posedge clk);
    for (int round = 0; round < 12; round++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) want(bank, lines[bank][round%8]);
    end
    repeat (120) begin
      @(negedge clk);
      if (u_dut.to_box == 2'b11) pairs++;
      if (int'(u_dut.box_count) > peak_queue) peak_queue = int'(u_dut.box_count);
      held = int'(u_dut.box_count) + int'(box_in.valid) + queue_count[0];
      if (held > QUEUE_DEPTH) fail($sformatf("box queue and tester hold %0d entries", held));
      if (held == QUEUE_DEPTH && u_dut.box_count != '0 &&
          u_dut.credits[bhr_ncache_pkg::TESTER_BOX] == '0) begin
        bound_cycles++;
      end
    end
    $display("box_pair: %0d cycles with two box hits, box queue peak %0d, %0d cycles at the bound",
             pairs, peak_queue, bound_cycles);
    if (pairs != 7) fail($sformatf("%0d cycles with box hits from both banks, expected 7", pairs));
    if (bound_cycles == 0) fail("the box queue never held entries while every credit was taken");
    if (queue_count[0] != QUEUE_DEPTH) begin
      fail($sformatf("stopped box tester holds %0d entries, not %0d", queue_count[0],
                     QUEUE_DEPTH));
    end
    if (answered - answered_start != QUEUE_DEPTH) begin
      fail($sformatf("%0d lines delivered to the stopped box tester", answered - answered_start));
    end

    $display("box_pair: box tester restarted");
    pop_percent[0] = 100;
    wait_idle();
  endtask

  // Tree pseudo-LRU order of one set: four installs, a hit on the first line, then a fifth line
  task automatic test_plru();
    line_ptr_t lines[5];
    longint fetched;
    $display("plru: lines A to D fill a set one at a time, A hits, E takes a way");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int index = 0; index < 5; index++) lines[index] = make_line(bank, 33, 800 + index);
      for (int index = 0; index < 4; index++) begin
        want(bank, lines[index]);
        wait_idle();
      end
      want(bank, lines[0]);
      wait_idle();
      want(bank, lines[4]);
      wait_idle();

      // A to D took ways 0 to 3. A's hit points the root at ways 2 and 3, and D's install left
      // their node at way 2, so E replaces C, where round robin would replace A.
      fetched = total_fetches();
      want(bank, lines[0]);
      want(bank, lines[1]);
      want(bank, lines[3]);
      want(bank, lines[4]);
      wait_idle();
      if (total_fetches() != fetched) begin
        fail($sformatf("bank %0d: pseudo-LRU evicted A, B, D or E", bank));
      end
      want(bank, lines[2]);
      wait_idle();
      if (fetch_count(lines[2]) != 2) fail($sformatf("bank %0d: C was not the line evicted", bank));
    end
  endtask

  // More lines missing at once than there are MSHRs, each line twice
  task automatic test_hold();
    line_ptr_t lines[$];
    $display("hold: 80 lines missing at once through 32 MSHRs, each looked up twice");
    latency_min = 150;
    latency_max = 200;
    for (int index = 0; index < 40; index++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) lines.push_back(make_line(bank, index, 660));
    end
    for (int round = 0; round < 2; round++) begin
      foreach (lines[index]) want(int'(lines[index][0]), lines[index], random_kind());
    end
    wait_idle();
    foreach (lines[index]) begin
      if (fetch_count(lines[index]) != 1) begin
        fail($sformatf("line %h fetched %0d times", lines[index], fetch_count(lines[index])));
      end
    end
  endtask

  // A read opened before a commit installs into the way that a later read of the line filled
  task automatic test_reuse_blocked();
    $display("reuse_blocked: an older read installs over a newer one after a commit");
    for (int round = 0; round < 4; round++) begin
      line_ptr_t line;
      int first;
      int second;
      line   = make_line(round % 2, 9 + round, 670);
      first  = round;
      second = (round + 1) % NUM_CTX;
      want(round % 2, line, STEP_BOX, 1'b0, first);
      wait_idle();
      do_commit(NUM_CTX'(1) << first);
      latency_min = 200;
      latency_max = 200;
      want(round % 2, line, STEP_BOX, 1'b0, first);
      repeat (30) @(posedge clk);
      do_commit(NUM_CTX'(1) << second);
      latency_min = 60;
      latency_max = 60;
      want(round % 2, line, STEP_BOX, 1'b0, second);
      wait_idle();
      if (fetch_count(line) != 3) begin
        fail($sformatf("line %h fetched %0d times, expected 3", line, fetch_count(line)));
      end
      // The older read leaves the line invalid for the context committed after it opened
      want(round % 2, line, STEP_BOX, 1'b0, second);
      wait_idle();
      if (fetch_count(line) != 4) begin
        fail($sformatf("line %h fetched %0d times, expected a fourth read for context %0d", line,
                       fetch_count(line), second));
      end
      want(round % 2, line, STEP_BOX, 1'b0, second);
      want(round % 2, line, STEP_BOX, 1'b0, first);
      wait_idle();
      if (fetch_count(line) != 4) fail($sformatf("line %h missed after its fresh install", line));
    end
  endtask

  // Lines of one context survive the commits of the others
  task automatic test_ctx_lines();
    line_ptr_t lines[$];
    line_ptr_t late [$];
    $display("ctx_lines: 32 lines read by all four contexts are fetched once");
    for (int index = 0; index < 32; index++) lines.push_back(make_line(index % 2, index, 710));
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      foreach (lines[index]) want(int'(lines[index][0]), lines[index], random_kind(), 1'b0, ctx);
    end
    wait_idle();
    foreach (lines[index]) begin
      if (fetch_count(lines[index]) != 1) begin
        fail($sformatf("line %h fetched %0d times by four contexts", lines[index],
                       fetch_count(lines[index])));
      end
    end
    $display("ctx_lines: a commit of context 0 leaves the lines of contexts 1 to 3");
    do_commit(4'b0001);
    for (int ctx = 1; ctx < NUM_CTX; ctx++) begin
      foreach (lines[index]) want(int'(lines[index][0]), lines[index], random_kind(), 1'b0, ctx);
    end
    wait_idle();
    foreach (lines[index]) begin
      if (fetch_count(lines[index]) != 1) begin
        fail($sformatf("line %h fetched again by a context that did not commit", lines[index]));
      end
    end
    foreach (lines[index]) want(int'(lines[index][0]), lines[index], random_kind(), 1'b0, 0);
    wait_idle();
    foreach (lines[index]) begin
      if (fetch_count(lines[index]) != 2) begin
        fail($sformatf("line %h fetched %0d times, expected a second read for context 0",
                       lines[index], fetch_count(lines[index])));
      end
    end
    $display("ctx_lines: a commit while reads are open, merges before and after it");
    latency_min = 200;
    latency_max = 200;
    for (int index = 0; index < 16; index++) begin
      late.push_back(make_line(index % 2, 40 + index, 720));
      want(index % 2, late[index], STEP_BOX, 1'b0, 0);
      want(index % 2, late[index], STEP_TRI, 1'b0, 1);
    end
    repeat (60) @(posedge clk);
    do_commit(4'b0001);
    repeat (20) @(posedge clk);
    foreach (late[index]) begin
      want(int'(late[index][0]), late[index], STEP_BOX, 1'b0, 1);
      want(int'(late[index][0]), late[index], STEP_TRI, 1'b0, 0);
    end
    wait_idle();
    foreach (late[index]) begin
      if (fetch_count(late[index]) != 2) begin
        fail($sformatf("line %h fetched %0d times, expected once for each side of the commit",
                       late[index], fetch_count(late[index])));
      end
    end
    latency_min = 60;
    latency_max = 200;
    foreach (late[index]) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) want(int'(late[index][0]), late[index], STEP_BOX,
                                                   1'b0, ctx);
    end
    wait_idle();
    foreach (late[index]) begin
      if (fetch_count(late[index]) != 2) fail($sformatf("line %h missed after both reads", late[index]));
    end
    $display("ctx_lines: memory of context 2 rewritten and committed while context 3 reads its lines");
    for (int round = 0; round < 8; round++) begin
      line_ptr_t own[$];
      for (int index = 0; index < 8; index++) begin
        own.push_back(make_line(index % 2, 8 * (round % 4) + index, 730 + round));
        want(index % 2, own[index], random_kind(), 1'b0, 2);
        want(index % 2, lines[index], random_kind(), 1'b0, 3);
      end
      wait_idle();
      foreach (own[index]) version[own[index]] = version_of(own[index]) + 1;
      for (int index = 0; index < 24; index++) begin
        want(index % 2, lines[index], random_kind(), 1'b0, 3);
        if (index == 4) do_commit(4'b0100);
        if (index > 8) want(index % 2, own[index % 8], random_kind(), 1'b0, 2);
      end
      wait_idle();
    end
  endtask

  // Reset in the middle of traffic, then a lookup in the first cycle after it
  task automatic reset_in_traffic();
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    bursts.delete();
    id_busy = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) wants[bank].delete();
    free_slots.delete();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slots[slot].busy = 1'b0;
      free_slots.push_back(slot);
    end
    outstanding = 0;
    want(0, make_line(0, 1, 4000), STEP_TRI);
    want(1, make_line(1, 1, 4000), STEP_BOX);
    repeat (2) @(posedge clk);
    reset_ending <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    reset_ending <= 1'b0;
    first_after_reset = 1'b1;
  endtask

  task automatic test_reset();
    $display("reset: three resets in random traffic, each followed by a lookup in its first cycle");
    for (int round = 0; round < 3; round++) begin
      for (int index = 0; index < 400; index++) begin
        int bank;
        bank = $urandom_range(1);
        want(bank, make_line(bank, $urandom_range(7), $urandom_range(7)), random_kind());
      end
      repeat (150 + $urandom_range(200)) @(posedge clk);
      reset_in_traffic();
      wait_idle();
    end
    for (int index = 0; index < 200; index++) begin
      want(index % 2, make_line(index % 2, index % 8, index % 5), random_kind());
    end
    wait_idle();
  endtask

  // Mixed random traffic with errors, commits, resets and a contended set. Each context has lines
  // of its own, which it rewrites and commits under traffic, and all of them read a few shared
  // lines that are never rewritten.
  function automatic line_ptr_t random_line(int bank, int ctx);
    int set;
    set = ($urandom_range(3) == 0) ? 0 : $urandom_range(15);
    if ($urandom_range(4) == 0) return make_line(bank, set, 100 + $urandom_range(1));
    return make_line(bank, set, NUM_CTX * $urandom_range(set == 0 ? 2 : 1) + ctx);
  endfunction

  task automatic test_random(int count);
    $display("random: %0d lookups over a small line pool with errors, commits and resets", count);
    error_permille = 10;
    for (int tester = 0; tester < NUM_TESTERS; tester++)
      pop_percent[tester] = 10 + $urandom_range(90);
    for (int index = 0; index < count; index++) begin
      int bank;
      int ctx;
      bank = $urandom_range(1);
      ctx  = $urandom_range(NUM_CTX - 1);
      want(bank, random_line(bank, ctx), random_kind(), 1'($urandom_range(1)), ctx);
      if ($urandom_range(299) == 0) begin
        int target;
        target = $urandom_range(NUM_CTX - 1);
        if ($urandom_range(1) == 0) begin
          for (int line_bank = 0; line_bank < NUM_BANKS; line_bank++) begin
            for (int set = 0; set < 16; set++) begin
              for (int step = 0; step < 3; step++) begin
                line_ptr_t line;
                line = make_line(line_bank, set, NUM_CTX * step + target);
                version[line] = version_of(line) + 1;
              end
            end
          end
        end
        do_commit(NUM_CTX'(1) << target);
      end
      if ($urandom_range(3999) == 0) begin
        $display("random: reset at lookup %0d", index);
        reset_in_traffic();
      end
      if (index % 2000 == 1999) begin
        for (int tester = 0; tester < NUM_TESTERS; tester++)
        pop_percent[tester] = 10 + $urandom_range(90);
        ar_ready_percent = 30 + $urandom_range(70);
      end
      while (wants[bank].size() > 64) @(posedge clk);
    end
    wait_idle(200000);
    error_permille = 0;
  endtask

  // Every lookup a new line, with a fixed 100-cycle memory
  task automatic test_perf();
    longint start_cycle;
    longint start_bursts;
    longint start_occupancy;
    longint start_occupancy_cycles;
    longint cycles;
    real bytes_per_cycle;
    real occupancy;
    real rate;
    $display("perf: every lookup misses, 100-cycle memory, testers always pop");
    latency_min = 100;
    latency_max = 100;
    ar_ready_percent = 100;
    for (int index = 0; index < 6000; index++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        want(bank, make_line(bank, index % 64, 2000 + index), (index % 2) ? STEP_TRI : STEP_BOX);
      end
    end
    repeat (1000) @(posedge clk);
    start_cycle = cycle;
    start_bursts = bursts_done;
    start_occupancy = occupancy_sum;
    start_occupancy_cycles = occupancy_cycles;
    repeat (4000) @(posedge clk);
    cycles = cycle - start_cycle;
    bytes_per_cycle = real'(bursts_done - start_bursts) * LINE_BYTES / real'(cycles);
    occupancy = real'(occupancy_sum - start_occupancy) /
        real'(occupancy_cycles - start_occupancy_cycles);
    $display("perf: read bytes per cycle %0.2f of 16, MSHR occupancy %0.1f of 32 over %0d cycles",
             bytes_per_cycle, occupancy, cycles);
    // The port carries 16 bytes a cycle; a burst cut at either end of the window is allowed for
    if (bytes_per_cycle < 15.9) fail("misses do not keep the read port busy");
    wait_idle(100000);
    $display("perf: resident lines, a box lookup in one bank and a leaf lookup in the other");
    for (int round = 0; round < 2; round++) begin
      for (int index = 0; index < 4000; index++) begin
        want(index % 2, make_line(index % 2, (index / 2) % 64, 3000 + (index / 128) % 2),
             ((index / 2) % 2 == index % 2) ? STEP_BOX : STEP_TRI);
      end
      start_cycle  = answered;
      start_bursts = cycle;
      wait_idle(100000);
    end
    rate = real'(answered - start_cycle) / real'(cycle - start_bursts - 8);
    $display("perf: %0.2f lookups per cycle answered, 2 expected", rate);
    if (rate < 1.95) fail("hits do not sustain one lookup per bank per cycle");
    $display("perf: one new line in sixteen lookups, box lookups in one bank and leaf lookups in the other");
    for (int index = 0; index < 12000; index++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (index % 16 == 15) begin
          want(bank, make_line(bank, (index / 16) % 64, 5000 + index), bank ? STEP_TRI : STEP_BOX);
        end else begin
          want(bank, make_line(bank, index % 64, 3000), bank ? STEP_TRI : STEP_BOX);
        end
      end
    end
    repeat (2000) @(posedge clk);
    u_dut.u_ncache_stats.clear();
    repeat (6000) @(posedge clk);
    u_dut.u_ncache_stats.report("perf");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      real used;
      used = real'(u_dut.u_ncache_stats.lookups[bank] + u_dut.u_ncache_stats.replays[bank] +
                   u_dut.u_ncache_stats.installs[bank]) / real'(u_dut.u_ncache_stats.cycles);
      $display("perf: bank %0d issues in %0.3f of cycles, %0.3f of them installs", bank, used,
               real'(u_dut.u_ncache_stats.installs[bank]) / real'(u_dut.u_ncache_stats.cycles));
      if (used < 0.99) fail($sformatf("bank %0d left issue cycles empty while lookups waited", bank));
    end
    wait_idle(100000);
  endtask


  // Merges in the last cycles before a fill completes. Each lookup is placed by the cycle in which
  // it is taken, from a calibration of the time from a lookup to its read's last beat, its search
  // and its install. The distance of a merge is measured from its search edge, so the placement
  // only has to come close, and each case must be met at least once.

  int     probe_tag = 0;
  longint to_last_beat [NUM_BANKS] [int];
  longint to_search_edge[NUM_BANKS];
  longint to_install_edge[NUM_BANKS];
  int     outcomes     [string];

  function automatic line_ptr_t fresh_line(int bank);
    probe_tag++;
    return make_line(bank, probe_tag % 64, 6000 + probe_tag);
  endfunction

  function automatic int find_read(line_ptr_t line, int from);
    for (int index = from; index < reads.size(); index++) begin
      if (reads[index].line == line) return index;
    end
    return -1;
  endfunction

  task automatic probe_start();
    probe_on = 1'b1;
    beat_round_robin = 1'b1;
    ar_ready_percent = 100;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      stat_lookups[bank]  = longint'(u_dut.u_ncache_stats.lookups[bank]);
      stat_hits[bank]     = longint'(u_dut.u_ncache_stats.hits[bank]);
      stat_replays[bank]  = longint'(u_dut.u_ncache_stats.replays[bank]);
      stat_installs[bank] = longint'(u_dut.u_ncache_stats.installs[bank]);
    end
    repeat (4) @(posedge clk);
  endtask

  // Wait for the falling edge before the one at which a lookup pushed now is taken
  task automatic at_edge(longint target_edge);
    @(negedge clk);
    while (cycle < target_edge - 1) @(negedge clk);
  endtask

  task automatic push_lookups(int bank, line_ptr_t line, int count, logic any_kind);
    for (int index = 0; index < count; index++) want(bank, line, any_kind ? random_kind() : STEP_BOX);
  endtask

  // Time from a lookup to its read's last beat, to its search and from the last beat to the install
  task automatic calibrate(int bank, int latency);
    line_ptr_t line;
    int first;
    int read;
    longint start;
    line = fresh_line(bank);
    latency_min = latency;
    latency_max = latency;
    first = probes.size();
    start = cycle + 4;
    at_edge(start);
    want(bank, line);
    wait_idle();
    read = find_read(line, 0);
    if (read < 0 || probes.size() != first + 1 || probes[first].search < 0) begin
      fail($sformatf("bank %0d: calibration lookup not seen", bank));
      return;
    end
    if (probes[first].taken != start) fail($sformatf("bank %0d: calibration lookup taken late", bank));
    to_last_beat[bank][latency] = reads[read].last_edge - probes[first].taken;
    to_search_edge[bank] = probes[first].search - probes[first].taken;
    to_install_edge[bank] = reads[read].install_edge - reads[read].last_edge;
    want(bank, line);
    wait_idle();
    $display("calibrate: bank %0d, latency %0d: a miss searches %0d cycles after it is taken, %s",
             bank, latency, to_search_edge[bank],
             $sformatf("its last beat comes after %0d and its install %0d cycles later,",
                       to_last_beat[bank][latency], to_install_edge[bank]));
    $display("calibrate: bank %0d, latency %0d: a hit searches %0d and answers %0d cycles after it is taken",
             bank, latency, probes[first+1].search - probes[first+1].taken,
             probes[first+1].answer_edge - probes[first+1].taken);
  endtask

  // Every probe of a round answered exactly once, after its search
  function automatic logic answered_once(int first, string label);
    logic good;
    good = 1'b1;
    for (int index = first; index < probes.size(); index++) begin
      if (probes[index].answers != 1 || probes[index].search < 0) begin
        fail($sformatf("%s: lookup in slot %0d taken at %0d answered %0d times, search edge %0d", label,
                       probes[index].slot, probes[index].taken, probes[index].answers,
                       probes[index].search));
        good = 1'b0;
      end
      if (index > first && probes[index].search <= probes[index-1].search) begin
        fail($sformatf("%s: lookups of one bank searched out of order", label));
        good = 1'b0;
      end
    end
    return good;
  endfunction

  // A failing read with merges up to its last beat. The round takes early lookups back to back from
  // the first, then late ones back to back up to the last merge, which is placed target cycles before
  // the last beat. A late count of -1 fills every cycle between the first lookup and the last merge.
  task automatic fault_round(string name, int bank, int early, int late, int target, axi_resp_e resp,
                             int beat, int latency);
    line_ptr_t line;
    int first;
    int reads_before;
    int read;
    int last;
    int data_answers;
    longint start;
    longint last_edge;
    longint last_taken;
    longint distance;
    longint first_fault;
    longint previous_fault;
    logic merged;
    logic data_seen;
    string label;
    line = fresh_line(bank);
    latency_min = latency;
    latency_max = latency;
    inject_error[line].push_back(resp);
    error_beat_pick = beat;
    first = probes.size();
    reads_before = reads.size();
    start = cycle + 4;
    last_taken = start + to_last_beat[bank][latency] - to_search_edge[bank] - target;
    if (late < 0) late = int'(last_taken - start) - early + 1;
    at_edge(start);
    push_lookups(bank, line, early, 1'b1);
    at_edge(last_taken - late + 1);
    push_lookups(bank, line, late, 1'b1);
    wait_idle();
    error_beat_pick = -1;

    label = $sformatf("%s bank %0d, %0d+%0d lookups, %s", name, bank, early, late, resp.name());
    read = find_read(line, reads_before);
    if (read < 0 || !answered_once(first, label)) begin
      fail($sformatf("%s: round not measured", label));
      return;
    end
    last_edge = reads[read].last_edge;
    if (reads[read].resp != resp) fail($sformatf("%s: read returned %s", label, reads[read].resp.name()));

    // Faults carry the response as received, every lookup that searched before the last beat
    // faults, no lookup taken after it does, and the walk goes in merge order, one a cycle
    data_seen = 1'b0;
    data_answers = 0;
    first_fault = -1;
    previous_fault = -1;
    for (int index = first; index < probes.size(); index++) begin
      if (probes[index].faulted) begin
        if (probes[index].resp != reads[read].resp) begin
          fail($sformatf("%s: fault with %s for a read that returned %s", label,
                         probes[index].resp.name(), reads[read].resp.name()));
        end
        if (data_seen) fail($sformatf("%s: a fault follows a lookup that read the line again", label));
        if (probes[index].taken > last_edge) begin
          fail($sformatf("%s: lookup taken at %0d faulted by a read that ended at %0d", label,
                         probes[index].taken, last_edge));
        end
        if (previous_fault >= 0 && probes[index].answer_edge != previous_fault + 1) begin
          fail($sformatf("%s: faults at %0d and %0d, not in merge order in consecutive cycles", label,
                         previous_fault, probes[index].answer_edge));
        end
        if (first_fault < 0) first_fault = probes[index].answer_edge;
        previous_fault = probes[index].answer_edge;
      end else begin
        data_seen = 1'b1;
        data_answers++;
        if (probes[index].search < last_edge) begin
          fail($sformatf("%s: lookup searched at %0d, before the last beat at %0d, was not faulted",
                         label, probes[index].search, last_edge));
        end
      end
    end
    if (fetch_count(line) != 1 + int'(data_answers != 0)) begin
      fail($sformatf("%s: line read %0d times, %0d lookups answered with data", label,
                     fetch_count(line), data_answers));
    end

    last = probes.size() - 1;
    merged = probes[last].faulted;
    distance = last_edge - probes[last].search;
    outcomes[$sformatf("%s %s distance %0d", name, merged ? "merged" : "read again", distance)]++;
    if (merged) covered[$sformatf("%s bank %0d early %0d distance %0d", name, bank, early, distance)]++;
    $display("%s: last lookup searched %0d cycles before the last beat (placed for %0d), %s%s", label,
             distance, target, merged ? "faulted" : "read the line again",
             merged ? $sformatf(", first fault %0d cycles after that search", first_fault -
                                probes[last].search) : "");
  endtask

  // An OKAY read with merges up to its install, whose search splices the waiting list into the
  // replay list. With a gap, a second line of the bank is read first, gap cycles ahead, so that its
  // six waiters are spliced just before and can still be on the replay list. Round robin beats put
  // the first line's last beat 4 - gap cycles later than alone.
  task automatic splice_round(string name, int bank, int early, int late, int target, int latency,
                              int gap);
    localparam int OTHER_WAITERS = 6;
    line_ptr_t line;
    line_ptr_t other;
    int first;
    int reads_before;
    int replays_before;
    int read;
    int other_read;
    int last;
    int replays_ahead;
    longint start;
    longint install;
    longint last_taken;
    longint distance;
    longint previous_answer;
    longint last_other_answer;
    longint first_answer;
    logic merged;
    logic queued;
    string label;
    line  = fresh_line(bank);
    other = fresh_line(bank);
    latency_min = latency;
    latency_max = latency;
    first = probes.size();
    reads_before = reads.size();
    replays_before = replay_edges[bank].size();
    start = cycle + 4 + gap;
    install = start + to_last_beat[bank][latency] + to_install_edge[bank];
    if (gap > 0 && gap < 4) install += 4 - gap;
    last_taken = install - target - to_search_edge[bank];
    if (late < 0) late = int'(last_taken - start) - early + 1;
    if (gap > 0) begin
      at_edge(start - gap);
      want(bank, other);
    end
    at_edge(start);
    push_lookups(bank, line, early, 1'b0);
    if (gap > 0) push_lookups(bank, other, OTHER_WAITERS - 1, 1'b0);
    at_edge(last_taken - late + 1);
    push_lookups(bank, line, late, 1'b0);
    wait_idle();

    label = $sformatf("%s bank %0d, %0d+%0d lookups, %s", name, bank, early, late,
                      gap > 0 ? $sformatf("another line %0d cycles ahead", gap) : "alone");
    read = find_read(line, reads_before);
    other_read = find_read(other, reads_before);
    if (read < 0 || (gap > 0 && other_read < 0) || !answered_once(first, label)) begin
      fail($sformatf("%s: round not measured", label));
      return;
    end
    install = reads[read].install_edge;
    if (fetch_count(line) != 1 || (gap > 0 && fetch_count(other) != 1)) begin
      fail($sformatf("%s: lines read %0d and %0d times", label, fetch_count(line),
                     fetch_count(other)));
    end

    // Waiters answer once each in merge order, a list spliced earlier answers first, and a lookup
    // that searches after the install hits
    previous_answer = -1;
    last_other_answer = -1;
    first_answer = -1;
    for (int index = first; index < probes.size(); index++) begin
      if (probes[index].faulted) fail($sformatf("%s: fault on an OKAY read", label));
      if (probes[index].line == other) begin
        if (probes[index].answer_edge <= last_other_answer) begin
          fail($sformatf("%s: waiters of the other line answered out of merge order", label));
        end
        last_other_answer = probes[index].answer_edge;
      end else if (probes[index].search < install) begin
        if (probes[index].answer_edge <= previous_answer) begin
          fail($sformatf("%s: waiters answered out of merge order", label));
        end
        if (first_answer < 0) first_answer = probes[index].answer_edge;
        previous_answer = probes[index].answer_edge;
      end else if (!probes[index].hit) begin
        fail($sformatf("%s: lookup searched after the install at %0d missed", label, install));
      end
    end
    if (gap > 0 && reads[other_read].install_edge < install && last_other_answer >= first_answer) begin
      fail($sformatf("%s: a waiter answered ahead of the list spliced before it", label));
    end

    // The replay list held waiters of the other line at the splice when fewer than all of them had
    // searched two cycles after it, because a replay searches two cycles after its issue
    replays_ahead = 0;
    for (int index = replays_before; index < replay_edges[bank].size(); index++) begin
      if (replay_edges[bank][index] <= install + 2) replays_ahead++;
    end
    queued = gap > 0 && reads[other_read].install_edge < install && replays_ahead < OTHER_WAITERS;
    if (gap > 0 && reads[other_read].install_edge > install) queued = 1'b0;

    last = probes.size() - 1;
    merged = probes[last].search < install;
    distance = install - probes[last].search;
    outcomes[$sformatf("%s %s replay list %s distance %0d", name, queued ? "queued" : "empty",
                       merged ? "merged" : "hit", distance)]++;
    if (merged) begin
      covered[$sformatf("%s bank %0d %s distance %0d", name, bank, queued ? "queued" : "empty",
                        distance)]++;
    end
    $display("%s: last lookup searched %0d cycles before the install (placed for %0d) and %0d %s",
             label, distance, target, reads[read].last_edge - probes[last].search,
             $sformatf("before the last beat, %s, replay list %s", merged ? "merged" : "hit",
                       queued ? $sformatf("held %0d of %0d waiters", OTHER_WAITERS - replays_ahead,
                                          OTHER_WAITERS) : "empty"));
  endtask

  // Fail the run for a case that no round met
  task automatic require(string key);
    if (!covered.exists(key)) fail($sformatf("cover: %s never met", key));
    else $display("cover: %s met %0d times", key, covered[key]);
  endtask

  task automatic show_outcomes();
    foreach (outcomes[key]) $display("outcome: %s in %0d rounds", key, outcomes[key]);
  endtask

  // Merges into a failing read from one, two and eight waiters up to its last beat
  task automatic test_fault_merge();
    int early_counts[3] = '{1, 2, 8};
    $display("fault_merge: lookups from 5 cycles after to 3 cycles before a failing read's last beat");
    probe_start();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      calibrate(bank, 60);
      calibrate(bank, 131);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      foreach (early_counts[count]) begin
        for (int target = -5; target <= 3; target++) begin
          for (int round = 0; round < 2; round++) begin
            fault_round("fault_merge", bank, early_counts[count], 1, target,
                        (round == (target & 1)) ? AXI_SLVERR : AXI_DECERR, round ? -1 : 3,
                        round ? 131 : 60);
          end
        end
      end
    end
    show_outcomes();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      foreach (early_counts[count]) begin
        for (int distance = 0; distance <= 2; distance++) begin
          require($sformatf("fault_merge bank %0d early %0d distance %0d", bank, early_counts[count],
                            distance));
        end
      end
    end
  endtask

  // Merges one to four cycles before the install, onto an empty replay list and behind another list
  task automatic test_splice_merge();
    int early_counts[2] = '{1, 4};
    $display("splice_merge: a merge 1 to 4 cycles before the install splices its list");
    probe_start();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      calibrate(bank, 60);
      calibrate(bank, 131);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int gap = 0; gap <= 3; gap++) begin
        foreach (early_counts[count]) begin
          for (int target = 1; target <= 4; target++) begin
            for (int round = 0; round < 2; round++) begin
              splice_round("splice_merge", bank, early_counts[count], 1, target, round ? 131 : 60, gap);
            end
          end
        end
      end
    end
    show_outcomes();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int distance = 1; distance <= 3; distance++) begin
        require($sformatf("splice_merge bank %0d empty distance %0d", bank, distance));
        require($sformatf("splice_merge bank %0d queued distance %0d", bank, distance));
      end
    end
  endtask

  // A merge in every cycle for 17, 24 or all cycles up to the completion, failing or not
  task automatic test_merge_run();
    int runs[3] = '{17, 24, -1};
    $display("merge_run: a merge in every cycle up to the completion of the read");
    probe_start();
    for (int bank = 0; bank < NUM_BANKS; bank++) calibrate(bank, 60);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      foreach (runs[run]) begin
        for (int target = -1; target <= 3; target++) begin
          fault_round("merge_run", bank, 1, runs[run], target,
                      (run == (target & 1)) ? AXI_SLVERR : AXI_DECERR, (run == 1) ? -1 : 3, 60);
        end
        for (int target = 1; target <= 4; target++) begin
          splice_round("merge_run", bank, 1, runs[run], target, 60, 0);
        end
      end
    end
    show_outcomes();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int distance = 0; distance <= 2; distance++) begin
        require($sformatf("merge_run bank %0d early 1 distance %0d", bank, distance));
      end
      for (int distance = 1; distance <= 3; distance++) begin
        require($sformatf("merge_run bank %0d empty distance %0d", bank, distance));
      end
    end
  endtask
  // Sequence

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    $display("bhr_ncache_tb: test %s", test_name);
    errors = 0;
    outstanding = 0;
    answered = 0;
    faults = 0;
    hit_pulses = 0;
    miss_pulses = 0;
    occupancy_sum = 0;
    occupancy_cycles = 0;
    bursts_done = 0;
    beats_sent = 0;
    latency_min = 60;
    latency_max = 200;
    ar_ready_percent = 70;
    error_permille = 0;
    error_beat_pick = -1;
    beat_round_robin = 1'b0;
    last_beat_id = 0;
    foreach (probe_of_slot[slot]) probe_of_slot[slot] = -1;
    foreach (read_of_id[id]) read_of_id[id] = -1;
    for (int tester = 0; tester < NUM_TESTERS; tester++) pop_percent[tester] = 100;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slots[slot].busy = 1'b0;
      free_slots.push_back(slot);
    end
    commit = '0;
    rst_n  = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "basic": test_basic();
      "same_line": test_same_line();
      "install_window": test_install_window();
      "fill_hit_set": test_fill_hit_set();
      "siblings": test_siblings();
      "tri_pick": test_tri_pick();
      "commit": test_commit();
      "slverr": test_slverr();
      "fault_window": test_fault_window();
      "hold": test_hold();
      "box_pair": test_box_pair();
      "plru": test_plru();
      "reuse_blocked": test_reuse_blocked();
      "ctx_lines": test_ctx_lines();
      "reset": test_reset();
      "random": test_random(20000);
      "perf": test_perf();
      "fault_merge": test_fault_merge();
      "splice_merge": test_splice_merge();
      "merge_run": test_merge_run();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (outstanding != 0) fail($sformatf("%0d lookups never answered", outstanding));
    foreach (fault_count[resp]) $display("bhr_ncache_tb: %0d faults with %s", fault_count[resp], resp.name());
    u_dut.u_ncache_stats.report("bhr_ncache_tb");
    $display(
        "bhr_ncache_tb: %0d answers, %0d faults, %0d line reads, %0d hits and %0d misses counted",
        answered, faults, total_fetches(), hit_pulses, miss_pulses);
    $display("bhr_ncache_tb: %0d cycles with a waiting step and a lookup asking for one tester",
             waiting_first);
    $display("bhr_ncache_tb: instance answers of %0d static records, %0d lines 0 and %0d lines 1",
             inst_lines[0], inst_lines[1], inst_lines[2]);
    if (test_name == "random" && (inst_lines[1] == 0 || inst_lines[2] == 0)) begin
      fail("no motion record line reached the instance transformer");
    end
    $display("bhr_ncache_tb: triangle answers by pick %0d %0d %0d %0d FP32, %0d %0d %0d %0d %s",
             tri_picks[0], tri_picks[1], tri_picks[2], tri_picks[3], tri_picks[4], tri_picks[5],
             tri_picks[6], tri_picks[7], "quantized");
    if ((test_name == "random" || test_name == "tri_pick") && !every_pick_seen()) begin
      fail("a triangle pick never reached the triangle tester");
    end
    if (errors == 0) begin
      $display("bhr_ncache_tb: PASS");
    end else begin
      $error("bhr_ncache_tb: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
