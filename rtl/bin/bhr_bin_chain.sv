// Release chains and packet drain
module bhr_bin_chain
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

    // Writes to the link arrays
    input logic               append_valid,
    input logic [INDEX_W-1:0] append_entry,
    input logic [INDEX_W-1:0] append_next,

    // Releases in chain order
    input logic [SLOTS-1:0]                  release_valid,
    input logic [SLOTS-1:0][      CTX_W-1:0] release_ctx,
    input logic [SLOTS-1:0][    INDEX_W-1:0] release_head,
    input logic [SLOTS-1:0][    INDEX_W-1:0] release_tail,
    input logic [SLOTS-1:0][PKT_COUNT_W-1:0] release_count,
    input logic [SLOTS-1:0][     LIST_W-1:0] release_list,

    input logic [NUM_CTX-1:0] abort,
    input logic               intake_wait,

    // Store reads
    output logic                read_valid,
    output logic  [INDEX_W-1:0] read_entry,
    input  word_t               read_word,

    // Packet port
    output logic     [NUM_CTX-1:0][PKT_COUNT_W-1:0] head_count,
    input  logic     [NUM_CTX-1:0]                  take,
    output logic                                    pkt_valid,
    input  logic                                    pkt_ready,
    output pkt_ray_t                                pkt_data,

    // Rays of aborted contexts
    output logic aborted_valid,
    input  logic aborted_ready,
    output hit_t aborted_data,

    // Drain decisions, for the checker
    output logic               decide,
    output logic [  CTX_W-1:0] decide_ctx,
    output logic [INDEX_W-1:0] decide_entry,
    output logic               decide_sop,

    // Links of the releases of the cycle before, and which joined a waiting group
    output logic [SLOTS-1:0] link_release,
    output logic [SLOTS-1:0] link_join,

    output logic perf_packet
);

  // Four beats cover the loop from a decision through the store read to the port and back
  localparam int OUT_DEPTH = 4;
  localparam int OUT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [INDEX_W-1:0] entry_t;
  typedef logic [PKT_COUNT_W-1:0] count_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    count_t           size;
    logic             sop;
    logic             eop;
    logic             to_abort;
  } meta_t;

  typedef struct packed {
    word_t word;
    meta_t meta;
  } beat_t;

  // Next pointers and the packet size beside each packet's first entry
  entry_t [  DEPTH-1:0]            next_ptr;
  count_t [  DEPTH-1:0]            link_size;

  // Chains
  logic   [NUM_CTX-1:0]            chain_valid;
  entry_t [NUM_CTX-1:0]            chain_head;
  entry_t [NUM_CTX-1:0]            chain_tail;
  count_t [NUM_CTX-1:0]            chain_size;

  // Packet being drained
  logic                            active;
  logic   [  CTX_W-1:0]            active_ctx;
  count_t                          remaining;
  count_t                          size;
  logic                            first;
  logic                            to_abort;
  logic   [  OUT_W-1:0]            outstanding;
  logic   [NUM_CTX-1:0][OUT_W-1:0] pending;

  entry_t                          current;
  entry_t                          following;
  count_t                          following_size;
  logic                            at_tail;
  logic                            last;
  logic                            finishing;
  logic                            pop;
  beat_t                           out_beat;
  logic                            out_valid;

  // Appends one cycle late, so that the list lookup does not reach the array's write decoders
  logic                            append_q;
  entry_t                          append_entry_q;
  entry_t                          append_next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      append_q <= 1'b0;
    end else begin
      append_q <= append_valid;
    end
  end

  always_ff @(posedge clk) begin
    append_entry_q <= append_entry;
    append_next_q  <= append_next;
  end

  // Skip one decision after the drain's read took the only bank with a free entry from a waiting
  // intake, so that the intake waits at most a few cycles
  logic yield_q;

  always_ff @(posedge clk) begin
    if (!rst_n) yield_q <= 1'b0;
    else yield_q <= intake_wait && read_valid;
  end

  assign current = chain_head[active_ctx];
  assign at_tail = current == chain_tail[active_ctx];
  assign last = remaining == count_t'(1);
  assign decide = active && (32'(outstanding) < OUT_DEPTH) && !yield_q;
  assign finishing = decide && last;

  // Releases enter the chains one cycle late, behind a register, so that the list reads of the
  // release stage do not reach the next-pointer write decoders. The drain therefore reads a late
  // append two cycles after the list's release at the earliest, once it is written.
  logic   [SLOTS-1:0]             release_valid_q;
  logic   [SLOTS-1:0][ CTX_W-1:0] release_ctx_q;
  entry_t [SLOTS-1:0]             release_head_q;
  entry_t [SLOTS-1:0]             release_tail_q;
  count_t [SLOTS-1:0]             release_count_q;
  logic   [SLOTS-1:0][LIST_W-1:0] release_list_q;

  always_ff @(posedge clk) begin
    if (!rst_n) release_valid_q <= '0;
    else release_valid_q <= release_valid;
  end

  always_ff @(posedge clk) begin
    release_ctx_q   <= release_ctx;
    release_head_q  <= release_head;
    release_tail_q  <= release_tail;
    release_count_q <= release_count;
    release_list_q  <= release_list;
  end

  assign decide_ctx   = active_ctx;
  assign decide_entry = current;
  assign decide_sop   = first;

  // Offer a context's next packet only once its previous packet has left the port
  logic [NUM_CTX-1:0] busy;
  logic [NUM_CTX-1:0] request;
  logic [NUM_CTX-1:0] grant;
  logic               can_pick;
  logic               pick;
  logic [  CTX_W-1:0] pick_ctx;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_offer
    assign busy[c] = (active && active_ctx == CTX_W'(c)) || (pending[c] != '0);
    assign head_count[c] = (rst_n && chain_valid[c] && !busy[c] && !abort[c]) ? chain_size[c] : '0;
    assign request[c] = can_pick && chain_valid[c] && !busy[c] && (abort[c] || take[c]);
  end

  assign can_pick = !active || finishing;
  assign pick = request != '0;

  bhr_rr_arb #(
      .N(NUM_CTX)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(1'b1),
      .grant  (grant)
  );

  always_comb begin
    pick_ctx = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (grant[c]) pick_ctx = CTX_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (pick) begin
      active <= 1'b1;
    end else if (finishing) begin
      active <= 1'b0;
    end
  end

  // Aborted contexts drain to the result stream, decided when the packet starts
  always_ff @(posedge clk) begin
    if (pick) begin
      active_ctx <= pick_ctx;
      remaining  <= chain_size[pick_ctx];
      size       <= chain_size[pick_ctx];
      first      <= 1'b1;
      to_abort   <= abort[pick_ctx];
    end else if (decide) begin
      remaining <= remaining - 1'b1;
      first     <= 1'b0;
    end
  end

  // Waiting groups, one per list, of the packets of that list that wait together in a chain.
  // A group is open from its first packet until the drain picks that packet, or until the drain
  // has decided WINDOW rays since, whichever comes first.
  localparam int WINDOW = DEPTH;

  logic   [  LISTS-1:0]             group_open;
  logic   [  LISTS-1:0][ CTX_W-1:0] group_ctx;
  entry_t [  LISTS-1:0]             group_first;
  entry_t [  LISTS-1:0]             group_tail;
  entry_t [  LISTS-1:0]             follow_head;
  count_t [  LISTS-1:0]             follow_size;
  logic   [NUM_CTX-1:0]             tail_group_valid;
  logic   [NUM_CTX-1:0][LIST_W-1:0] tail_group;

  // Count drained rays for the window
  logic   [INDEX_W-1:0]             window_count;
  logic                             window_end;

  always_ff @(posedge clk) begin
    if (!rst_n) window_count <= '0;
    else if (decide) window_count <= window_count + 1'b1;
  end

  assign window_end = decide && (window_count == INDEX_W'(WINDOW - 1));

  // Read each release's group record a cycle ahead, with the link cycle's own updates of that
  // record, so that no record multiplexer sits in front of the link arrays' write decoders. A
  // group that closes in that cycle reads as closed even when a release reopens it.
  logic   [LISTS-1:0]            group_close;
  logic   [SLOTS-1:0]            record_open_q;
  logic   [SLOTS-1:0][CTX_W-1:0] record_ctx_q;
  entry_t [SLOTS-1:0]            record_tail_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      record_open_q[s] <= group_open[release_list[s]] && !group_close[release_list[s]];
      record_ctx_q[s]  <= group_ctx[release_list[s]];
      record_tail_q[s] <= group_tail[release_list[s]];
      for (int r = 0; r < SLOTS; r++) begin
        if (release_valid_q[r] && release_list_q[r] == release_list[s]) begin
          record_open_q[s] <= !group_close[release_list[s]];
          record_ctx_q[s]  <= release_ctx_q[r];
          record_tail_q[s] <= release_tail_q[r];
        end
      end
    end
  end

  // Link and follower writes, decided in the link cycle and written in the next
  localparam int WRITES = 2 * SLOTS;

  logic   [ WRITES-1:0]             write_valid;
  entry_t [ WRITES-1:0]             write_entry;
  entry_t [ WRITES-1:0]             write_next;
  count_t [ WRITES-1:0]             write_size;
  logic   [ WRITES-1:0]             write_valid_q;
  entry_t [ WRITES-1:0]             write_entry_q;
  logic   [  SLOTS-1:0][ SLOTS-1:0] carry_from_q;
  entry_t [  SLOTS-1:0]             carry_head_q;
  count_t [  SLOTS-1:0]             carry_size_q;

  logic   [  SLOTS-1:0]             follow_valid_q;
  logic   [  SLOTS-1:0][LIST_W-1:0] follow_group_q;
  entry_t [  SLOTS-1:0]             linked_head_q;
  count_t [  SLOTS-1:0]             linked_count_q;

  // Read the record context of each chain's tail group from registers, ahead of the slots. A slot
  // needs it only while no earlier slot has moved that tail group in this cycle.
  logic   [NUM_CTX-1:0][ CTX_W-1:0] tail_group_ctx;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_tail_group
    assign tail_group_ctx[c] = group_ctx[tail_group[c]];
  end

  // Place each release behind its open group, or at the chain's end as a new group
  logic   [  SLOTS-1:0]             link_valid;
  entry_t [  SLOTS-1:0]             link_entry;
  logic   [  SLOTS-1:0]             carry_valid;
  entry_t [  SLOTS-1:0]             carry_head;
  count_t [  SLOTS-1:0]             carry_size;
  logic   [  SLOTS-1:0][ SLOTS-1:0] carry_from;
  logic   [  SLOTS-1:0]             joined;
  logic   [  SLOTS-1:0]             behind_valid;
  logic   [  SLOTS-1:0][LIST_W-1:0] behind_group;
  logic   [NUM_CTX-1:0]             valid_next;
  entry_t [NUM_CTX-1:0]             head_next;
  entry_t [NUM_CTX-1:0]             tail_next;
  count_t [NUM_CTX-1:0]             size_next;
  logic   [NUM_CTX-1:0]             tail_group_valid_next;
  logic   [NUM_CTX-1:0][LIST_W-1:0] tail_group_next;

  always_comb begin
    logic [NUM_CTX-1:0] empty;
    logic [NUM_CTX-1:0] tail_fresh;
    logic [NUM_CTX-1:0] tail_seen;
    logic               tail_kept;
    logic [  SLOTS-1:0] first_tail;
    logic [  SLOTS-1:0] first_kept;

    link_valid = '0;
    link_entry = '0;
    carry_valid = '0;
    carry_from = '0;
    joined = '0;
    behind_valid = '0;
    behind_group = '0;
    tail_fresh = '0;
    tail_seen = tail_group_valid;
    tail_kept = 1'b0;

    for (int c = 0; c < NUM_CTX; c++) begin
      logic drained;
      drained = decide && (active_ctx == CTX_W'(c));
      empty[c] = !chain_valid[c] || (drained && at_tail);
      valid_next[c] = !empty[c];
      head_next[c] = drained ? following : chain_head[c];
      tail_next[c] = chain_tail[c];
      size_next[c] = (drained && last) ? following_size : chain_size[c];
      tail_group_valid_next[c] = tail_group_valid[c] && !empty[c];
      tail_group_next[c] = tail_group[c];
    end

    // Read each slot's follower whether or not the slot joins, to keep the slot order off its path
    for (int s = 0; s < SLOTS; s++) begin
      carry_head[s] = follow_head[release_list_q[s]];
      carry_size[s] = follow_size[release_list_q[s]];
      for (int r = 0; r < SLOTS; r++) begin
        if (follow_valid_q[r] && follow_group_q[r] == release_list_q[s]) begin
          carry_head[s] = linked_head_q[r];
          carry_size[s] = linked_count_q[r];
        end
      end
    end

    // Compare each slot with its chain's tail group as the cycle starts, from registers. A slot needs
    // these only while no earlier slot of its context has moved the tail, because a list is released at
    // most once per cycle, so a tail group set in this cycle is never the list of a later slot.
    for (int s = 0; s < SLOTS; s++) begin
      logic [CTX_W-1:0] c;
      c = release_ctx_q[s];
      first_tail[s] = tail_group_valid[c] && tail_group[c] == release_list_q[s];
      first_kept[s] = tail_group_ctx[c] == c;
      for (int r = 0; r < SLOTS; r++) begin
        if (release_valid_q[r] && release_list_q[r] == tail_group[c] && release_ctx_q[r] != c) begin
          first_kept[s] = 1'b0;
        end
      end
    end

    // Follow the slots in order, so that a later slot sees the links of an earlier one. The join and
    // the follower leave out the drain's emptying of the chain to keep it off their paths. A chain
    // that empties has had its groups picked, so none of them is open and a stale follower is
    // never read.
    for (int s = 0; s < SLOTS; s++) begin
      logic [CTX_W-1:0] c;
      logic             at_end;
      c = release_ctx_q[s];
      at_end = 1'b0;
      if (release_valid_q[s]) begin
        joined[s] = record_open_q[s] && record_ctx_q[s] == c;
        at_end = !joined[s] || (!tail_fresh[c] && first_tail[s]);
        for (int r = 0; r < s; r++) begin
          if (behind_valid[r] && behind_group[r] == release_list_q[s]) begin
            carry_from[s] = SLOTS'(1) << r;
          end
        end
        if (empty[c]) begin
          head_next[c] = release_head_q[s];
          size_next[c] = release_count_q[s];
          empty[c] = 1'b0;
        end else begin
          link_valid[s] = 1'b1;
          link_entry[s] = joined[s] ? record_tail_q[s] : tail_next[c];
        end
        if (at_end) begin
          // Give the tail group its follower only while its list still describes it, which fails
          // once the list has opened a group in another context, in this cycle or before
          tail_kept = tail_fresh[c] || first_kept[s];
          if (!joined[s] && tail_seen[c] && tail_kept) begin
            behind_valid[s] = 1'b1;
            behind_group[s] = tail_group_next[c];
          end
          valid_next[c] = 1'b1;
          tail_next[c] = release_tail_q[s];
          tail_group_valid_next[c] = 1'b1;
          tail_group_next[c] = release_list_q[s];
          tail_fresh[c] = 1'b1;
          tail_seen[c] = 1'b1;
        end else begin
          carry_valid[s] = 1'b1;
        end
      end
    end
  end

  assign link_release = release_valid_q;
  assign link_join = joined;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_valid <= '0;
      tail_group_valid <= '0;
    end else begin
      chain_valid <= valid_next;
      tail_group_valid <= tail_group_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    chain_head <= head_next;
    chain_tail <= tail_next;
    chain_size <= size_next;
    tail_group <= tail_group_next;
  end

  // Group state per list
  for (genvar l = 0; l < LISTS; l++) begin : g_group
    logic               start;
    logic               extend;
    logic               follow;
    logic               at_head;
    logic   [CTX_W-1:0] start_ctx;
    entry_t             start_head;
    entry_t             new_tail;
    entry_t             new_follow;
    count_t             new_follow_size;

    always_comb begin
      start = 1'b0;
      extend = 1'b0;
      follow = 1'b0;
      start_ctx = '0;
      start_head = '0;
      new_tail = '0;
      new_follow = '0;
      new_follow_size = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (release_valid_q[s] && release_list_q[s] == LIST_W'(l)) begin
          start = !joined[s];
          extend = joined[s];
          start_ctx = release_ctx_q[s];
          start_head = release_head_q[s];
          new_tail = release_tail_q[s];
        end
        if (follow_valid_q[s] && follow_group_q[s] == LIST_W'(l)) begin
          follow = 1'b1;
          new_follow = linked_head_q[s];
          new_follow_size = linked_count_q[s];
        end
      end
    end

    // Close the group when the drain picks its first packet, a cycle before it can read a link
    assign at_head = chain_valid[group_ctx[l]] && chain_head[group_ctx[l]] == group_first[l];
    assign group_close[l] = (at_head && pick && grant[group_ctx[l]]) || window_end;

    always_ff @(posedge clk) begin
      if (!rst_n) group_open[l] <= 1'b0;
      else if (start) group_open[l] <= 1'b1;
      else if (group_close[l]) group_open[l] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (start) begin
        group_ctx[l]   <= start_ctx;
        group_first[l] <= start_head;
      end
      if (start || extend) group_tail[l] <= new_tail;
      if (follow) begin
        follow_head[l] <= new_follow;
        follow_size[l] <= new_follow_size;
      end
    end
  end

  // Register every link and follower write of the cycle and write them in the next, so that the
  // chain state never drives the arrays' write decoders. Of two writes to one entry the later slot
  // wins, as it would in slot order, so the earlier one is dropped here.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      write_valid[2*s]   = carry_valid[s];
      write_entry[2*s]   = release_tail_q[s];
      write_valid[2*s+1] = link_valid[s];
      write_entry[2*s+1] = link_entry[s];
    end
    for (int w = 0; w < WRITES; w++) begin
      for (int v = w + 1; v < WRITES; v++) begin
        if (write_valid[v] && write_entry[v] == write_entry[w]) write_valid[w] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q  <= '0;
      follow_valid_q <= '0;
    end else begin
      write_valid_q  <= write_valid;
      follow_valid_q <= behind_valid;
    end
  end

  always_ff @(posedge clk) begin
    write_entry_q  <= write_entry;
    carry_from_q   <= carry_from;
    carry_head_q   <= carry_head;
    carry_size_q   <= carry_size;
    follow_group_q <= behind_group;
    linked_head_q  <= release_head_q;
    linked_count_q <= release_count_q;
  end

  // Select the written values from registers. A joining packet whose follower an earlier slot of its
  // cycle appended takes that slot's head, so that the slot order stays off the link cycle's data path.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      write_next[2*s+1] = linked_head_q[s];
      write_size[2*s+1] = linked_count_q[s];
      write_next[2*s]   = carry_head_q[s];
      write_size[2*s]   = carry_size_q[s];
      for (int r = 0; r < s; r++) begin
        if (carry_from_q[s][r]) begin
          write_next[2*s] = linked_head_q[r];
          write_size[2*s] = linked_count_q[r];
        end
      end
    end
  end

  // Read the drain's next pointer through the writes still registered, which land at the end of
  // this cycle. A join decided in the cycle of its group's pick is read here, one cycle after it.
  always_comb begin
    following = next_ptr[current];
    following_size = link_size[current];
    for (int w = 0; w < WRITES; w++) begin
      if (write_valid_q[w] && write_entry_q[w] == current) begin
        following = write_next[w];
        following_size = write_size[w];
      end
    end
  end

  // Link arrays, built as registers with a write per entry because they have several write ports.
  // A link also writes the size of the packet that starts behind the entry, so that the drain reads
  // the next packet's size beside the next pointer.
  for (genvar e = 0; e < DEPTH; e++) begin : g_link
    logic   [WRITES-1:0] hit;
    entry_t              next_value;
    count_t              size_value;

    always_comb begin
      next_value = '0;
      size_value = '0;
      for (int w = 0; w < WRITES; w++) begin
        hit[w] = write_valid_q[w] && write_entry_q[w] == entry_t'(e);
        next_value |= hit[w] ? write_next[w] : '0;
        size_value |= hit[w] ? write_size[w] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (hit != '0) begin
        next_ptr[e]  <= next_value;
        link_size[e] <= size_value;
      end else if (append_q && append_entry_q == entry_t'(e)) begin
        next_ptr[e] <= append_next_q;
      end
    end
  end

  // Store read and beat pipeline
  meta_t meta_read;
  meta_t meta_word;
  logic  word_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      word_valid <= 1'b0;
    end else begin
      read_valid <= decide;
      word_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      read_entry <= current;
      meta_read  <= '{ctx: active_ctx, size: size, sop: first, eop: last, to_abort: to_abort};
    end
    if (read_valid) begin
      meta_word <= meta_read;
    end
  end

  // The credit count keeps the buffer from overfilling, so its ready, count and free are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic              out_in_ready;
  logic  [OUT_W-1:0] out_count;
  logic  [OUT_W-1:0] out_free;
  /* verilator lint_on UNUSEDSIGNAL */

  beat_t             in_beat;

  assign in_beat = '{word: read_word, meta: meta_word};

  bhr_fifo #(
      .T    (beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_valid),
      .in_ready (out_in_ready),
      .in_data  (in_beat),
      .out_valid(out_valid),
      .out_ready(pop),
      .out_data (out_beat),
      .count    (out_count),
      .free     (out_free)
  );

  // Outputs, quiet from the first cycle of a reset
  assign pkt_valid = rst_n && out_valid && !out_beat.meta.to_abort;
  assign aborted_valid = rst_n && out_valid && out_beat.meta.to_abort;
  assign pop = out_beat.meta.to_abort ? aborted_valid && aborted_ready : pkt_valid && pkt_ready;

  assign pkt_data = '{
          ray: out_beat.word.ray,
          epoch: out_beat.word.epoch,
          bin: out_beat.word.bin,
          count: out_beat.meta.size,
          sop: out_beat.meta.sop,
          eop: out_beat.meta.eop
      };

  assign aborted_data = '{
          rsvd: '0,
          epoch: out_beat.word.epoch,
          front_face: 1'b0,
          status: ST_ABORTED,
          ctx: out_beat.word.ray.ctx,
          tag: out_beat.word.ray.tag,
          inst_id: INST_NONE,
          prim_id: '0,
          v: '0,
          u: '0,
          t: '0
      };

  assign perf_packet = pkt_valid && pkt_ready && out_beat.meta.sop;

  // Credits and per-context beats between decision and port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      pending     <= '0;
    end else begin
      outstanding <= outstanding + OUT_W'(decide) - OUT_W'(pop);
      for (int c = 0; c < NUM_CTX; c++) begin
        pending[c] <= pending[c] + OUT_W'(decide && active_ctx == CTX_W'(c)) -
            OUT_W'(pop && out_beat.meta.ctx == CTX_W'(c));
      end
    end
  end

endmodule
