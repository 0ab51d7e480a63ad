// Full-build performance tests

  localparam int PERF_AGE_LIMIT = 65535;
  localparam logic [20:0] PERF_HASH_MASK = 21'h01_f000;
  localparam int PERF_GRID_BITS = 2;
  localparam int PERF_THRESHOLD = 16;
  localparam bit PERF_HIT_BOUNDS = 1'b0;
  localparam int PERF_RELEASE_PORTS = 3;
  localparam int PERF_REASONS = 7;
  localparam int PERF_SORT_DRAIN = 4_000_000;
  localparam int PERF_HOT_READS = 20;
  localparam int PERF_REFLUSH_GAP = 2000;
  localparam int PERF_STORE_WINDOW = 1024;
  localparam int PERF_LEVELS = 5;
  localparam int PERF_BLAS_TOP_DEPTH = 1;
  localparam string PERF_LEVEL_NAME[PERF_LEVELS] = '{
      "TLAS nodes and instance records",
      "BLAS levels 0 and 1",
      "BLAS level 2 and below",
      "triangle records",
      "outside the scene's tree"
  };
  localparam string PERF_REASON_NAME[PERF_REASONS] = '{
      "age",
      "abort",
      "threshold",
      "conflict",
      "high watermark",
      "flush",
      "commit"
  };

  // ---------------------------------------------------------------------------
  // Probes, counted while probe_on is high
  // ---------------------------------------------------------------------------

  logic probe_on = 1'b0;
  longint probe_cycles;
  longint probe_reads;
  longint probe_refetch[3];
  longint probe_last_read[addr_t];
  longint probe_read_count[addr_t];
  longint probe_releases[PERF_REASONS];
  longint probe_release_rays[PERF_REASONS];
  longint probe_lookups[2][2];
  longint probe_same_line[2][2];
  line_ptr_t probe_root;

  // Packet of every lookup. A ray starts with its only lookup of the TLAS root line, and packets enter
  // traversal whole and in release order, so the n-th root lookup is the n-th released ray.
  int probe_packet_size[$];
  int probe_packets_started;
  int probe_packet_left;
  int probe_slot_packet[int];
  longint probe_unattributed;
  longint probe_same_packet[2];
  longint probe_same_line_packet[2][2];

  // Bins of the sorted setting in the order of the results, and time from intake to result
  localparam int PERF_RESULT_WINDOW = 256;
  ctx_cfg_t probe_sorted_cfg;
  int probe_bin_of[logic [TAG_W-1:0]];
  longint probe_intake_at[logic [TAG_W-1:0]];
  int probe_result_bins[int];
  int probe_results;
  int probe_last_bin;
  longint probe_same_bin_results;
  longint probe_window_bins;
  longint probe_windows;
  longint probe_latency_sum;

  // Tree level of every line of the scene, and node-line reads by level
  int probe_level_of[addr_t];
  logic probe_qtri_line[addr_t];
  longint probe_level_reads[PERF_LEVELS];

  // Issue stage of each cache bank, and the statistics module's figures at the end of the window
  longint probe_issue[2][7];
  real probe_ready_low[2];
  real probe_hit_rate[2];
  real probe_mshr_busy[2];

  // Box tester and scheduler figures
  longint probe_box_nodes;
  longint probe_box_idle[6];
  longint probe_mshr_full;
  longint probe_box_credit_sum;
  longint probe_box_issued;
  longint probe_box_searches;
  longint probe_box_missed;
  longint probe_queue_sum[4];
  longint probe_box_queue_sum;
  longint probe_box_pairs;

  localparam string PERF_ISSUE_NAME[7] = '{
      "box step issued",
      "leaf step issued",
      "install issued",
      "held miss",
      "box step lost to the other bank",
      "box step without a tester credit",
      "no step offered"
  };
  localparam string PERF_IDLE_NAME[6] = '{
      "no box step queued in the scheduler",
      "box step queued, its bank's lookup port full",
      "box step in a bank, no credit or lost to the other bank",
      "a bank busy with an install or a held miss",
      "box lookups in the cache pipeline or missed",
      "other"
  };

  function automatic void probe_clear();
    probe_cycles  = 0;
    probe_reads   = 0;
    probe_refetch = '{default: 0};
    probe_last_read.delete();
    probe_read_count.delete();
    probe_level_reads = '{default: 0};
    probe_releases = '{default: 0};
    probe_release_rays = '{default: 0};
    probe_lookups = '{default: '{default: 0}};
    probe_same_line = '{default: '{default: 0}};
    probe_packet_size.delete();
    probe_packets_started = 0;
    probe_packet_left = 0;
    probe_slot_packet.delete();
    probe_unattributed = 0;
    probe_same_packet = '{default: 0};
    probe_same_line_packet = '{default: '{default: 0}};
    probe_bin_of.delete();
    probe_intake_at.delete();
    probe_result_bins.delete();
    probe_results = 0;
    probe_last_bin = -1;
    probe_same_bin_results = 0;
    probe_window_bins = 0;
    probe_windows = 0;
    probe_latency_sum = 0;
    probe_issue = '{default: '{default: 0}};
    probe_box_nodes = 0;
    probe_box_idle = '{default: 0};
    probe_mshr_full = 0;
    probe_box_credit_sum = 0;
    probe_box_issued = 0;
    probe_box_searches = 0;
    probe_box_missed = 0;
    probe_queue_sum = '{default: 0};
    probe_box_queue_sum = 0;
    probe_box_pairs = 0;
  endfunction

  // Node-line reads with the time since the previous read of the same line
  always @(posedge clk) begin
    if (probe_on && rst_n && m_axi_arvalid && m_axi_arready && (m_axi_arid < 32)) begin
      addr_t line;
      line = m_axi_araddr >> 6;
      probe_reads++;
      if (probe_last_read.exists(line)) begin
        longint gap;
        gap = cycle - probe_last_read[line];
        if (gap < 1000) probe_refetch[0]++;
        else if (gap < 10000) probe_refetch[1]++;
        else probe_refetch[2]++;
      end
      probe_last_read[line] = cycle;
      probe_level_reads[probe_level_of.exists(line) ? probe_level_of[line] : PERF_LEVELS-1]++;
      if (probe_read_count.exists(line)) probe_read_count[line]++;
      else probe_read_count[line] = 1;
    end
  end

  // Rays at the intake and result ports, by their bin under the sorted setting
  always @(posedge clk) begin
    if (probe_on && rst_n && ray_valid && ray_ready) begin
      ray_t ray;
      ray = ray_t'(ray_data);
      probe_bin_of[ray.tag] = ray_is_valid(ray) ? int'(ray_bin(ray, probe_sorted_cfg, BUILD)) : -1;
      probe_intake_at[ray.tag] = cycle;
    end
    if (probe_on && rst_n && hit_valid && hit_ready) begin
      hit_t hit;
      int bin;
      hit = hit_t'(hit_data);
      bin = probe_bin_of.exists(hit.tag) ? probe_bin_of[hit.tag] : -1;
      if (probe_intake_at.exists(hit.tag)) probe_latency_sum += cycle - probe_intake_at[hit.tag];
      if ((probe_results != 0) && (bin == probe_last_bin)) probe_same_bin_results++;
      probe_last_bin = bin;
      probe_result_bins[bin] = 1;
      probe_results++;

      // Count the bins of every full window of results
      if (probe_results % PERF_RESULT_WINDOW == 0) begin
        probe_window_bins += probe_result_bins.num();
        probe_windows++;
        probe_result_bins.delete();
      end
    end
  end

  // Releases of the bin manager by reason
  if (!NETLIST) begin : g_release_probe
    always @(posedge clk) begin
      if (probe_on && rst_n) begin
        for (int k = 0; k < PERF_RELEASE_PORTS; k++) begin
          if (u_dut.u_bin.release_valid[k]) begin
            int reason;
            reason = int'(u_dut.u_bin.release_reason[k]);
            probe_releases[reason]++;
            probe_release_rays[reason] += longint'(u_dut.u_bin.release_count[k]);

            // Split the list into packets of at most 16 rays, full ones first
            for (int left = int'(u_dut.u_bin.release_count[k]); left > 0; left -= 16) begin
              probe_packet_size.push_back((left > 16) ? 16 : left);
            end
          end
        end
      end
    end
  end

  // The cache's statistics module, which only the full build has; the sort-only build and a netlist
  // elaborate the same names, never called, so that the performance tasks build in both
  if ((BUILD == BUILD_FULL) && !NETLIST) begin : g_stats
    function automatic void stats_clear();
      u_dut.g_traversal.u_ncache.u_ncache_stats.clear();
    endfunction
    function automatic void stats_report(string label);
      u_dut.g_traversal.u_ncache.u_ncache_stats.report(label);
    endfunction
    function automatic real stats_ready_low(int bank);
      return u_dut.g_traversal.u_ncache.u_ncache_stats.ready_low_fraction(bank);
    endfunction
    function automatic real stats_hit_rate(int bank);
      return u_dut.g_traversal.u_ncache.u_ncache_stats.hit_rate(bank);
    endfunction
    function automatic real stats_mshr_busy(int bank);
      return u_dut.g_traversal.u_ncache.u_ncache_stats.mshr_occupancy(bank);
    endfunction
  end else begin : g_stats
    function automatic void stats_clear();
    endfunction
    function automatic void stats_report(string label);
    endfunction
    function automatic real stats_ready_low(int bank);
      return 0.0;
    endfunction
    function automatic real stats_hit_rate(int bank);
      return 0.0;
    endfunction
    function automatic real stats_mshr_busy(int bank);
      return 0.0;
    endfunction
  end

  // Cache, box tester and scheduler probes. Re-point the assignments at the top of this block when
  // those units change. The per-bank cache figures come from the cache's statistics module.
  if ((BUILD == BUILD_FULL) && !NETLIST) begin : g_probe
    logic [1:0] port_valid;
    logic [1:0] port_ready;
    line_ptr_t port_line[2];
    int port_slot[2];
    logic [1:0] search_valid;
    logic [1:0] search_lookup;
    logic [1:0] search_hit;
    logic [1:0] search_box;
    logic [NUM_MSHR-1:0] mshr_busy;
    logic [1:0] candidate_valid;
    logic [1:0] candidate_box;
    logic [1:0] issued;
    logic [1:0] installing;
    logic [1:0] holding;
    logic [1:0] tester_win;
    logic [1:0] credit_left;
    logic [1:0] to_box;
    logic [bhr_ncache_pkg::CREDIT_W-1:0] box_credits;
    logic [bhr_ncache_pkg::BOX_QUEUE_W:0] box_queue_count;
    logic box_pop;
    logic [3:0][8:0] queue_count;
    logic [1:0] out_free;

    assign port_valid = u_dut.g_traversal.u_ncache.port_valid;
    assign port_ready = u_dut.g_traversal.u_ncache.port_ready;
    assign port_line[0] = u_dut.g_traversal.u_ncache.port_data[0].line;
    assign port_line[1] = u_dut.g_traversal.u_ncache.port_data[1].line;
    assign port_slot[0] = int'(u_dut.g_traversal.u_ncache.port_data[0].slot);
    assign port_slot[1] = int'(u_dut.g_traversal.u_ncache.port_data[1].slot);
    assign search_hit = u_dut.g_traversal.u_ncache.search_hit;
    assign mshr_busy = u_dut.g_traversal.u_ncache.u_mshr.busy;
    assign candidate_valid = u_dut.g_traversal.u_ncache.candidate_valid;
    assign issued = u_dut.g_traversal.u_ncache.issue_ok;
    assign installing = u_dut.g_traversal.u_ncache.install_grant;
    assign holding = u_dut.g_traversal.u_ncache.hold_valid;
    assign tester_win = u_dut.g_traversal.u_ncache.tester_win;
    assign credit_left = u_dut.g_traversal.u_ncache.credit_left;
    assign to_box = u_dut.g_traversal.u_ncache.to_box;
    assign box_credits = u_dut.g_traversal.u_ncache.credits[bhr_ncache_pkg::TESTER_BOX];
    assign box_queue_count = u_dut.g_traversal.u_ncache.box_count;
    assign box_pop = u_dut.g_traversal.u_box.pop;
    assign queue_count = u_dut.g_traversal.u_sched.queue_count[3:0];
    assign out_free = u_dut.g_traversal.u_sched.u_issue.out_free;

    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign search_valid[b] = u_dut.g_traversal.u_ncache.search_op[b].valid;
      assign search_lookup[b] = u_dut.g_traversal.u_ncache.search_op[b].kind != bhr_ncache_pkg::OP_INSTALL;
      assign search_box[b] = bhr_ncache_pkg::tester_of(
          u_dut.g_traversal.u_ncache.search_op[b].request.kind
      ) == bhr_ncache_pkg::TESTER_BOX;
      assign candidate_box[b] = (u_dut.g_traversal.u_ncache.candidate_tester[b] == bhr_ncache_pkg::TESTER_BOX) &&
          (u_dut.g_traversal.u_ncache.candidate[b].kind != bhr_ncache_pkg::OP_INSTALL);
    end

    line_ptr_t last_line[2];
    int last_packet[2];
    logic [1:0] last_known = '0;

    always @(posedge clk) begin
      if (probe_on && rst_n) begin
        int open;
        int idle;
        probe_cycles++;

        // Lookups at the ports, and whether the bank's previous lookup read the same line
        for (int b = 0; b < 2; b++) begin
          if (port_valid[b] && port_ready[b]) begin
            int at_root;
            int packet;
            at_root = (port_line[b] == probe_root) ? 0 : 1;
            probe_lookups[b][at_root]++;

            // Give a root lookup's slot the next released ray's packet
            if (at_root == 0) begin
              if (probe_packet_left == 0) begin
                if (probe_packet_size.size() == 0) begin
                  probe_unattributed++;
                  probe_slot_packet.delete(port_slot[b]);
                end else begin
                  probe_packet_left = probe_packet_size.pop_front();
                  probe_packets_started++;
                end
              end
              if (probe_packet_left != 0) begin
                probe_slot_packet[port_slot[b]] = probe_packets_started;
                probe_packet_left--;
              end
            end
            packet = probe_slot_packet.exists(port_slot[b]) ? probe_slot_packet[port_slot[b]] : -1;
            if ((packet < 0) && (at_root != 0)) probe_unattributed++;

            if (last_known[b] && (packet >= 0) && (last_packet[b] == packet)) probe_same_packet[b]++;
            if (last_known[b] && (last_line[b] == port_line[b])) begin
              probe_same_line[b][at_root]++;
              if ((packet >= 0) && (last_packet[b] == packet)) probe_same_line_packet[b][at_root]++;
            end
            last_line[b] = port_line[b];
            last_packet[b] = packet;
            last_known[b] = 1'b1;
          end
        end

        open = $countones(mshr_busy);
        if (open == NUM_MSHR) probe_mshr_full++;

        // What each bank's issue stage did
        for (int b = 0; b < 2; b++) begin
          if (issued[b] && candidate_box[b]) probe_issue[b][0]++;
          else if (issued[b] && !installing[b]) probe_issue[b][1]++;
          else if (installing[b]) probe_issue[b][2]++;
          else if (holding[b]) probe_issue[b][3]++;
          else if (candidate_valid[b] && candidate_box[b] && !tester_win[b]) probe_issue[b][4]++;
          else if (candidate_valid[b] && candidate_box[b] && !credit_left[b]) probe_issue[b][5]++;
          else probe_issue[b][6]++;
        end

        // Box lookups and replays issued, and how many of them missed
        if ((issued & candidate_box) != '0) probe_box_issued++;
        for (int b = 0; b < 2; b++) begin
          if (search_valid[b] && search_lookup[b] && search_box[b]) begin
            probe_box_searches++;
            if (!search_hit[b]) probe_box_missed++;
          end
        end
        if (to_box == 2'b11) probe_box_pairs++;
        probe_box_queue_sum += box_queue_count;

        // Why the box tester took no node
        probe_box_credit_sum += box_credits;
        for (int q = 0; q < 4; q++) probe_queue_sum[q] += queue_count[q];
        if (box_pop) begin
          probe_box_nodes++;
        end else begin
          if ((queue_count[0] == 0) && (queue_count[1] == 0)) idle = 0;
          else if (((queue_count[0] != 0) && !out_free[0]) || ((queue_count[1] != 0) && !out_free[1]))
            idle = 1;
          else if ((candidate_valid & candidate_box & ~issued) != '0) idle = 2;
          else if ((installing | holding) != '0) idle = 3;
          else if ((search_valid & search_lookup) != '0) idle = 4;
          else idle = 5;
          probe_box_idle[idle]++;
        end
      end
    end
  end

  function automatic real percent(longint part, longint whole);
    return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  // Memory with a fixed latency and no gaps, hit port always ready
  function automatic void perf_memory();
    u_mem.latency_min = 100;
    u_mem.latency_max = 100;
    u_mem.ar_ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.r_valid_percent = 100;
    u_mem.b_valid_percent = 100;
    u_sink.hit_ready_percent = 100;
  endfunction

  // ---------------------------------------------------------------------------
  // Sorting: node-line reads of the bounce rays, sorted against bypassed
  // ---------------------------------------------------------------------------

  typedef struct {
    longint reads;
    longint distinct;
    longint cycles;
    longint level_reads[PERF_LEVELS];
    longint qtri_reads;
    longint qtri_distinct;
  } perf_sort_t;

  // A line of the tree to visit, with its depth and whether it lies in a BLAS. Declared here and not
  // in the walk, because Verilator cannot build a typedef inside a function.
  typedef struct {
    line_ptr_t ptr;
    int depth;
    logic blas;
  } perf_visit_t;

  // Walk the scene's tree from the TLAS root and record the level of every line it holds
  function automatic void perf_map_levels(bhr_mem_image mem, line_ptr_t tlas_root);
    perf_visit_t work[$];
    perf_visit_t visit;
    box_node_t node;
    inst_rec_t inst;
    probe_level_of.delete();
    probe_qtri_line.delete();
    work.push_back('{ptr: tlas_root, depth: 0, blas: 1'b0});
    while (work.size() != 0) begin
      visit = work.pop_back();
      if (probe_level_of.exists(addr_t'(visit.ptr))) continue;
      probe_level_of[addr_t'(visit.ptr)] = !visit.blas ? 0 : (visit.depth <= PERF_BLAS_TOP_DEPTH) ? 1 : 2;
      node = box_node_t'(mem.read_ptr(visit.ptr));
      for (int c = 0; c < CHILDREN; c++) begin
        case (node.child[c].kind)
          CHILD_BOX: work.push_back('{ptr: node.child[c].ptr, depth: visit.depth + 1, blas: visit.blas});
          CHILD_TRI: begin
            for (int r = 0; r <= int'(node.child[c].count_m1); r++) begin
              probe_level_of[addr_t'(node.child[c].ptr + line_ptr_t'(r))] = 3;
            end
          end
          CHILD_QTRI: begin
            for (int r = 0; r <= int'(node.child[c].count_m1) / QTRI_PER_LINE; r++) begin
              probe_level_of[addr_t'(node.child[c].ptr + line_ptr_t'(r))] = 3;
              probe_qtri_line[addr_t'(node.child[c].ptr + line_ptr_t'(r))] = 1'b1;
            end
          end
          CHILD_INST: begin
            if (visit.blas) continue;
            for (int r = 0; r <= int'(node.child[c].count_m1); r++) begin
              probe_level_of[addr_t'(node.child[c].ptr + line_ptr_t'(r))] = 0;
              inst = inst_rec_t'(mem.read_ptr(node.child[c].ptr + line_ptr_t'(r)));
              work.push_back('{ptr: inst.blas_root, depth: 0, blas: 1'b1});
            end
          end
          default: ;
        endcase
      end
    end
  endfunction

  // The bounce rays in windows of the store's size, each window grouped by the model's bin of the
  // sorted setting. Bins keep their rays in arrival order and follow each other in the order of
  // their first ray, as lists that fill in the store would.
  task automatic queue_presorted(ctx_cfg_t sorted_cfg);
    ray_t rays[$];
    ray_t ordered[$];
    ray_t per_bin[int][$];
    int bin_order[$];
    int bin;
    for (int i = 0; i < scene.rays.size(); i++) begin
      if ((i < brute.size()) && (brute[i].kind != KIND_SECONDARY)) continue;
      rays.push_back(scene.rays[i]);
      rays[$].ctx = '0;
    end
    for (int start = 0; start < rays.size(); start += PERF_STORE_WINDOW) begin
      per_bin.delete();
      bin_order.delete();
      for (int i = start; (i < start + PERF_STORE_WINDOW) && (i < rays.size()); i++) begin
        bin = ray_is_valid(rays[i]) ? int'(ray_bin(rays[i], sorted_cfg, BUILD)) : -1;
        if (!per_bin.exists(bin)) bin_order.push_back(bin);
        per_bin[bin].push_back(rays[i]);
      end
      foreach (bin_order[b]) begin
        for (int r = 0; r < per_bin[bin_order[b]].size(); r++) ordered.push_back(per_bin[bin_order[b]][r]);
      end
    end
    if (ordered.size() != rays.size()) fail("the presorted order lost rays");
    for (int i = 0; i < ordered.size(); i++) begin
      if (i % 32 == 0) while (u_ray.queued() > 256) @(posedge clk);
      u_ray.queue_ray(ordered[i], 0, (i % 32 == 31) || (i == ordered.size() - 1));
    end
  endtask

  // The bounce rays as the model's lists of the sorted setting would leave the store, with only
  // threshold releases and a flush at the end. By fill order, each list goes as it reaches the
  // threshold. By first ray, the same lists follow the order of their first ray. Grouped, the lists
  // whose first ray lies in one store window go bin by bin, in the order of each bin's first such
  // ray. The flush sends the lists still open in the order of their first ray.
  task automatic queue_replayed(ctx_cfg_t sorted_cfg, int threshold, int order);
    ray_t rays[$];
    ray_t ordered[$];
    ray_t open_list[int][$];
    int open_first[int];
    int closed_first[$];
    ray_t closed[int][$];
    int firsts[$];
    int full_lists;
    int bin;
    logic by_first;
    int closed_bin[int];
    int bin_lead[longint];
    longint rank_of[longint];
    longint ranks[$];
    longint group;
    full_lists = 0;
    by_first = (order != 0);
    for (int i = 0; i < scene.rays.size(); i++) begin
      if ((i < brute.size()) && (brute[i].kind != KIND_SECONDARY)) continue;
      rays.push_back(scene.rays[i]);
      rays[$].ctx = '0;
    end

    // Fill the lists in arrival order
    for (int i = 0; i < rays.size(); i++) begin
      bin = ray_is_valid(rays[i]) ? int'(ray_bin(rays[i], sorted_cfg, BUILD)) : -1;
      if (!open_list.exists(bin)) open_first[bin] = i;
      open_list[bin].push_back(rays[i]);
      if (open_list[bin].size() == threshold) begin
        full_lists++;
        if (by_first) begin
          closed[open_first[bin]] = open_list[bin];
          closed_first.push_back(open_first[bin]);
          closed_bin[open_first[bin]] = bin;
        end else begin
          ordered = {ordered, open_list[bin]};
        end
        open_list.delete(bin);
      end
    end

    // Put the full lists in the order of their first ray, then flush the open ones
    closed_first.sort();
    if (order == 2) begin
      foreach (closed_first[k]) begin
        group = longint'(closed_first[k] / PERF_STORE_WINDOW) * 1024 + longint'(closed_bin[closed_first[k]] + 1);
        if (!bin_lead.exists(group)) bin_lead[group] = closed_first[k];
        rank_of[(longint'(closed_first[k] / PERF_STORE_WINDOW) << 40) | (longint'(bin_lead[group]) << 20) |
                longint'(closed_first[k])] = closed_first[k];
      end
      foreach (rank_of[rank]) ranks.push_back(rank);
      ranks.sort();
      foreach (ranks[k]) ordered = {ordered, closed[rank_of[ranks[k]]]};
    end else if (by_first) begin
      foreach (closed_first[k]) ordered = {ordered, closed[closed_first[k]]};
    end
    foreach (open_first[b]) if (open_list.exists(b)) firsts.push_back(open_first[b]);
    firsts.sort();
    foreach (firsts[k]) begin
      foreach (open_first[b]) begin
        if (open_list.exists(b) && (open_first[b] == firsts[k])) begin
          ordered = {ordered, open_list[b]};
        end
      end
    end
    note($sformatf("replayed order: %0d full lists, %0d lists flushed", full_lists, firsts.size()));
    if (ordered.size() != rays.size()) fail("the replayed order lost rays");
    for (int i = 0; i < ordered.size(); i++) begin
      if (i % 32 == 0) while (u_ray.queued() > 256) @(posedge clk);
      u_ray.queue_ray(ordered[i], 0, (i % 32 == 31) || (i == ordered.size() - 1));
    end
  endtask

  // The driver's setting of context 0. The grid covers the scene's bounds, or with hit_bounds the bounds
  // of the pass's bounce-ray origins, which the shader core has as the hit points of its primary pass.
  typedef struct {
    logic [31:0] hash_mask;
    int grid_bits;
    int threshold;
    int age_limit;
    bit hit_bounds;
  } perf_setting_t;

  vec3_t perf_hit_min;
  vec3_t perf_hit_rcp;

  function automatic string setting_text(perf_setting_t setting);
    return $sformatf("hash mask 0x%06h, %0d grid bits over the %s, threshold %0d, age limit %0d",
                     setting.hash_mask, setting.grid_bits, setting.hit_bounds ? "hit points" : "scene",
                     setting.threshold, setting.age_limit);
  endfunction

  // Diagnostic runs may replace any field of the driver's setting by plusargs
  function automatic perf_setting_t perf_setting();
    perf_setting_t setting;
    string bounds;
    setting.hash_mask = {11'b0, PERF_HASH_MASK};
    setting.grid_bits = PERF_GRID_BITS;
    setting.threshold = PERF_THRESHOLD;
    setting.age_limit = PERF_AGE_LIMIT;
    setting.hit_bounds = PERF_HIT_BOUNDS;
    void'($value$plusargs("perf_hash_mask=%h", setting.hash_mask));
    void'($value$plusargs("perf_grid=%d", setting.grid_bits));
    void'($value$plusargs("perf_threshold=%d", setting.threshold));
    void'($value$plusargs("perf_age=%d", setting.age_limit));
    if ($value$plusargs("perf_bounds=%s", bounds)) begin
      if ((bounds != "scene") && (bounds != "hits")) begin
        fail($sformatf("perf_bounds=%s is not scene or hits", bounds));
      end
      setting.hit_bounds = (bounds == "hits");
    end
    return setting;
  endfunction

  // Bounds of the bounce-ray origins, with the reciprocal extents rounded to FP32
  function automatic void perf_map_hit_bounds();
    real low[3];
    real high[3];
    real rcp[3];
    real value;
    logic first;
    first = 1'b1;
    for (int i = 0; i < scene.rays.size(); i++) begin
      if ((i < brute.size()) && (brute[i].kind != KIND_SECONDARY)) continue;
      for (int axis = 0; axis < 3; axis++) begin
        value = real'($bitstoshortreal(vec_get(scene.rays[i].org, axis)));
        if (first || (value < low[axis])) low[axis] = value;
        if (first || (value > high[axis])) high[axis] = value;
      end
      first = 1'b0;
    end
    if (first) fail("no bounce ray to bound");
    note($sformatf("hit points span %0.3f to %0.3f, %0.3f to %0.3f and %0.3f to %0.3f", low[0], high[0],
                   low[1], high[1], low[2], high[2]));

    // Give an axis without extent a reciprocal of zero, so that all its origins fall in cell 0
    for (int axis = 0; axis < 3; axis++) begin
      rcp[axis] = (high[axis] > low[axis]) ? 1.0 / (high[axis] - low[axis]) : 0.0;
    end
    perf_hit_min = vec_make($shortrealtobits(shortreal'(low[0])), $shortrealtobits(shortreal'(low[1])),
                            $shortrealtobits(shortreal'(low[2])));
    perf_hit_rcp = vec_make($shortrealtobits(shortreal'(rcp[0])), $shortrealtobits(shortreal'(rcp[1])),
                            $shortrealtobits(shortreal'(rcp[2])));
  endfunction

  // Context 0 as a driver programs it for the pass, with all 64 bins; the other contexts idle
  task automatic perf_sort_setup(logic bypass, perf_setting_t setting);
    longint done;
    if ((setting.threshold != 8) && (setting.threshold != 16))
      fail($sformatf("threshold %0d is not 8 or 16", setting.threshold));
    note({setting_text(setting), bypass ? ", bypass" : ""});
    full_setup(bypass, 6, setting.age_limit);
    if (setting.hit_bounds) begin
      set_shadow(0, CREG_SCENE_MIN_X, perf_hit_min.x);
      set_shadow(0, CREG_SCENE_MIN_Y, perf_hit_min.y);
      set_shadow(0, CREG_SCENE_MIN_Z, perf_hit_min.z);
      set_shadow(0, CREG_RCP_EXT_X, perf_hit_rcp.x);
      set_shadow(0, CREG_RCP_EXT_Y, perf_hit_rcp.y);
      set_shadow(0, CREG_RCP_EXT_Z, perf_hit_rcp.z);
    end
    set_shadow(0, CREG_GRID, {21'b0, 3'(setting.grid_bits), 1'b0, 3'(setting.grid_bits), 1'b0,
                              3'(setting.grid_bits)});
    set_shadow(0, CREG_HASH_MASK, setting.hash_mask);
    set_shadow(0, CREG_RELEASE, {30'b0, bypass, setting.threshold == 16});
    commit_now(0, done);
  endtask

  task automatic perf_sort_run(logic bypass, logic presort, perf_setting_t setting,
                              output perf_sort_t figures, input int replay = 0);
    logic [31:0] start[12];
    logic [31:0] stop[12];
    longint when;
    longint start_cycle;
    longint rays;
    longint packets;
    longint hits;
    longint misses;
    longint released;
    longint last_result;
    longint last_change;
    longint lookups;
    string mode;
    ctx_cfg_t sorted_cfg;
    mode = (replay == 1) ? "replayed by fill" : (replay == 2) ? "replayed by first ray" :
        (replay == 3) ? "replayed grouped" : presort ? "presorted" :
        bypass ? "bypass" : "sorted";
    note($sformatf("%s: reset and set-up", mode));
    reset_block();
    wait_init();
    perf_sort_setup(bypass, setting);
    sorted_cfg = shadow_cfg(0);
    sorted_cfg.bypass = 1'b0;
    probe_sorted_cfg = sorted_cfg;
    perf_memory();
    u_mem.clear_stats();
    probe_clear();
    probe_root = line_ptr_t'(scene.tlas_root >> 6);
    for (int i = 0; i < 12; i++) read_perf(i, start[i], when);
    start_cycle = cycle;
    probe_on = 1'b1;
    if (replay != 0) queue_replayed(sorted_cfg, sorted_cfg.threshold16 ? 16 : 8, replay - 1);
    else if (presort) queue_presorted(sorted_cfg);
    else queue_scene(0, -1, 0, 4'b0001, KIND_SECONDARY);
    note($sformatf("%s: %0d rays queued", mode, u_ray.queued()));
    while ((u_ray.queued() != 0) || ray_valid) begin
      @(posedge clk);
      if ((cycle - start_cycle) % 20000 == 0) begin
        note($sformatf(
             "%s: %0d rays left to send, %0d open, %0d node-line reads",
             mode,
             u_ray.queued(),
             live.size(),
             u_mem.node_reads
             ));
      end
    end
    // Flush again whenever no result came for a while: a ray still in the intake queue at the flush
    // opens a list after it, and that list would wait for its age limit
    flush_all();
    last_result = results_total;
    last_change = cycle;
    while ((live.size() != 0) && (cycle - start_cycle < PERF_SORT_DRAIN)) begin
      @(posedge clk);
      if (results_total != last_result) begin
        last_result = results_total;
        last_change = cycle;
      end else if (cycle - last_change > PERF_REFLUSH_GAP) begin
        note($sformatf(
             "%s: no result for %0d cycles with %0d rays open, flushing again",
             mode,
             PERF_REFLUSH_GAP,
             live.size()
             ));
        flush_all();
        last_change = cycle;
      end
      if ((cycle - start_cycle) % 20000 == 0) begin
        note($sformatf("%s: %0d rays open, %0d node-line reads", mode, live.size(), u_mem.node_reads
             ));
      end
    end
    drain({"perf_sort ", mode}, PERF_SORT_DRAIN);
    probe_on = 1'b0;
    for (int i = 0; i < 12; i++) read_perf(i, stop[i], when);
    figures.reads = u_mem.node_reads;
    figures.distinct = probe_last_read.size();
    figures.cycles = cycle - start_cycle;
    figures.level_reads = probe_level_reads;
    figures.qtri_reads = 0;
    figures.qtri_distinct = 0;
    foreach (probe_read_count[line]) begin
      if (probe_qtri_line.exists(line)) begin
        figures.qtri_reads += probe_read_count[line];
        figures.qtri_distinct++;
      end
    end
    rays = longint'(stop[PERF_RAYS_ACCEPTED] - start[PERF_RAYS_ACCEPTED]);
    packets = longint'(stop[PERF_PACKETS] - start[PERF_PACKETS]);
    hits = longint'(stop[PERF_CACHE_HITS] - start[PERF_CACHE_HITS]);
    misses = longint'(stop[PERF_CACHE_MISSES] - start[PERF_CACHE_MISSES]);

    note($sformatf(
         "%s: %0d rays in %0d cycles (%0.3f rays a cycle), %0d packets of %0.2f rays on average",
         mode,
         rays,
         figures.cycles,
         real'(rays) / real'(figures.cycles),
         packets,
         (packets == 0) ? 0.0 : real'(rays) / real'(packets)
         ));
    note($sformatf(
         "%s: %0d node-line reads (PERF_4 %0d), %0d distinct lines (%0.1f%% of the reads), lines read again after under 1,000 / 1,000 to 10,000 / over 10,000 cycles: %0d / %0d / %0d",
         mode,
         figures.reads,
         stop[PERF_NODE_FETCHES] - start[PERF_NODE_FETCHES],
         figures.distinct,
         percent(
             figures.distinct, figures.reads
         ),
         probe_refetch[0],
         probe_refetch[1],
         probe_refetch[2]
         ));
    begin
      longint hot_lines;
      longint hot_reads;
      longint root_reads;
      hot_lines = 0;
      hot_reads = 0;
      foreach (probe_read_count[line]) begin
        if (probe_read_count[line] >= PERF_HOT_READS) begin
          hot_lines++;
          hot_reads += probe_read_count[line];
        end
      end
      root_reads = probe_read_count.exists(addr_t'(probe_root)) ?
          probe_read_count[addr_t'(probe_root)] : 0;
      note($sformatf(
           "%s: %0d lines read %0d or more times took %0d reads; the TLAS root line was read %0d times",
           mode,
           hot_lines,
           PERF_HOT_READS,
           hot_reads,
           root_reads
           ));
    end
    if (probe_qtri_line.size() != 0) begin
      note($sformatf(
           "%s: %0d reads of %0d distinct quantized triangle lines of the %0d in the tree, %0.2f reads a line read",
           mode,
           figures.qtri_reads,
           figures.qtri_distinct,
           probe_qtri_line.size(),
           (figures.qtri_distinct == 0) ? 0.0 : real'(figures.qtri_reads) / real'(figures.qtri_distinct)
           ));
    end
    note($sformatf(
         "%s: cache hit rate %0.1f%% (%0d hits, %0d misses of new lookups)",
         mode,
         percent(
             hits, hits + misses
         ),
         hits,
         misses
         ));
    released = 0;
    for (int r = 0; r < PERF_REASONS; r++) begin
      released += probe_release_rays[r];
      if (probe_releases[r] != 0) begin
        note($sformatf(
             "%s: %0d releases by %s, %0.2f rays each",
             mode,
             probe_releases[r],
             PERF_REASON_NAME[r],
             real'(probe_release_rays[r]) / real'(probe_releases[r])
             ));
      end
    end
    note($sformatf(
         "%s: lookups after one of the same line on their bank: %0d of %0d at the TLAS root, %0d of %0d elsewhere",
         mode,
         probe_same_line[0][0] + probe_same_line[1][0],
         probe_lookups[0][0] + probe_lookups[1][0],
         probe_same_line[0][1] + probe_same_line[1][1],
         probe_lookups[0][1] + probe_lookups[1][1]
         ));
    note($sformatf(
         "%s: of those, from the same packet: %0d (%0.1f%%) at the TLAS root, %0d (%0.1f%%) elsewhere",
         mode,
         probe_same_line_packet[0][0] + probe_same_line_packet[1][0],
         percent(
             probe_same_line_packet[0][0] + probe_same_line_packet[1][0],
             probe_same_line[0][0] + probe_same_line[1][0]
         ),
         probe_same_line_packet[0][1] + probe_same_line_packet[1][1],
         percent(
             probe_same_line_packet[0][1] + probe_same_line_packet[1][1],
             probe_same_line[0][1] + probe_same_line[1][1]
         )
         ));
    lookups = probe_lookups[0][0] + probe_lookups[0][1] + probe_lookups[1][0] + probe_lookups[1][1];
    note($sformatf(
         "%s: lookups after one of the same packet on their bank, any line: %0d of %0d (%0.1f%%), %0d packets started",
         mode,
         probe_same_packet[0] + probe_same_packet[1],
         lookups,
         percent(
             probe_same_packet[0] + probe_same_packet[1], lookups
         ),
         probe_packets_started
         ));

    note($sformatf(
         "%s: results by bin of the sorted setting: %0.1f bins in every %0d results, %0d of %0d results after one of the same bin, %0.0f cycles from intake to result on average",
         mode,
         (probe_windows == 0) ? 0.0 : real'(probe_window_bins) / real'(probe_windows),
         PERF_RESULT_WINDOW,
         probe_same_bin_results,
         probe_results,
         (probe_results == 0) ? 0.0 : real'(probe_latency_sum) / real'(probe_results)
         ));

    if ($test$plusargs("perf_levels")) begin
      for (int level = 0; level < PERF_LEVELS; level++) begin
        longint lines;
        lines = 0;
        foreach (probe_read_count[line]) begin
          if ((probe_level_of.exists(line) ? probe_level_of[line] : PERF_LEVELS - 1) == level) lines++;
        end
        note($sformatf("%s: %0d node-line reads of %0d distinct lines in %s", mode,
                       probe_level_reads[level], lines, PERF_LEVEL_NAME[level]));
      end
      if (probe_level_reads[PERF_LEVELS-1] != 0) fail("node-line reads outside the scene's tree");
    end

    // Accounting the test relies on
    if (longint'(stop[PERF_NODE_FETCHES] - start[PERF_NODE_FETCHES]) != figures.reads)
      fail("PERF_4 differs from the reads the memory saw");
    if (probe_reads != figures.reads) fail("the read probe missed reads");
    if (longint'(probe_results) != rays) fail("the result probe missed results");
    if (probe_unattributed != 0) fail($sformatf("%0d lookups without a packet", probe_unattributed));
    if (longint'(probe_packets_started) != packets) fail("root lookups do not match the packets counted");
    if (probe_lookups[0][0] + probe_lookups[1][0] != rays) fail("root lookups do not match the rays accepted");
    if (released != rays) fail($sformatf("%0d rays released, %0d accepted", released, rays));
    if (packets < probe_releases.sum()) fail("fewer packets than releases");
    if (rays != longint'(brute_kind_count(KIND_SECONDARY)))
      fail("not every bounce ray was accepted");
  endtask

  function automatic int brute_kind_count(int kind);
    int count;
    count = 0;
    foreach (brute[i]) if (brute[i].kind == kind) count++;
    return count;
  endfunction

  function automatic real cut_of(longint reads, longint against);
    return (against == 0) ? 0.0 : 100.0 * (1.0 - real'(reads) / real'(against));
  endfunction

  // Runs of many settings in one simulation, for choosing the driver's setting. Each line of the file
  // holds a mode (bypass, presort, sorted, or fill, first or grouped for the replays), the threshold, the
  // hash mask in hex, the grid bits, the bounds (scene or hits) and the age limit. A run's cut is taken
  // against the latest bypassed run of the same threshold.
  task automatic perf_sort_sweep(string path);
    int file;
    string line;
    string mode;
    string bounds;
    perf_setting_t setting;
    perf_sort_t figures;
    longint bypassed[int];
    int fields;
    int replay;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open the sweep file %s", path));
      return;
    end
    while ($fgets(line, file) != 0) begin
      if ((line.len() < 2) || (line[0] == "#")) continue;
      fields = $sscanf(line, "%s %d %h %d %s %d", mode, setting.threshold, setting.hash_mask,
                       setting.grid_bits, bounds, setting.age_limit);
      replay = (mode == "fill") ? 1 : (mode == "first") ? 2 : (mode == "grouped") ? 3 : 0;
      if ((fields != 6) || ((bounds != "scene") && (bounds != "hits")) ||
          ((replay == 0) && (mode != "bypass") && (mode != "presort") && (mode != "sorted"))) begin
        fail($sformatf("sweep line not understood: %s", line));
        continue;
      end
      setting.hit_bounds = (bounds == "hits");
      perf_sort_run(mode != "sorted", mode == "presort", setting, figures, replay);
      if (mode == "bypass") bypassed[setting.threshold] = figures.reads;
      note($sformatf("sweep %s, %s: %0d reads, cut %0.1f%%, levels %0d %0d %0d %0d, %0d cycles", mode,
                     setting_text(setting), figures.reads,
                     bypassed.exists(setting.threshold) ?
                         cut_of(figures.reads, bypassed[setting.threshold]) : 0.0,
                     figures.level_reads[0], figures.level_reads[1], figures.level_reads[2],
                     figures.level_reads[3], figures.cycles));
    end
    $fclose(file);
  endtask

  task automatic full_perf_sort();
    perf_sort_t sorted;
    perf_sort_t bypassed;
    perf_sort_t presorted;
    perf_sort_t replayed;
    logic presort;
    string replay;
    real cut;
    perf_setting_t setting;
    string sweep;
    presort = $test$plusargs("perf_presort");
    load_scene("scene");
    perf_map_levels(scene.mem, line_ptr_t'(scene.tlas_root >> 6));
    note($sformatf("the scene's tree holds %0d lines", probe_level_of.size()));
    perf_map_hit_bounds();
    if ($value$plusargs("perf_sweep=%s", sweep)) begin
      perf_sort_sweep(sweep);
      check_idle_regs();
      return;
    end
    setting = perf_setting();
    perf_sort_run(1'b0, 1'b0, setting, sorted);
    perf_sort_run(1'b1, 1'b0, setting, bypassed);
    if (presort) perf_sort_run(1'b1, 1'b1, setting, presorted);
    if ($value$plusargs("perf_replay=%s", replay)) begin
      if ((replay != "fill") && (replay != "first") && (replay != "grouped")) begin
        fail($sformatf("perf_replay=%s is not fill, first or grouped", replay));
      end
      perf_sort_run(1'b1, 1'b0, setting, replayed, (replay == "fill") ? 1 : (replay == "first") ? 2 : 3);
      note($sformatf("the model's lists replayed %s and sent bypassed read %0d lines, a cut of %0.1f%%",
                     (replay == "fill") ? "by fill order" : (replay == "first") ? "by first ray" :
                     "grouped by bin in windows", replayed.reads, cut_of(replayed.reads, bypassed.reads)));
      for (int level = 0; level < PERF_LEVELS - 1; level++) begin
        note($sformatf("%s: %0d replayed", PERF_LEVEL_NAME[level], replayed.level_reads[level]));
      end
    end
    cut = (bypassed.reads == 0) ? 0.0 : 1.0 - real'(sorted.reads) / real'(bypassed.reads);
    note($sformatf(
         "sorting cut node-line reads by %0.1f%%, %0d against %0d (target at least %0.0f%%); compulsory reads are %0.1f%% of the bypassed reads",
         100.0 * cut,
         sorted.reads,
         bypassed.reads,
         100.0 * SORT_CUT_TARGET,
         percent(
             bypassed.distinct, bypassed.reads
         )
         ));
    if (presort) begin
      note($sformatf(
           "the same rays grouped by the model's bin in windows of %0d and sent bypassed read %0d lines, a cut of %0.1f%%",
           PERF_STORE_WINDOW,
           presorted.reads,
           cut_of(
               presorted.reads, bypassed.reads
           )
           ));
    end
    if ($test$plusargs("perf_levels")) begin
      for (int level = 0; level < PERF_LEVELS - 1; level++) begin
        note($sformatf(
             "%s: %0d sorted, %0d bypassed%s, sorted cut %0.1f%%%s",
             PERF_LEVEL_NAME[level],
             sorted.level_reads[level],
             bypassed.level_reads[level],
             presort ? $sformatf(", %0d presorted", presorted.level_reads[level]) : "",
             cut_of(
                 sorted.level_reads[level], bypassed.level_reads[level]
             ),
             presort ? $sformatf(", presorted cut %0.1f%%", cut_of(
                 presorted.level_reads[level], bypassed.level_reads[level])) : ""
             ));
      end
    end
    if (probe_qtri_line.size() != 0) begin
      note($sformatf(
           "quantized triangle lines: %0d reads sorted, %0d bypassed, %0.2f and %0.2f reads a line read",
           sorted.qtri_reads,
           bypassed.qtri_reads,
           (sorted.qtri_distinct == 0) ? 0.0 : real'(sorted.qtri_reads) / real'(sorted.qtri_distinct),
           (bypassed.qtri_distinct == 0) ? 0.0 : real'(bypassed.qtri_reads) / real'(bypassed.qtri_distinct)
           ));
    end
    if ($test$plusargs("perf_target") && (cut < SORT_CUT_TARGET)) begin
      fail("sorting cut node-line reads by less than the target");
    end
    check_idle_regs();
  endtask

  // ---------------------------------------------------------------------------
  // Box tester busy with every slot taken and a 100-cycle memory
  // ---------------------------------------------------------------------------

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
    perf_memory();
    u_sink.verdict_delay_min = 1;
    u_sink.verdict_delay_max = 4;
    probe_root = line_ptr_t'(scene.tlas_root >> 6);
    fork
      begin
        for (int pass = 0; pass < 3; pass++) queue_scene();
      end
      begin
        // The window opens once more rays are open than there are slots
        start_cycle = cycle;
        while ((live.size() < NUM_SLOTS + 64) && (cycle - start_cycle < BOX_WINDOW)) @(posedge clk);
        repeat (500) @(posedge clk);
        read_perf(PERF_BOX_NODES, boxes_start, start_cycle);
        probe_clear();
        g_stats.stats_clear();
        probe_on = 1'b1;
        min_open = live.size();
        while (cycle < start_cycle + BOX_WINDOW) begin
          @(posedge clk);
          if (live.size() < min_open) min_open = live.size();
        end
        probe_on = 1'b0;
        read_perf(PERF_BOX_NODES, boxes_end, end_cycle);
        g_stats.stats_report("full_perf_box");
        for (int b = 0; b < 2; b++) begin
          probe_ready_low[b] = g_stats.stats_ready_low(b);
          probe_hit_rate[b] = g_stats.stats_hit_rate(b);
          probe_mshr_busy[b] = g_stats.stats_mshr_busy(b);
        end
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
    perf_box_report();
    if (min_open < NUM_SLOTS) fail("fewer rays open than slots during the window");
    if (busy < BOX_BUSY_TARGET) fail("box tester busy below the target");
    wait_sent();
    full_finish("full_perf_box");
  endtask

  function automatic void perf_box_report();
    for (int b = 0; b < 2; b++) begin
      note($sformatf(
           "bank %0d: lookup ready low %0.1f%% of cycles, hit rate %0.1f%% of new lookups, %0.2f MSHRs busy on average",
           b,
           100.0 * probe_ready_low[b],
           100.0 * probe_hit_rate[b],
           probe_mshr_busy[b]
           ));
      for (int k = 0; k < 7; k++) begin
        note($sformatf(
             "bank %0d issue stage: %0.1f%% %s",
             b,
             percent(
                 probe_issue[b][k], probe_cycles
             ),
             PERF_ISSUE_NAME[k]
             ));
      end
    end
    note($sformatf(
         "both banks delivered a box node in %0.1f%% of cycles, %0.2f entries in the box queue on average",
         percent(
             probe_box_pairs, probe_cycles
         ),
         real'(probe_box_queue_sum) / real'(probe_cycles)
         ));
    note($sformatf(
         "box lookups and replays issued on %0.1f%% of cycles, %0.1f%% of them missed",
         percent(
             probe_box_issued, probe_cycles
         ),
         percent(
             probe_box_missed, probe_box_searches
         )
         ));
    note($sformatf(
         "all 32 MSHRs busy on %0.1f%% of cycles, %0.1f box tester credits left on average",
         percent(
             probe_mshr_full, probe_cycles
         ),
         real'(probe_box_credit_sum) / real'(probe_cycles)
         ));
    note($sformatf(
         "scheduler ready queues on average: box %0.1f and %0.1f, leaf %0.1f and %0.1f (banks 0 and 1)",
         real'(probe_queue_sum[0]) / real'(probe_cycles),
         real'(probe_queue_sum[1]) / real'(probe_cycles),
         real'(probe_queue_sum[2]) / real'(probe_cycles),
         real'(probe_queue_sum[3]) / real'(probe_cycles)
         ));
    for (int k = 0; k < 6; k++) begin
      note($sformatf(
           "box tester idle: %0.1f%% of cycles, %s",
           percent(
               probe_box_idle[k], probe_cycles
           ),
           PERF_IDLE_NAME[k]
           ));
    end
    if (probe_box_nodes + probe_box_idle.sum() != probe_cycles) fail("the box probe lost cycles");
  endfunction
