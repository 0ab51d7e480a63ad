// Release chain checks for proofs
module bhr_bin_formal_chain
  import bhr_pkg::*;
#(
    parameter  int DEPTH    = 4,
    parameter  int BINS     = 2,
    parameter  int RELEASES = 1,
    parameter  int CONTEXTS = NUM_CTX,
    localparam int INDEX_W  = $clog2(DEPTH),
    localparam int LISTS    = 2 * BINS,
    localparam int LIST_W   = $clog2(LISTS),
    localparam int SLOTS    = RELEASES + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [SLOTS-1:0]                  release_valid,
    input logic [SLOTS-1:0][      CTX_W-1:0] release_ctx,
    input logic [SLOTS-1:0][    INDEX_W-1:0] release_head,
    input logic [SLOTS-1:0][    INDEX_W-1:0] release_tail,
    input logic [SLOTS-1:0][PKT_COUNT_W-1:0] release_count,
    input logic [SLOTS-1:0][     LIST_W-1:0] release_list,

    input logic [SLOTS-1:0] link_release,
    input logic [SLOTS-1:0] link_join,

    input logic               decide,
    input logic [  CTX_W-1:0] decide_ctx,
    input logic [INDEX_W-1:0] decide_entry,
    input logic               decide_sop,

    input logic [NUM_CTX-1:0]                  chain_valid,
    input logic [NUM_CTX-1:0][    INDEX_W-1:0] chain_head,
    input logic [NUM_CTX-1:0][    INDEX_W-1:0] chain_tail,
    input logic [NUM_CTX-1:0][PKT_COUNT_W-1:0] chain_size,
    input logic [  DEPTH-1:0][    INDEX_W-1:0] next_ptr,
    input logic [  DEPTH-1:0][PKT_COUNT_W-1:0] link_size,

    // Link writes decided in the cycle before, which land at the end of this one
    input logic [2*SLOTS-1:0]                  write_valid,
    input logic [2*SLOTS-1:0][    INDEX_W-1:0] write_entry,
    input logic [2*SLOTS-1:0][    INDEX_W-1:0] write_next,
    input logic [2*SLOTS-1:0][PKT_COUNT_W-1:0] write_size
);

  // Packets waiting per context, at most one per store entry
  localparam int QUEUE = DEPTH;
  localparam int QUEUE_W = $clog2(QUEUE + 1);
  localparam int PASSED_MAX = 2 * DEPTH;
  localparam int PASSED_W = $clog2(PASSED_MAX + 2 * PACKET_MAX + 1);

  typedef logic [INDEX_W-1:0] entry_t;
  typedef logic [PKT_COUNT_W-1:0] count_t;

  typedef struct packed {
    entry_t              head;
    entry_t              tail;
    count_t              size;
    logic [LIST_W-1:0]   list;
    logic [PASSED_W-1:0] passed;
    logic                joined;
  } packet_t;

  // Hold each release a cycle for its link, as the chain does
  logic   [SLOTS-1:0]             linking;
  logic   [SLOTS-1:0][ CTX_W-1:0] linking_ctx;
  entry_t [SLOTS-1:0]             linking_head;
  entry_t [SLOTS-1:0]             linking_tail;
  count_t [SLOTS-1:0]             linking_count;
  logic   [SLOTS-1:0][LIST_W-1:0] linking_list;
  logic   [SLOTS-1:0]             linking_must;
  logic   [SLOTS-1:0]             must_next;

  always_ff @(posedge clk) begin
    if (!rst_n) linking <= '0;
    else linking <= release_valid;
    linking_ctx   <= release_ctx;
    linking_head  <= release_head;
    linking_tail  <= release_tail;
    linking_count <= release_count;
    linking_list  <= release_list;
    linking_must  <= must_next;
  end

  // Chains as packets, the packet being drained, the groups and the window
  packet_t [CONTEXTS-1:0][  QUEUE-1:0] queue;
  logic    [CONTEXTS-1:0][QUEUE_W-1:0] queued;
  logic    [   CTX_W-1:0]              drain_ctx;
  count_t                              drain_left;
  entry_t                              drain_tail;
  logic    [   LISTS-1:0]              group_open;
  logic    [   LISTS-1:0]              group_known;
  logic    [   LISTS-1:0][  CTX_W-1:0] group_ctx;
  entry_t  [   LISTS-1:0]              group_first;
  logic    [ INDEX_W-1:0]              window_count;

  packet_t [CONTEXTS-1:0][  QUEUE-1:0] queue_next;
  logic    [CONTEXTS-1:0][QUEUE_W-1:0] queued_next;
  logic    [   CTX_W-1:0]              drain_ctx_next;
  count_t                              drain_left_next;
  entry_t                              drain_tail_next;
  logic    [   LISTS-1:0]              group_open_next;
  logic    [   LISTS-1:0][  CTX_W-1:0] group_ctx_next;
  entry_t  [   LISTS-1:0]              group_first_next;

  // Results of the cycle's checks
  logic                                front_ok;
  logic                                frame_ok;
  logic                                join_ok;
  logic                                passed_ok;
  logic                                room_ok;
  logic                                join_passes;
  logic                                join_drained;
  logic    [   LISTS-1:0]              group_started;
  logic    [   LISTS-1:0]              closing;
  logic                                must_ok;

  always_comb begin
    queue_next       = queue;
    queued_next      = queued;
    drain_ctx_next   = drain_ctx;
    drain_left_next  = drain_left;
    drain_tail_next  = drain_tail;
    group_open_next  = group_open;
    group_ctx_next   = group_ctx;
    group_first_next = group_first;
    front_ok         = 1'b1;
    frame_ok         = 1'b1;
    join_ok          = 1'b1;
    passed_ok        = 1'b1;
    room_ok          = 1'b1;
    join_passes      = 1'b0;
    join_drained     = 1'b0;
    group_started    = '0;
    must_ok          = 1'b1;
    must_next        = '0;

    // Note which records may close in this cycle: every one at the end of a window, one whose first
    // entry heads its chain, where the drain may pick it, and one not written since the reset, whose
    // stale entry may head a chain
    for (int l = 0; l < LISTS; l++) begin
      closing[l] = (decide && window_count == INDEX_W'(DEPTH - 1)) || !group_known[l];
      if (32'(group_ctx[l]) < CONTEXTS && queued[group_ctx[l]] != '0 &&
          queue[group_ctx[l]][0].head == group_first[l]) begin
        closing[l] = 1'b1;
      end
    end

    // Take the front packet at a packet start, which closes the group it opened
    if (decide && decide_sop) begin
      packet_t front;
      front = queue_next[decide_ctx][0];
      if (drain_left != '0 || queued_next[decide_ctx] == '0 || decide_entry != front.head) begin
        front_ok = 1'b0;
      end
      if (queued_next[decide_ctx] != '0) begin
        for (int i = 0; i < QUEUE - 1; i++) queue_next[decide_ctx][i] = queue_next[decide_ctx][i+1];
        queued_next[decide_ctx] = queued_next[decide_ctx] - 1'b1;
      end
      if (group_open_next[front.list] && group_ctx_next[front.list] == decide_ctx &&
          group_first_next[front.list] == front.head) begin
        group_open_next[front.list] = 1'b0;
      end
      join_drained    = front.joined;
      drain_ctx_next  = decide_ctx;
      drain_left_next = front.size - 1'b1;
      drain_tail_next = front.tail;
    end else if (decide) begin
      if (drain_left == '0 || decide_ctx != drain_ctx) frame_ok = 1'b0;
      drain_left_next = drain_left - 1'b1;
    end

    // Link the releases of the cycle before in slot order, behind the newest waiting packet of the
    // list for a join, else at the end as a new group
    for (int s = 0; s < SLOTS; s++) begin
      if (linking[s]) begin
        logic    [  CTX_W-1:0] c;
        logic    [QUEUE_W-1:0] at;
        logic                  found;
        packet_t               fresh;
        c = linking_ctx[s];
        at = queued_next[c];
        found = 1'b0;
        if (linking_must[s] && !link_join[s]) must_ok = 1'b0;
        if (link_join[s]) begin
          for (int i = 0; i < QUEUE; i++) begin
            if (QUEUE_W'(i) < queued_next[c] && queue_next[c][i].list == linking_list[s]) begin
              at = QUEUE_W'(i + 1);
              found = 1'b1;
            end
          end
          join_passes = found && at < queued_next[c];
          if (!found || !group_open_next[linking_list[s]] ||
              group_ctx_next[linking_list[s]] != c) begin
            join_ok = 1'b0;
          end
        end else begin
          group_open_next[linking_list[s]]  = 1'b1;
          group_ctx_next[linking_list[s]]   = c;
          group_first_next[linking_list[s]] = linking_head[s];
          group_started[linking_list[s]]    = 1'b1;
        end
        if (queued_next[c] == QUEUE_W'(QUEUE)) room_ok = 1'b0;
        fresh = '{
            head: linking_head[s],
            tail: linking_tail[s],
            size: linking_count[s],
            list: linking_list[s],
            passed: '0,
            joined: link_join[s]
        };
        for (int i = QUEUE - 1; i >= 1; i--) begin
          if (QUEUE_W'(i) > at && QUEUE_W'(i) <= queued_next[c]) begin
            queue_next[c][i] = queue_next[c][i-1];
            queue_next[c][i].passed = queue_next[c][i].passed + PASSED_W'(linking_count[s]);
            if (queue_next[c][i].passed > PASSED_W'(PASSED_MAX)) passed_ok = 1'b0;
          end
        end
        if (at < QUEUE_W'(QUEUE)) queue_next[c][at] = fresh;
        if (queued_next[c] != QUEUE_W'(QUEUE)) queued_next[c] = queued_next[c] + 1'b1;
      end
    end

    // A release must join the open group of its list in its context, as its record reads in this
    // cycle, unless the record may close in this cycle
    for (int s = 0; s < SLOTS; s++) begin
      must_next[s] = release_valid[s] && !closing[release_list[s]] &&
          group_open_next[release_list[s]] && group_ctx_next[release_list[s]] == release_ctx[s];
    end

    // Close every group at the end of a window of drained rays, but for one that starts in that
    // cycle, which belongs to the next window
    if (decide && window_count == INDEX_W'(DEPTH - 1)) group_open_next = group_started;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued       <= '0;
      drain_left   <= '0;
      group_open   <= '0;
      group_known  <= '0;
      window_count <= '0;
    end else begin
      queued       <= queued_next;
      drain_left   <= drain_left_next;
      group_open   <= group_open_next;
      group_known  <= group_known | group_started;
      window_count <= window_count + INDEX_W'(decide);
    end
    queue       <= queue_next;
    drain_ctx   <= drain_ctx_next;
    drain_tail  <= drain_tail_next;
    group_ctx   <= group_ctx_next;
    group_first <= group_first_next;
  end

  // Compare each chain's valid bit, head, size, tail and links with the model
  logic                              chain_ok;
  logic                              link_ok;

  // Arrays as the drain reads them, with the registered writes in place
  logic [DEPTH-1:0][    INDEX_W-1:0] next_view;
  logic [DEPTH-1:0][PKT_COUNT_W-1:0] size_view;

  always_comb begin
    next_view = next_ptr;
    size_view = link_size;
    for (int w = 0; w < 2 * SLOTS; w++) begin
      if (write_valid[w]) begin
        next_view[write_entry[w]] = write_next[w];
        size_view[write_entry[w]] = write_size[w];
      end
    end
  end

  always_comb begin
    chain_ok = 1'b1;
    link_ok  = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      logic   busy;
      logic   waiting;
      entry_t last_tail;
      busy = drain_left != '0 && drain_ctx == CTX_W'(c);
      waiting = queued[c] != '0;
      last_tail = busy ? drain_tail : '0;
      for (int i = 0; i < QUEUE; i++) begin
        if (QUEUE_W'(i) < queued[c]) last_tail = queue[c][i].tail;
      end
      if (chain_valid[c] != (waiting || busy)) chain_ok = 1'b0;
      if ((waiting || busy) && chain_tail[c] != last_tail) chain_ok = 1'b0;
      if (waiting && !busy &&
          (chain_head[c] != queue[c][0].head || chain_size[c] != queue[c][0].size)) begin
        chain_ok = 1'b0;
      end
      if (waiting && busy &&
          (next_view[drain_tail] != queue[c][0].head || size_view[drain_tail] != queue[c][0].size)) begin
        link_ok = 1'b0;
      end
      for (int i = 1; i < QUEUE; i++) begin
        if (QUEUE_W'(i) < queued[c] && (next_view[queue[c][i-1].tail] != queue[c][i].head ||
                                        size_view[queue[c][i-1].tail] != queue[c][i].size)) begin
          link_ok = 1'b0;
        end
      end
    end
  end

  // Contexts past the model's stay idle
  logic idle_ok;

  always_comb begin
    idle_ok = chain_valid[NUM_CTX-1:CONTEXTS] == '0 && !(decide && 32'(decide_ctx) >= CONTEXTS);
    for (int s = 0; s < SLOTS; s++) begin
      if (release_valid[s] && 32'(release_ctx[s]) >= CONTEXTS) idle_ok = 1'b0;
    end
  end

  a_chain_idle :
  assert property (@(posedge clk) !rst_n || CONTEXTS == NUM_CTX || idle_ok);

  // A release joins the open group of its list that its record describes
  a_chain_must_join :
  assert property (@(posedge clk) !rst_n || must_ok);

  // Every release is linked in the cycle after it
  a_chain_linked :
  assert property (@(posedge clk) !rst_n || link_release == linking);

  // A packet starts at the front of its chain and holds the size it was released with
  a_chain_front :
  assert property (@(posedge clk) !rst_n || front_ok);

  a_chain_frame :
  assert property (@(posedge clk) !rst_n || frame_ok);

  // A release joins only an open group of its list in its context that the drain has not started
  a_chain_join :
  assert property (@(posedge clk) !rst_n || join_ok);

  // No packet is passed by more than 2 x DEPTH rays released after it
  a_chain_passed :
  assert property (@(posedge clk) !rst_n || passed_ok);

  a_chain_room :
  assert property (@(posedge clk) !rst_n || room_ok);

  // The chain registers and the links between packets follow the model, so no packet is lost
  a_chain_state :
  assert property (@(posedge clk) !rst_n || chain_ok);

  a_chain_links :
  assert property (@(posedge clk) !rst_n || link_ok);

  // Reach a join, and a join that passes a waiting packet
  c_chain_join :
  cover property (@(posedge clk) rst_n && link_join != '0);

  c_chain_join_passes :
  cover property (@(posedge clk) rst_n && join_passes);

  // Reach the start of a joined packet, which the drain finds through the join's link. It takes 17
  // cycles, past the depth of the cover task, so a task of its own defines the macro.
`ifdef BHR_FORMAL_JOIN_DRAINED
  c_chain_join_drained :
  cover property (@(posedge clk) rst_n && join_drained);
`endif

endmodule

bind bhr_bin_chain bhr_bin_formal_chain #(
    .DEPTH   (DEPTH),
    .BINS    (BINS),
    .RELEASES(RELEASES),
    .CONTEXTS(2)
) u_formal_chain (
    .clk          (clk),
    .rst_n        (rst_n),
    .release_valid(release_valid),
    .release_ctx  (release_ctx),
    .release_head (release_head),
    .release_tail (release_tail),
    .release_count(release_count),
    .release_list (release_list),
    .link_release (link_release),
    .link_join    (link_join),
    .decide       (decide),
    .decide_ctx   (decide_ctx),
    .decide_entry (decide_entry),
    .decide_sop   (decide_sop),
    .chain_valid  (chain_valid),
    .chain_head   (chain_head),
    .chain_tail   (chain_tail),
    .chain_size   (chain_size),
    .next_ptr     (next_ptr),
    .link_size    (link_size),
    .write_valid  (write_valid_q),
    .write_entry  (write_entry_q),
    .write_next   (write_next),
    .write_size   (write_size)
);
