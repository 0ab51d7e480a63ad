// Release chain proof properties in simulation
`ifndef SYNTHESIS
module bhr_bin_chain_sva
  import bhr_pkg::*;
#(
    parameter  int DEPTH    = 8,
    parameter  int BINS     = 2,
    parameter  int RELEASES = 1,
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
    input logic [2*SLOTS-1:0][PKT_COUNT_W-1:0] write_size,
    input logic [  SLOTS-1:0]                  follow_valid
);

  localparam int PASSED_MAX = 2 * DEPTH;

  typedef struct {
    int head;
    int tail;
    int size;
    int list;
    int passed;
  } packet_t;

  // Releases of the cycle before, and the model of chains, drain, groups and window
  logic    [SLOTS-1:0]                  linking;
  logic    [SLOTS-1:0]                  linking_must;
  packet_t                              linking_packet[  SLOTS];
  int                                   linking_ctx   [  SLOTS];
  packet_t                              queue         [NUM_CTX] [$];
  int                                   drain_ctx;
  int                                   drain_left;
  int                                   drain_tail;
  logic                                 group_open    [  LISTS];
  logic                                 group_started [  LISTS];
  logic                                 closing       [  LISTS];
  int                                   group_ctx     [  LISTS];
  int                                   group_first   [  LISTS];
  int                                   window_count;
  int                                   worst_passed;

  // Checks of the cycle, asserted one cycle later
  logic                                 front_ok;
  logic                                 frame_ok;
  logic                                 join_ok;
  logic                                 passed_ok;
  logic                                 chain_ok;
  logic                                 link_ok;
  logic                                 must_ok;

  // Arrays as the drain reads them, with the registered writes in place
  logic    [DEPTH-1:0][    INDEX_W-1:0] next_view;
  logic    [DEPTH-1:0][PKT_COUNT_W-1:0] size_view;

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

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    front_ok  = 1'b1;
    frame_ok  = 1'b1;
    join_ok   = 1'b1;
    passed_ok = 1'b1;
    chain_ok  = 1'b1;
    link_ok   = 1'b1;
    must_ok   = 1'b1;
    if (!rst_n) begin
      linking = '0;
      for (int c = 0; c < NUM_CTX; c++) queue[c].delete();
      drain_left = 0;
      for (int l = 0; l < LISTS; l++) begin
        group_open[l] = 1'b0;
        group_ctx[l]  = -1;
      end
      window_count = 0;
    end else begin
      // Compare the chains with the model as the cycle starts
      for (int c = 0; c < NUM_CTX; c++) begin
        logic busy;
        logic waiting;
        int   last_tail;
        busy = drain_left != 0 && drain_ctx == c;
        waiting = queue[c].size() != 0;
        last_tail = waiting ? queue[c][$].tail : drain_tail;
        if (chain_valid[c] != (waiting || busy)) chain_ok = 1'b0;
        if ((waiting || busy) && int'(chain_tail[c]) != last_tail) chain_ok = 1'b0;
        if (waiting && !busy && (int'(chain_head[c]) != queue[c][0].head ||
                                 int'(chain_size[c]) != queue[c][0].size)) begin
          chain_ok = 1'b0;
        end
        if (waiting && busy && (int'(next_view[drain_tail]) != queue[c][0].head ||
                                int'(size_view[drain_tail]) != queue[c][0].size)) begin
          link_ok = 1'b0;
        end
        for (int i = 1; i < queue[c].size(); i++) begin
          if (int'(next_view[queue[c][i-1].tail]) != queue[c][i].head ||
              int'(size_view[queue[c][i-1].tail]) != queue[c][i].size) begin
            link_ok = 1'b0;
          end
        end
      end

      // Note which records may close in this cycle: every one at the end of a window, one whose first
      // entry heads its chain, where the drain may pick it, and one not written since the reset,
      // whose stale entry may head a chain
      for (int l = 0; l < LISTS; l++) begin
        closing[l] = (decide && window_count == DEPTH - 1) || group_ctx[l] < 0;
        if (group_ctx[l] >= 0 && queue[group_ctx[l]].size() != 0 &&
            queue[group_ctx[l]][0].head == group_first[l]) begin
          closing[l] = 1'b1;
        end
      end

      // Take the front packet at a packet start, which closes the group it opened
      if (decide && decide_sop) begin
        packet_t front;
        int      c;
        c = int'(decide_ctx);
        if (drain_left != 0 || queue[c].size() == 0 || int'(decide_entry) != queue[c][0].head) begin
          front_ok = 1'b0;
        end
        if (queue[c].size() != 0) begin
          front = queue[c].pop_front();
          if (group_open[front.list] && group_ctx[front.list] == c &&
              group_first[front.list] == front.head) begin
            group_open[front.list] = 1'b0;
          end
          drain_ctx  = c;
          drain_left = front.size - 1;
          drain_tail = front.tail;
        end
      end else if (decide) begin
        if (drain_left == 0 || int'(decide_ctx) != drain_ctx) frame_ok = 1'b0;
        drain_left--;
      end

      // Link the releases of the cycle before in slot order, behind the newest waiting packet of
      // the list for a join, else at the end as a new group
      for (int l = 0; l < LISTS; l++) group_started[l] = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (linking[s]) begin
          int c;
          int at;
          c  = linking_ctx[s];
          at = queue[c].size();
          if (linking_must[s] && !link_join[s]) must_ok = 1'b0;
          if (link_join[s]) begin
            at = -1;
            for (int i = 0; i < queue[c].size(); i++) begin
              if (queue[c][i].list == linking_packet[s].list) at = i + 1;
            end
            if (at < 0 || !group_open[linking_packet[s].list] ||
                group_ctx[linking_packet[s].list] != c) begin
              join_ok = 1'b0;
              $display(
                  "chain properties: list %0d of context %0d joins with waiting position %0d, group open %0b in context %0d, window count %0d",
                  linking_packet[s].list, c, at, group_open[linking_packet[s].list],
                  group_ctx[linking_packet[s].list], window_count);
              at = queue[c].size();
            end
          end else begin
            group_open[linking_packet[s].list] = 1'b1;
            group_ctx[linking_packet[s].list] = c;
            group_first[linking_packet[s].list] = linking_packet[s].head;
            group_started[linking_packet[s].list] = 1'b1;
          end
          for (int i = at; i < queue[c].size(); i++) begin
            queue[c][i].passed += linking_packet[s].size;
            if (queue[c][i].passed > worst_passed) worst_passed = queue[c][i].passed;
            if (queue[c][i].passed > PASSED_MAX) passed_ok = 1'b0;
          end
          queue[c].insert(at, linking_packet[s]);
        end
      end

      // A release must join the open group of its list in its context, as its record reads in this
      // cycle, unless the record may close in this cycle
      for (int s = 0; s < SLOTS; s++) begin
        int l;
        l = int'(release_list[s]);
        linking_must[s] = release_valid[s] && !closing[l] && group_open[l] &&
            group_ctx[l] == int'(release_ctx[s]);
      end

      // Close every group at the end of a window of drained rays, but for one that starts in that
      // cycle, which belongs to the next window
      if (decide) begin
        if (window_count == DEPTH - 1) begin
          for (int l = 0; l < LISTS; l++) group_open[l] = group_started[l];
        end
        window_count = (window_count + 1) % DEPTH;
      end

      // Hold this cycle's releases for their link
      linking = release_valid;
      for (int s = 0; s < SLOTS; s++) begin
        linking_ctx[s] = int'(release_ctx[s]);
        linking_packet[s] = '{
            head: int'(release_head[s]),
            tail: int'(release_tail[s]),
            size: int'(release_count[s]),
            list: int'(release_list[s]),
            passed: 0
        };
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Every registered link or follower write belongs to a release linked in the cycle before, so none
  // is pending out of reset
  logic [SLOTS-1:0] linked_before;
  logic             source_ok;

  always @(posedge clk) linked_before <= link_release;

  always_comb begin
    source_ok = 1'b1;
    for (int w = 0; w < 2 * SLOTS; w++) begin
      if (write_valid[w] && !linked_before[w/2]) source_ok = 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (follow_valid[s] && !linked_before[s]) source_ok = 1'b0;
    end
  end

  a_chain_write_source :
  assert property (@(posedge clk) disable iff (!rst_n) source_ok)
  else
    $error("a link or follower write is registered without a release linked in the cycle before");

  // A release joins the open group of its list that its record describes
  a_chain_must_join :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 must_ok)
  else $error("a release did not join the open group of its list");

  // Every release is linked in the cycle after it
  a_chain_linked :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 link_release == $past(release_valid))
  else $error("a release was not linked in the cycle after it");

  // A packet starts at the front of its chain and holds the size it was released with
  a_chain_front :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 front_ok)
  else $error("a packet started that is not the front of its chain");

  a_chain_frame :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 frame_ok)
  else $error("a drain decision outside a packet");

  // A release joins only an open group of its list in its context that the drain has not started
  a_chain_join :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 join_ok)
  else $error("a release joined a group that was closed or not waiting");

  // No packet is passed by more than 2 x DEPTH rays released after it
  a_chain_passed :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 passed_ok)
  else $error("a packet was passed by more than %0d rays", PASSED_MAX);

  // The chain registers and the links between packets follow the model, so no packet is lost
  a_chain_state :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 chain_ok)
  else $error("a chain's valid, head, size or tail differs from its packets");

  a_chain_links :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 link_ok)
  else $error("a link between packets differs from the chain order");

  final
    $display(
        "chain properties: most rays released later that passed a packet %0d (bound %0d)",
        worst_passed,
        PASSED_MAX
    );

endmodule

bind bhr_bin_chain bhr_bin_chain_sva #(
    .DEPTH   (DEPTH),
    .BINS    (BINS),
    .RELEASES(RELEASES)
) u_chain_sva (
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
    .write_size   (write_size),
    .follow_valid (follow_valid_q)
);
`endif
