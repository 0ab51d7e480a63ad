// Bin manager scoreboard
module bhr_bin_sb
  import bhr_pkg::*;
  import bhr_bin_pkg::*;
  import bhr_model_pkg::*;
#(
    parameter build_e BUILD = BUILD_FULL,
    localparam int DEPTH = store_depth(BUILD),
    localparam int INDEX_W = $clog2(DEPTH),
    localparam int BINS = num_bins(BUILD),
    localparam int LISTS = 2 * BINS,
    localparam int LIST_W = $clog2(LISTS),
    localparam int SLOTS = releases_per_cycle(BUILD) + 1
) (
    input logic clk,
    input logic rst_n,

    // Ports of the unit
    input logic                                        ray_valid,
    input logic                                        ray_ready,
    input keyed_ray_t                                  ray_data,
    input logic                                        pkt_valid,
    input logic                                        pkt_ready,
    input pkt_ray_t                                    pkt_data,
    input logic       [  NUM_CTX-1:0][PKT_COUNT_W-1:0] head_count,
    input logic                                        aborted_valid,
    input logic                                        aborted_ready,
    input hit_t                                        aborted_data,
    input ctx_cfg_t   [  NUM_CTX-1:0][            1:0] bank,
    input logic       [  NUM_CTX-1:0]                  abort,
    input logic       [  NUM_CTX-1:0]                  flush,
    input logic       [  NUM_CTX-1:0]                  commit,
    input logic       [  NUM_CTX-1:0]                  epoch,
    input logic       [STORE_IDX_W:0]                  store_hwm,

    // Release monitor inside the unit
    input logic    [SLOTS-1:0]                  release_valid,
    input logic    [SLOTS-1:0][      CTX_W-1:0] release_ctx,
    input logic    [SLOTS-1:0][PKT_COUNT_W-1:0] release_count,
    input logic    [SLOTS-1:0][     LIST_W-1:0] release_list,
    input reason_e [SLOTS-1:0]                  release_reason
);

  localparam int HISTORY = 8;

  // Rays released after a list that may leave ahead of it, as the bin manager document bounds them
  localparam int PASSED_MAX = 2 * DEPTH;
  localparam int LIST_BIN_W = $clog2(BINS);

  typedef struct {
    keyed_ray_t ray;
    longint     arrival;
  } model_ray_t;

  // Rays not yet released, per (epoch, bin) in arrival order
  model_ray_t                      waiting            [      2] [BINS] [$];

  // Released rays per context in release order, and the lists they came in, still waiting
  model_ray_t                      released           [NUM_CTX] [   $];
  int                              released_size      [NUM_CTX] [   $];
  int                              released_key       [NUM_CTX] [   $];
  int                              released_passed    [NUM_CTX] [   $];
  longint                          released_seq       [NUM_CTX] [   $];
  longint                          released_behind    [NUM_CTX] [   $];
  int                              packet_key         [NUM_CTX];
  longint                          release_seq;
  longint                          last_started       [NUM_CTX];
  int                              offered            [NUM_CTX];
  int                              worst_passed;
  int                              aborted_left       [NUM_CTX];
  logic                            aborted_seen       [NUM_CTX];

  // Packet in progress on the packet port
  int                              packet_left;
  int                              packet_ctx;
  ray_t                            packet_rays        [      $];

  // The reference model's own packet check, given each ray's bin through a bypass bank
  bhr_packet_checker               reference;

  // Recent history for the release checks
  longint                          cycle;
  longint                          open_history       [HISTORY];
  logic              [NUM_CTX-1:0] abort_history      [HISTORY];
  longint                          flush_cycle        [NUM_CTX];
  longint                          commit_cycle       [NUM_CTX];
  logic                            commit_epoch       [NUM_CTX];

  // Results
  int                              errors;
  int                              accepted;
  int                              drained;
  int                              aborted_count;
  int                              packets;
  int                              reason_count       [      8];
  longint                          worst_overshoot;
  longint                          release_log_list   [      $];
  reason_e                         release_log_reason [      $];
  longint                          release_log_arrival[      $];
  longint                          release_log_cycle  [      $];

  function automatic int threshold_of(keyed_ray_t ray);
    return bank[ray.ray.ctx][ray.epoch].threshold16 ? THRESHOLD_LARGE : THRESHOLD_SMALL;
  endfunction

  function automatic longint limit_of(keyed_ray_t ray);
    return longint'(bank[ray.ray.ctx][ray.epoch].age_limit);
  endfunction

  function automatic int list_bin(keyed_ray_t ray);
    return int'(ray.bin) % BINS;
  endfunction

  // Rays in open lists, which the high watermark counts
  function automatic int open_count();
    int total;
    total = 0;
    for (int e = 0; e < 2; e++) for (int b = 0; b < BINS; b++) total += waiting[e][b].size();
    return total;
  endfunction

  // Rays in the unit, waiting or released and not yet out
  function automatic int held();
    int total;
    total = 0;
    for (int e = 0; e < 2; e++) for (int b = 0; b < BINS; b++) total += waiting[e][b].size();
    for (int c = 0; c < NUM_CTX; c++) total += released[c].size();
    return total;
  endfunction

  function automatic int held_ctx_epoch(int c, int e);
    int total;
    total = 0;
    for (int b = 0; b < BINS; b++) begin
      for (int i = 0; i < waiting[e][b].size(); i++)
      if (int'(waiting[e][b][i].ray.ray.ctx) == c) total++;
    end
    for (int i = 0; i < released[c].size(); i++) if (int'(released[c][i].ray.epoch) == e) total++;
    return total;
  endfunction

  function automatic int held_ctx(int c);
    return held_ctx_epoch(c, 0) + held_ctx_epoch(c, 1);
  endfunction

  function automatic ctx_cfg_t bypass_cfg(int b);
    ctx_cfg_t cfg;
    cfg = cfg_reset();
    cfg.bypass = 1'b1;
    cfg.bin_base = BIN_FIELD_W'(b);
    return cfg;
  endfunction

  function automatic void clear();
    reference = new(BUILD);
    packet_rays.delete();
    for (int e = 0; e < 2; e++) for (int b = 0; b < BINS; b++) waiting[e][b].delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      released[c].delete();
      released_size[c].delete();
      released_key[c].delete();
      released_passed[c].delete();
      released_seq[c].delete();
      released_behind[c].delete();
      packet_key[c]   = -1;
      last_started[c] = -1;
      offered[c]      = 0;
      aborted_left[c] = 0;
      aborted_seen[c] = 1'b0;
      flush_cycle[c]  = -1;
      commit_cycle[c] = -1;
    end
    packet_left = 0;
    release_seq = 0;
    for (int h = 0; h < HISTORY; h++) begin
      open_history[h]  = 0;
      abort_history[h] = '0;
    end
  endfunction

  function automatic void clear_stats();
    accepted = 0;
    drained = 0;
    aborted_count = 0;
    packets = 0;
    worst_overshoot = -1;
    worst_passed = 0;
    for (int r = 0; r < 8; r++) reason_count[r] = 0;
    release_log_list.delete();
    release_log_reason.delete();
    release_log_arrival.delete();
    release_log_cycle.delete();
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  initial begin
    errors = 0;
    cycle  = 0;
    clear();
    clear_stats();
  end

  // Check one release against the rules, then move its rays to the context's queue
  function automatic void release_one(int slot);
    int         l;
    int         e;
    int         b;
    int         c;
    int         n;
    model_ray_t first;
    longint     age;
    l = int'(release_list[slot]);
    e = l / BINS;
    b = l % BINS;
    c = int'(release_ctx[slot]);
    n = int'(release_count[slot]);
    reason_count[release_reason[slot]]++;
    if (n < 1 || n > waiting[e][b].size()) begin
      fail($sformatf(
           "release of %0d rays from list %0d, which holds %0d", n, l, waiting[e][b].size()));
      return;
    end
    first = waiting[e][b][0];
    age   = cycle - first.arrival;
    for (int i = 0; i < n; i++) begin
      if (int'(waiting[e][b][i].ray.ray.ctx) != c) begin
        fail($sformatf(
             "list %0d released for context %0d holds a ray of context %0d",
             l,
             c,
             waiting[e][b][i].ray.ray.ctx
             ));
      end
    end
    if (n > PACKET_MAX || n > threshold_of(
            first.ray
        ) || (n == threshold_of(
            first.ray
        ) && !(release_reason[slot] inside {REASON_THRESHOLD, REASON_AGE, REASON_ABORT}))) begin
      fail($sformatf(
           "list %0d released with %0d rays for reason %s", l, n, release_reason[slot].name()));
    end
    case (release_reason[slot])
      REASON_AGE: begin
        if (age < limit_of(first.ray)) begin
          fail($sformatf("list %0d released by age at %0d, limit %0d", l, age, limit_of(first.ray)
               ));
        end
        if (age - limit_of(first.ray) > worst_overshoot)
          worst_overshoot = age - limit_of(first.ray);
      end
      REASON_ABORT: begin
        // The intake names the abort level of its own cycle, a picked release a level seen while the
        // pick was in flight
        logic seen;
        seen = 1'b0;
        if (slot == SLOTS - 1) seen = abort[c];
        else for (int h = 0; h < 4; h++) seen |= abort_history[h][c];
        if (!seen) fail($sformatf("list %0d released by abort of idle context %0d", l, c));
      end
      REASON_THRESHOLD: begin
        if (n != threshold_of(first.ray)) begin
          fail($sformatf("list %0d released at threshold with %0d rays", l, n));
        end
        if (abort[c]) begin
          fail($sformatf("list %0d of aborting context %0d released at threshold", l, c));
        end
      end
      REASON_CONFLICT: begin
        if (abort[c]) begin
          fail($sformatf("list %0d of aborting context %0d released for a conflict", l, c));
        end
        if (waiting[e][b].size() <= n || int'(waiting[e][b][n].ray.ray.ctx) == c) begin
          fail($sformatf("list %0d released for a conflict without a ray of another context", l));
        end
      end
      REASON_HWM: begin
        logic over;
        over = 1'b0;
        for (int h = 1; h < HISTORY; h++) over |= open_history[h] > longint'(store_hwm);
        if (!over) begin
          fail($sformatf("list %0d released by the watermark with the open lists below it", l));
        end
      end
      REASON_FLUSH: begin
        // A flush covers the rays taken in or before the last cycle of its level
        if (flush_cycle[c] < 0 || first.arrival > flush_cycle[c]) begin
          fail($sformatf("list %0d released by a flush that came before it", l));
        end
      end
      REASON_COMMIT: begin
        if (commit_cycle[c] < 0 || first.arrival >= commit_cycle[c] ||
            commit_epoch[c] != 1'(e)) begin
          fail($sformatf("list %0d of epoch %0d released by a commit that does not cover it", l, e
               ));
        end
      end
      default: fail($sformatf("release reason %0d", release_reason[slot]));
    endcase
    release_log_list.push_back(l);
    release_log_reason.push_back(release_reason[slot]);
    release_log_arrival.push_back(first.arrival);
    release_log_cycle.push_back(cycle);
    // Note the newest waiting list of the same key, the only one this list may be placed behind
    released_behind[c].push_back(-1);
    for (int i = 0; i < released_key[c].size(); i++) begin
      if (released_key[c][i] == e * BINS + b) released_behind[c][$] = released_seq[c][i];
    end
    released_size[c].push_back(n);
    released_key[c].push_back(e * BINS + b);
    released_passed[c].push_back(0);
    released_seq[c].push_back(release_seq++);
    for (int i = 0; i < n; i++) released[c].push_back(waiting[e][b].pop_front());
  endfunction

  function automatic int key_of(keyed_ray_t ray);
    return int'(ray.epoch) * BINS + list_bin(ray);
  endfunction

  // Start a packet of a key: it must be the oldest released list of that key, and every list
  // released before it that still waits is passed by its rays. A list that passes others must have
  // joined the group of the newest list of its key that waited at its release, so it starts right
  // after that list.
  function automatic int start_list(int c, int key);
    int at;
    int size;
    at = -1;
    for (int i = 0; i < released_key[c].size(); i++) begin
      if (released_key[c][i] == key) begin
        at = i;
        break;
      end
    end
    if (at < 0) begin
      fail($sformatf("packet of context %0d with no list of its bin released", c));
      return 0;
    end
    size = released_size[c][at];
    if (at > 0 && (released_behind[c][at] < 0 || released_behind[c][at] != last_started[c])) begin
      fail($sformatf(
           "packet of bin %0d of context %0d passes %0d lists without joining a waiting list of its bin",
           key % BINS,
           c,
           at
           ));
    end
    if (offered[c] != 0 && offered[c] != size) begin
      fail($sformatf(
           "packet of %0d rays of context %0d after a head count of %0d", size, c, offered[c]));
    end
    offered[c] = 0;
    last_started[c] = released_seq[c][at];
    for (int i = 0; i < at; i++) begin
      released_passed[c][i] += size;
      if (released_passed[c][i] > worst_passed) worst_passed = released_passed[c][i];
      if (released_passed[c][i] > PASSED_MAX) begin
        fail($sformatf(
             "list of bin %0d of context %0d passed by %0d rays released after it",
             released_key[c][i] % BINS,
             c,
             released_passed[c][i]
             ));
      end
    end
    released_size[c].delete(at);
    released_key[c].delete(at);
    released_passed[c].delete(at);
    released_seq[c].delete(at);
    released_behind[c].delete(at);
    packet_key[c] = key;
    return size;
  endfunction

  // Key of the released ray with a tag, for aborted results, which carry no bin
  function automatic int key_of_tag(int c, logic [TAG_W-1:0] tag);
    for (int i = 0; i < released[c].size(); i++) begin
      if (released[c][i].ray.ray.tag == tag) return key_of(released[c][i].ray);
    end
    return -1;
  endfunction

  // Check a ray leaving the unit against the front of its context's queue
  function automatic void take_ray(int c, keyed_ray_t ray, logic whole);
    model_ray_t expect_ray;
    int at;
    at = -1;
    for (int i = 0; i < released[c].size(); i++) begin
      if (key_of(released[c][i].ray) == packet_key[c]) begin
        at = i;
        break;
      end
    end
    if (at < 0) begin
      fail($sformatf("ray of context %0d leaves with none of its bin released", c));
      return;
    end
    expect_ray = released[c][at];
    released[c].delete(at);
    if (whole ? (expect_ray.ray !== ray) :
        (expect_ray.ray.ray.tag !== ray.ray.tag || expect_ray.ray.epoch !== ray.epoch)) begin
      fail($sformatf(
           "ray tag %h of context %0d leaves, expected tag %h",
           ray.ray.tag,
           c,
           expect_ray.ray.ray.tag
           ));
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      clear();
    end else begin
      // Rays accepted
      if (ray_valid && ray_ready) begin
        model_ray_t entry;
        entry.ray = ray_data;
        entry.arrival = cycle;
        waiting[ray_data.epoch][list_bin(ray_data)].push_back(entry);
        accepted++;
        if (reference.arrive(
                ray_data.ray, ray_data.epoch, bypass_cfg(list_bin(ray_data))
            ) != list_bin(
                ray_data
            )) begin
          fail($sformatf("reference model refused ray tag %h", ray_data.ray.tag));
        end
      end

      // Releases, in slot order
      for (int s = 0; s < SLOTS; s++) begin
        if (release_valid[s]) release_one(s);
      end

      // Packet beats
      if (pkt_valid && pkt_ready) begin
        keyed_ray_t got;
        int c;
        c   = int'(pkt_data.ray.ctx);
        got = '{ray: pkt_data.ray, bin: pkt_data.bin, epoch: pkt_data.epoch};
        if (pkt_data.sop) begin
          if (packet_left != 0) fail("packet start inside a packet");
          if (aborted_seen[c]) fail($sformatf("packet of context %0d after its aborted rays", c));
          begin
            int size;
            size = start_list(c, key_of(got));
            if (size != int'(pkt_data.count)) begin
              fail($sformatf("packet of %0d rays, list of %0d", pkt_data.count, size));
            end
          end
          packet_left = int'(pkt_data.count);
          packet_ctx  = c;
          packets++;
          packet_rays.delete();
        end
        if (packet_left == 0 || c != packet_ctx) fail("packet beat outside a packet");
        packet_left--;
        if (pkt_data.eop != (packet_left == 0)) fail("end of packet misplaced");
        packet_rays.push_back(pkt_data.ray);
        if (pkt_data.eop) begin
          string why;
          if (!reference.check(
                  pkt_data.ray.ctx, pkt_data.epoch, int'(pkt_data.bin) % BINS, packet_rays, why
              )) begin
            fail($sformatf("reference model: %s", why));
          end
        end
        take_ray(c, got, 1'b1);
        drained++;
      end

      // Aborted results
      if (aborted_valid && aborted_ready) begin
        int c;
        keyed_ray_t got;
        c = int'(aborted_data.ctx);
        if (aborted_data.status != ST_ABORTED || aborted_data.inst_id != INST_NONE ||
            aborted_data.t != '0 || aborted_data.u != '0 || aborted_data.v != '0 ||
            aborted_data.prim_id != '0 || aborted_data.front_face || aborted_data.rsvd != '0) begin
          fail("aborted result fields");
        end
        if (!abort_history[0][c] && !abort_history[1][c]) begin
          fail($sformatf("aborted result of context %0d, which is not aborting", c));
        end
        aborted_seen[c] = 1'b1;
        if (aborted_left[c] == 0) begin
          int key;
          key = key_of_tag(c, aborted_data.tag);
          if (key < 0) fail("aborted ray without a released list");
          else aborted_left[c] = start_list(c, key);
        end
        aborted_left[c]--;
        if (!reference.drop(aborted_data.ctx, aborted_data.tag)) begin
          fail($sformatf("reference model does not hold aborted tag %h", aborted_data.tag));
        end
        got = '0;
        got.ray.tag = aborted_data.tag;
        got.epoch = aborted_data.epoch;
        take_ray(c, got, 1'b0);
        aborted_count++;
      end

      // No list stays in its bin past its age limit plus the margin; the worst overshoot also
      // counts lists still waiting
      for (int e = 0; e < 2; e++) begin
        for (int b = 0; b < BINS; b++) begin
          if (waiting[e][b].size() != 0 && cycle - waiting[e][b][0].arrival - limit_of(
                  waiting[e][b][0].ray
              ) > worst_overshoot) begin
            worst_overshoot = cycle - waiting[e][b][0].arrival - limit_of(waiting[e][b][0].ray);
          end
          if (waiting[e][b].size() != 0 && cycle - waiting[e][b][0].arrival > limit_of(
                  waiting[e][b][0].ray
              ) + AGE_MARGIN) begin
            fail($sformatf(
                 "list of bin %0d epoch %0d is %0d cycles old, limit %0d",
                 b,
                 e,
                 cycle - waiting[e][b][0].arrival,
                 limit_of(
                     waiting[e][b][0].ray
                 )
                 ));
            waiting[e][b][0].arrival = cycle;
          end
        end
      end

      // Commands and history
      for (int c = 0; c < NUM_CTX; c++) begin
        if (flush[c]) flush_cycle[c] = cycle;
        if (commit[c]) begin
          commit_cycle[c] = cycle;
          commit_epoch[c] = epoch[c];
        end
        if (!abort[c]) aborted_seen[c] = 1'b0;
      end
      for (int h = HISTORY - 1; h > 0; h--) begin
        open_history[h]  = open_history[h-1];
        abort_history[h] = abort_history[h-1];
      end
      open_history[0]  = open_count();
      abort_history[0] = abort;

      // An offer is the size of the context's next packet, so it holds until that packet starts,
      // and only a context with a released list offers
      for (int c = 0; c < NUM_CTX; c++) begin
        if (head_count[c] != '0) begin
          if (released_size[c].size() == 0) begin
            fail($sformatf("head count %0d for context %0d with no list released", head_count[c], c
                 ));
          end
          if (offered[c] != 0 && offered[c] != int'(head_count[c])) begin
            fail($sformatf(
                 "head count of context %0d changed from %0d to %0d with no packet",
                 c,
                 offered[c],
                 head_count[c]
                 ));
          end
          offered[c] = int'(head_count[c]);
        end
      end
    end
  end

  // Outputs stay quiet in reset
  always @(posedge clk) begin
    if (!rst_n && (ray_ready || pkt_valid || aborted_valid || head_count != '0)) begin
      fail("a port is active in reset");
    end
  end

endmodule
