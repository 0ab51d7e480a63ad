// Bin manager checker
`ifndef SYNTHESIS
module bhr_bin_chk
  import bhr_pkg::*;
  import bhr_bin_pkg::*;
#(
    parameter int DEPTH = STORE_DEPTH_FULL,
    parameter int BINS = NUM_BINS_FULL,
    parameter int RELEASES = 2,
    localparam int INDEX_W = $clog2(DEPTH),
    localparam int LISTS = 2 * BINS,
    localparam int LIST_W = $clog2(LISTS),
    localparam int SLOTS = RELEASES + 1
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic in_ready,
    input logic store_ready,

    input logic                                write_valid,
    input logic  [INDEX_W-1:0]                 alloc_entry,
    input word_t                               write_word,
    input logic                                list_opened,
    input logic  [ LIST_W-1:0]                 intake_list,
    input logic                                append_valid,
    input logic  [INDEX_W-1:0]                 append_entry,
    input logic  [INDEX_W-1:0]                 append_next,
    input logic  [NUM_CTX-1:0][1:0][AGE_W-1:0] age_limit,

    input logic    [SLOTS-1:0]                  release_valid,
    input logic    [SLOTS-1:0][      CTX_W-1:0] release_ctx,
    input logic    [SLOTS-1:0][    INDEX_W-1:0] release_head,
    input logic    [SLOTS-1:0][    INDEX_W-1:0] release_tail,
    input logic    [SLOTS-1:0][PKT_COUNT_W-1:0] release_count,
    input logic    [SLOTS-1:0][     LIST_W-1:0] release_list,
    input reason_e [SLOTS-1:0]                  release_reason,
    input logic                                 due_overflow,
    input logic                                 order_overflow,
    input logic                                 intake_wait,

    input logic               decide,
    input logic [  CTX_W-1:0] decide_ctx,
    input logic [INDEX_W-1:0] decide_entry,
    input logic               decide_sop,

    input logic [  SLOTS-1:0] link_release,
    input logic [  SLOTS-1:0] link_join,
    input logic               read_valid,
    input logic [INDEX_W-1:0] read_entry,

    input logic [      1:0][INDEX_W-1:0] free_count,
    input logic [INDEX_W:0]              used,
    input logic [INDEX_W:0]              open_rays,

    input logic     pkt_valid,
    input logic     pkt_ready,
    input pkt_ray_t pkt_data,
    input logic     aborted_valid,
    input logic     aborted_ready,
    input hit_t     aborted_data
);

  localparam int KEYS = NUM_CTX * 2 * (1 << BIN_W);

  // Rays released after a packet that may leave ahead of it: the store's rays, which bound those
  // released while the packet's waiting groups are open, and one drain window of rays refilled
  localparam int PASSED_MAX = 2 * DEPTH;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_LISTED,
    ENTRY_CHAINED,
    ENTRY_DRAINING
  } entry_state_e;

  // Shadow of the store, updated at each edge from the events of the cycle before it
  entry_state_e entry_state        [  DEPTH];
  int           entry_key          [  DEPTH];
  longint       entry_seq          [  DEPTH];
  int           list_entries       [  LISTS] [$];
  int           list_owner         [  LISTS];
  longint       list_arrival       [  LISTS];
  longint       list_limit         [  LISTS];
  int           chain_entries      [NUM_CTX] [$];
  int           waiting_size       [NUM_CTX] [$];
  int           waiting_list       [NUM_CTX] [$];
  int           waiting_group      [NUM_CTX] [$];
  int           waiting_passed     [NUM_CTX] [$];
  int           started_group      [NUM_CTX];
  int           groups;
  int           linking_list       [  SLOTS] [$];
  int           linking_entries    [  SLOTS] [$];
  int           linking_ctx        [  SLOTS] [$];
  int           worst_passed;
  logic         link_ok;
  logic         passed_ok;
  longint       arrivals           [      $];
  longint       last_seq           [   KEYS];
  longint       cycle;
  longint       seq;

  // Mirrors sampled by the properties
  int           free_shadow        [      2];
  int           listed_total;
  int           listed_last;
  int           chained_total;
  int           draining_total;
  int           chain_front        [NUM_CTX];
  int           packet_key;
  int           packet_left;
  logic         age_ok;
  longint       worst_over;
  logic         alloc_free_ok;
  logic         append_ok;
  logic         release_ok;
  logic         order_ok;
  logic         packet_ok;
  logic         read_ok;
  int           last_decided;
  logic         last_decided_valid;

  // Check from the first reset on. The shadow starts at a reset, and a random start of the top's
  // reset register lets the store take one step from unknown state before it. As a 2-state
  // variable, reset_seen starts at 0.
  bit           reset_seen;
  logic         checking;

  assign checking = rst_n && reset_seen;

  function automatic int key_of(word_t word);
    return (int'(word.ray.ctx) * 2 + int'(word.epoch)) * (1 << BIN_W) + int'(word.bin);
  endfunction

  task automatic reset_shadow();
    for (int e = 0; e < DEPTH; e++) entry_state[e] = ENTRY_FREE;
    for (int l = 0; l < LISTS; l++) list_entries[l].delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      chain_entries[c].delete();
      waiting_size[c].delete();
      waiting_list[c].delete();
      waiting_group[c].delete();
      waiting_passed[c].delete();
      started_group[c] = -1;
      chain_front[c]   = -1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      linking_list[s].delete();
      linking_entries[s].delete();
      linking_ctx[s].delete();
    end
    groups = 0;
    for (int k = 0; k < KEYS; k++) last_seq[k] = -1;
    arrivals.delete();
    free_shadow[0] = DEPTH / 2;
    free_shadow[1] = DEPTH / 2;
    listed_total = 0;
    chained_total = 0;
    draining_total = 0;
    packet_left = 0;
    packet_key = -1;
    last_decided_valid = 1'b0;
    seq = 0;
  endtask

  task automatic move_to_chain(int slot);
    int l;
    int c;
    l = int'(release_list[slot]);
    c = int'(release_ctx[slot]);
    if (list_entries[l].size() != int'(release_count[slot]) || list_entries[l].size() == 0 ||
        list_entries[l][0] != int'(release_head[slot]) ||
        list_entries[l][$] != int'(release_tail[slot]) || list_owner[l] != c) begin
      release_ok = 1'b0;
      $error("release of list %0d: count %0d head %0d tail %0d ctx %0d, shadow %0d entries", l,
             release_count[slot], release_head[slot], release_tail[slot], c,
             list_entries[l].size());
    end
    linking_list[slot].push_back(l);
    linking_ctx[slot].push_back(c);
    linking_entries[slot].push_back(list_entries[l].size());
    for (int i = 0; i < list_entries[l].size(); i++) begin
      entry_state[list_entries[l][i]] = ENTRY_CHAINED;
      linking_entries[slot].push_back(list_entries[l][i]);
    end
    listed_total -= list_entries[l].size();
    chained_total += list_entries[l].size();
    list_entries[l].delete();
  endtask

  // Place a release of the cycle before in its chain. A joining packet goes behind the last waiting
  // packet of its list, which must belong to a group that the drain has not started, and every
  // packet behind it counts the rays that passed it.
  task automatic link_to_chain(int slot);
    int l;
    int c;
    int n;
    int at;
    int position;
    int group;
    if (linking_list[slot].size() == 0) begin
      link_ok = 1'b0;
      $error("slot %0d links a release that was not made", slot);
      return;
    end
    l = linking_list[slot].pop_front();
    c = linking_ctx[slot].pop_front();
    n = linking_entries[slot].pop_front();
    at = waiting_size[c].size();
    group = groups;
    if (link_join[slot]) begin
      at = -1;
      for (int i = 0; i < waiting_list[c].size(); i++) begin
        if (waiting_list[c][i] == l) at = i;
      end
      if (at < 0 || waiting_group[c][at] == started_group[c]) begin
        link_ok = 1'b0;
        $error("release of list %0d joins no waiting group of context %0d", l, c);
        at = waiting_size[c].size();
      end else begin
        group = waiting_group[c][at];
        at++;
      end
    end
    if (group == groups) groups++;
    position = chain_entries[c].size();
    for (int i = at; i < waiting_size[c].size(); i++) begin
      position -= waiting_size[c][i];
      waiting_passed[c][i] += n;
      if (waiting_passed[c][i] > worst_passed) worst_passed = waiting_passed[c][i];
      if (waiting_passed[c][i] > PASSED_MAX) begin
        passed_ok = 1'b0;
        $error("a packet of list %0d was passed by %0d rays", waiting_list[c][i],
               waiting_passed[c][i]);
      end
    end
    for (int i = 0; i < n; i++) begin
      chain_entries[c].insert(position + i, linking_entries[slot].pop_front());
    end
    waiting_size[c].insert(at, n);
    waiting_list[c].insert(at, l);
    waiting_group[c].insert(at, group);
    waiting_passed[c].insert(at, 0);
  endtask

  task automatic add_entry();
    int l;
    int e;
    l = int'(intake_list);
    e = int'(alloc_entry);
    if (entry_state[e] != ENTRY_FREE) begin
      alloc_free_ok = 1'b0;
      $error("entry %0d allocated while not free", e);
    end
    if (list_opened != (list_entries[l].size() == 0)) begin
      append_ok = 1'b0;
      $error("list %0d opened %b with %0d shadow entries", l, list_opened, list_entries[l].size());
    end
    if (!list_opened && (!append_valid || list_entries[l].size() == 0 ||
                         int'(append_entry) != list_entries[l][$] || int'(append_next) != e)) begin
      append_ok = 1'b0;
      $error("append of entry %0d after %0d does not extend list %0d", e, append_entry, l);
    end
    if (list_opened) begin
      list_owner[l]   = int'(write_word.ray.ctx);
      list_arrival[l] = arrivals.size() != 0 ? arrivals[0] : cycle;
      list_limit[l]   = longint'(age_limit[write_word.ray.ctx][write_word.epoch]);
    end
    if (arrivals.size() != 0) void'(arrivals.pop_front());
    list_entries[l].push_back(e);
    entry_state[e] = ENTRY_LISTED;
    entry_key[e]   = key_of(write_word);
    entry_seq[e]   = seq++;
    free_shadow[e/(DEPTH/2)]--;
    listed_total++;
  endtask

  // Replay the cycle's events in their order, which takes blocking updates of the shadow
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    alloc_free_ok = 1'b1;
    append_ok = 1'b1;
    release_ok = 1'b1;
    link_ok = 1'b1;
    passed_ok = 1'b1;
    order_ok = 1'b1;
    packet_ok = 1'b1;
    read_ok = 1'b1;
    age_ok = 1'b1;
    listed_last = listed_total;
    if (!rst_n) begin
      reset_seen = 1'b1;
      cycle = 0;
      worst_over = -1;
      worst_passed = 0;
      reset_shadow();
    end else if (reset_seen) begin
      cycle++;
      if (in_valid && in_ready) arrivals.push_back(cycle);

      // Free the entry read in this cycle
      if (read_valid) begin
        if (!last_decided_valid || int'(read_entry) != last_decided ||
            entry_state[read_entry] != ENTRY_DRAINING) begin
          read_ok = 1'b0;
          $error("read of entry %0d that was not decided last", read_entry);
        end
        entry_state[read_entry] = ENTRY_FREE;
        free_shadow[read_entry[INDEX_W-1]]++;
        draining_total--;
      end

      // Intake: a joining ray belongs to any release of its list, an opening ray comes after them
      if (write_valid && !list_opened) add_entry();
      for (int s = 0; s < SLOTS; s++) begin
        if (release_valid[s]) move_to_chain(s);
      end
      if (write_valid && list_opened) add_entry();

      // Drain decisions take the front of their chain in order
      last_decided_valid = decide;
      if (decide) begin
        int e;
        int c;
        e = int'(decide_entry);
        c = int'(decide_ctx);
        last_decided = e;
        if (chain_entries[c].size() == 0 || chain_entries[c][0] != e ||
            entry_state[e] != ENTRY_CHAINED) begin
          packet_ok = 1'b0;
          $error("decision of entry %0d is not the front of chain %0d", e, c);
        end else begin
          void'(chain_entries[c].pop_front());
        end
        if (decide_sop != (packet_left == 0)) begin
          packet_ok = 1'b0;
          $error("packet start %b with %0d rays left", decide_sop, packet_left);
        end
        if (decide_sop) begin
          packet_left = 0;
          if (waiting_size[c].size() != 0) begin
            packet_left = waiting_size[c].pop_front();
            void'(waiting_list[c].pop_front());
            started_group[c] = waiting_group[c].pop_front();
            void'(waiting_passed[c].pop_front());
          end
          packet_key = entry_key[e];
        end
        if (entry_key[e] != packet_key) begin
          packet_ok = 1'b0;
          $error("entry %0d mixes context, epoch or bin into its packet", e);
        end
        if (entry_seq[e] <= last_seq[entry_key[e]]) begin
          order_ok = 1'b0;
          $error("entry %0d leaves its bin out of arrival order", e);
        end
        last_seq[entry_key[e]] = entry_seq[e];
        packet_left--;
        entry_state[e] = ENTRY_DRAINING;
        chained_total--;
        draining_total++;
      end

      // Releases of the cycle before enter their chains after the decisions of this cycle
      for (int s = 0; s < SLOTS; s++) begin
        if (link_release[s]) link_to_chain(s);
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (linking_list[s].size() > int'(release_valid[s])) begin
          link_ok = 1'b0;
          $error("the release of slot %0d was never linked", s);
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        chain_front[c] = chain_entries[c].size() != 0 ? chain_entries[c][0] : -1;
      end

      // Open lists are within their age bound
      for (int l = 0; l < LISTS; l++) begin
        if (list_entries[l].size() != 0 && cycle + 1 - list_arrival[l] - list_limit[l] > worst_over) begin
          worst_over = cycle + 1 - list_arrival[l] - list_limit[l];
        end
        if (list_entries[l].size() != 0 &&
            cycle + 1 - list_arrival[l] > list_limit[l] + longint'(AGE_MARGIN)) begin
          age_ok = 1'b0;
          $error("list %0d is %0d cycles old with age limit %0d", l, cycle + 1 - list_arrival[l],
                 list_limit[l]);
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Store accounting
  a_free_bank0 :
  assert property (@(posedge clk) disable iff (!checking)
      store_ready |-> int'(free_count[0]) == free_shadow[0])
  else $error("bank 0 has %0d free entries, shadow %0d", free_count[0], free_shadow[0]);

  a_free_bank1 :
  assert property (@(posedge clk) disable iff (!checking)
      store_ready |-> int'(free_count[1]) == free_shadow[1])
  else $error("bank 1 has %0d free entries, shadow %0d", free_count[1], free_shadow[1]);

  a_accounting :
  assert property (@(posedge clk) disable iff (!checking)
      store_ready |-> int'(free_count[0]) + int'(free_count[1]) + listed_total + chained_total + draining_total ==
      DEPTH)
  else
    $error(
        "free %0d + listed %0d + chained %0d + draining %0d is not the store size",
        int'(free_count[0]) + int'(free_count[1]),
        listed_total,
        chained_total,
        draining_total
    );

  a_used :
  assert property (@(posedge clk) disable iff (!checking)
      store_ready |-> int'(used) == listed_total + chained_total + draining_total)
  else $error("used %0d does not match the shadow", used);

  // The watermark's count is the listed rays, a cycle late
  a_open_rays :
  assert property (@(posedge clk) disable iff (!checking)
      store_ready |-> int'(open_rays) == listed_last)
  else $error("open ray count %0d, shadow %0d", open_rays, listed_last);

  // Exclusive ownership of entries, list lengths, order and packets
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!checking) ##1 alloc_free_ok)
  else $error("an entry was allocated twice");

  a_append :
  assert property (@(posedge clk) disable iff (!checking) ##1 append_ok)
  else $error("an append broke its list");

  a_release :
  assert property (@(posedge clk) disable iff (!checking) ##1 release_ok)
  else $error("a release differs from its list");

  a_link :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 link_ok)
  else $error("a release joined a group that was not waiting");

  a_passed :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 passed_ok)
  else $error("a packet was passed by more than %0d rays", PASSED_MAX);

  a_order :
  assert property (@(posedge clk) disable iff (!checking) ##1 order_ok)
  else $error("a bin lost arrival order");

  a_packet :
  assert property (@(posedge clk) disable iff (!checking) ##1 packet_ok)
  else $error("a packet broke its chain or mixed keys");

  a_read :
  assert property (@(posedge clk) disable iff (!checking) ##1 read_ok)
  else $error("a store read was not the last decision");

  // Report the oldest any list grew past its age limit since the last reset, for the age-bound tests
  final begin
    if (worst_over >= 0) begin
      $display("bin checker: worst age overshoot %0d cycles (bound %0d)", worst_over, AGE_MARGIN);
    end else begin
      $display("bin checker: no list reached its age limit");
    end
    $display("bin checker: most rays released later that left ahead of a packet %0d (bound %0d)",
             worst_passed, PASSED_MAX);
  end

  a_age_bound :
  assert property (@(posedge clk) disable iff (!checking) ##1 age_ok)
  else $error("a list stayed past its age limit plus %0d cycles", AGE_MARGIN);

  a_decide_front :
  assert property (@(posedge clk) disable iff (!checking)
      decide |-> int'(decide_entry) == chain_front[decide_ctx])
  else $error("decision of entry %0d, chain front %0d", decide_entry, chain_front[decide_ctx]);

  // Release slots and queues
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    for (genvar t = s + 1; t < SLOTS; t++) begin : g_other
      a_distinct_lists :
      assert property (@(posedge clk) disable iff (!checking)
          release_valid[s] && release_valid[t] |-> release_list[s] != release_list[t])
      else $error("slots %0d and %0d release list %0d together", s, t, release_list[s]);
    end

    if (s == SLOTS - 1) begin : g_intake
      a_intake_reason :
      assert property (@(posedge clk) disable iff (!checking)
          release_valid[s] |-> release_reason[s] inside {REASON_AGE, REASON_ABORT,
                                                          REASON_THRESHOLD, REASON_CONFLICT})
      else $error("intake release for reason %0d", release_reason[s]);
    end else begin : g_picked
      a_picked_reason :
      assert property (@(posedge clk) disable iff (!checking)
          release_valid[s] |-> !(release_reason[s] inside {REASON_THRESHOLD, REASON_CONFLICT}))
      else $error("picked release for reason %0d", release_reason[s]);
    end

    a_release_size :
    assert property (@(posedge clk) disable iff (!checking)
        release_valid[s] |-> release_count[s] != '0 && 32'(release_count[s]) <= PACKET_MAX)
    else $error("release of %0d rays", release_count[s]);
  end

  a_due_queue :
  assert property (@(posedge clk) disable iff (!checking) !due_overflow)
  else $error("deadline queue overflow");

  a_order_queue :
  assert property (@(posedge clk) disable iff (!checking) !order_overflow)
  else $error("opening order queue overflow");

  // A ray is taken only with a store entry for it, so the intake waits only for the free lists'
  // read latency or a bank held by the drain
  localparam int INTAKE_WAIT_MAX = 8;

  int intake_waited;

  always @(posedge clk) begin
    if (!rst_n || !intake_wait) intake_waited <= 0;
    else intake_waited <= intake_waited + 1;
  end

  a_intake_wait :
  assert property (@(posedge clk) disable iff (!checking) intake_waited <= INTAKE_WAIT_MAX)
  else $error("the intake has waited %0d cycles for a store entry", intake_waited);

  // Port handshakes
  a_pkt_stable :
  assert property (@(posedge clk) disable iff (!checking)
      pkt_valid && !pkt_ready |=> pkt_valid && $stable(
      pkt_data
  ))
  else $error("packet beat changed before it was taken");

  a_aborted_stable :
  assert property (@(posedge clk) disable iff (!checking)
      aborted_valid && !aborted_ready |=> aborted_valid && $stable(
      aborted_data
  ))
  else $error("aborted result changed before it was taken");

  a_pkt_count :
  assert property (@(posedge clk) disable iff (!checking)
      pkt_valid |-> pkt_data.count != '0 && 32'(pkt_data.count) <= PACKET_MAX)
  else $error("packet count %0d", pkt_data.count);

  a_known :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown(
      {write_valid, release_valid, decide, read_valid, pkt_valid, aborted_valid}
  ))
  else $error("unknown control");

endmodule

bind bhr_bin bhr_bin_chk #(
    .DEPTH   (DEPTH),
    .BINS    (BINS),
    .RELEASES(RELEASES)
) u_bin_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (ray_in.valid),
    .in_ready      (ray_in.ready),
    .store_ready   (store_ready),
    .write_valid   (write_valid),
    .alloc_entry   (alloc_entry),
    .write_word    (write_word),
    .list_opened   (list_opened),
    .intake_list   (intake_list),
    .append_valid  (append_valid),
    .append_entry  (append_entry),
    .append_next   (append_next),
    .age_limit     (age_limit),
    .release_valid (release_valid),
    .release_ctx   (release_ctx),
    .release_head  (release_head),
    .release_tail  (release_tail),
    .release_count (release_count),
    .release_list  (release_list),
    .release_reason(release_reason),
    .due_overflow  (due_overflow),
    .order_overflow(order_overflow),
    .intake_wait   (intake_wait),
    .decide        (decide),
    .decide_ctx    (decide_ctx),
    .decide_entry  (decide_entry),
    .decide_sop    (decide_sop),
    .link_release  (link_release),
    .link_join     (link_join),
    .read_valid    (read_valid),
    .read_entry    (read_entry),
    .free_count    (free_count),
    .used          (used),
    .open_rays     (open_rays),
    .pkt_valid     (pkt.valid),
    .pkt_ready     (pkt.ready),
    .pkt_data      (pkt.data),
    .aborted_valid (aborted.valid),
    .aborted_ready (aborted.ready),
    .aborted_data  (aborted.data)
);
`endif
