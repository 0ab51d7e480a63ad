// List heads and release selection
module bhr_bin_lists
  import bhr_pkg::*;
  import bhr_bin_pkg::*;
#(
    parameter int DEPTH = STORE_DEPTH_FULL,
    parameter int BINS = NUM_BINS_FULL,
    parameter int RELEASES = 2,
    localparam int INDEX_W = $clog2(DEPTH),
    localparam int LIST_BIN_W = $clog2(BINS),
    localparam int LISTS = 2 * BINS,
    localparam int LIST_W = LIST_BIN_W + 1,
    localparam int SLOTS = RELEASES + 1
) (
    input logic clk,
    input logic rst_n,

    // Intake
    input  logic       in_valid,
    output logic       in_ready,
    input  keyed_ray_t in_data,
    input  logic       store_ready,

    // Configuration
    input logic [  NUM_CTX-1:0][1:0]            threshold16,
    input logic [  NUM_CTX-1:0][1:0][AGE_W-1:0] age_limit,
    input logic [  NUM_CTX-1:0]                 epoch,
    input logic [  NUM_CTX-1:0]                 abort,
    input logic [  NUM_CTX-1:0]                 flush,
    input logic [  NUM_CTX-1:0]                 commit,
    input logic [STORE_IDX_W:0]                 store_hwm,

    // Store
    input  logic                alloc_ready,
    input  logic  [INDEX_W-1:0] alloc_entry,
    output logic                write_valid,
    output word_t               write_word,
    output logic  [  INDEX_W:0] open_rays,
    input  logic                entry_freed,
    output logic                intake_wait,

    // Writes to the link arrays
    output logic               append_valid,
    output logic [INDEX_W-1:0] append_entry,
    output logic [INDEX_W-1:0] append_next,
    output logic               list_opened,
    output logic [ LIST_W-1:0] intake_list,

    // Releases, the intake's own in the last slot
    output logic    [SLOTS-1:0]                  release_valid,
    output logic    [SLOTS-1:0][      CTX_W-1:0] release_ctx,
    output logic    [SLOTS-1:0][    INDEX_W-1:0] release_head,
    output logic    [SLOTS-1:0][    INDEX_W-1:0] release_tail,
    output logic    [SLOTS-1:0][PKT_COUNT_W-1:0] release_count,
    output logic    [SLOTS-1:0][     LIST_W-1:0] release_list,
    output reason_e [SLOTS-1:0]                  release_reason,

    // Events
    output logic [NUM_CTX-1:0] flush_busy,
    output logic               age_release,
    output logic               due_overflow,
    output logic               order_overflow
);

  localparam int INTAKE_SLOT = RELEASES;
  localparam int CLASSES = RELEASES + 5;
  localparam int CLASS_LATE = RELEASES;
  localparam int CLASS_ABORT = RELEASES + 1;
  localparam int CLASS_HWM = RELEASES + 2;
  localparam int CLASS_FLUSH = RELEASES + 3;
  localparam int CLASS_COMMIT = RELEASES + 4;
  // Numbers of deadline groups one pick can empty, every value of the select's width
  localparam int EMPTIED_W = $clog2(RELEASES + 1);
  localparam int EMPTIED_COUNTS = 1 << EMPTIED_W;

  // Deadline queue: the low bits of each cycle in which lists became due, oldest first
  localparam int DUE_W = 8;
  localparam int DUE_DEPTH = 64;
  localparam int DUE_PTR_W = $clog2(DUE_DEPTH);
  localparam int BACKLOG_W = LIST_W + 2;

  // Cycles from a watermark class to the compare that sees its release
  localparam int HWM_HOLD = 4;

  typedef logic [LIST_W-1:0] list_t;
  typedef logic [INDEX_W-1:0] entry_t;
  typedef logic [PKT_COUNT_W-1:0] count_t;
  typedef logic [TIME_W-1:0] stamp_t;

  function automatic list_t encode(logic [LISTS-1:0] onehot);
    list_t index;
    index = '0;
    for (int i = 0; i < LISTS; i++) begin
      if (onehot[i]) index |= list_t'(i);
    end
    return index;
  endfunction

  // Cycle counter for arrival stamps and deadlines
  stamp_t now;

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // List state; only the valid and pending bits are reset
  logic    [   LISTS-1:0]            list_open;
  logic    [   LISTS-1:0]            list_due;
  logic    [   LISTS-1:0]            list_flush;
  logic    [   LISTS-1:0]            list_commit;
  logic    [   LISTS-1:0][CTX_W-1:0] list_owner;
  entry_t  [   LISTS-1:0]            list_head;
  entry_t  [   LISTS-1:0]            list_tail;
  count_t  [   LISTS-1:0]            list_count;
  stamp_t  [   LISTS-1:0]            list_deadline;

  // Picked releases in flight to the execute stage
  logic    [RELEASES-1:0]            pick_valid_q;
  logic    [RELEASES-1:0][LISTS-1:0] pick_onehot_q;
  list_t   [RELEASES-1:0]            pick_list_q;
  reason_e [RELEASES-1:0]            pick_reason_q;

  // Intake register
  typedef struct packed {
    ray_t             ray;
    logic             epoch;
    logic [BIN_W-1:0] bin;
    count_t           threshold;
    stamp_t           arrival;
    logic [AGE_W-1:0] limit;
  } intake_t;

  logic    intake_valid;
  intake_t intake;
  logic    intake_flush_q;
  logic    intake_flush;
  logic    intake_go;
  logic [INDEX_W:0] room;

  // Take a ray only when a store entry is kept for it. A ray waiting in the register is in no list,
  // so no release would bound its age while the drain is stalled.
  assign intake_go = intake_valid && alloc_ready;
  assign intake_wait = intake_valid && !alloc_ready;
  assign in_ready = rst_n && store_ready && (!intake_valid || intake_go) && (room != '0);

  // Count the entries neither in use nor kept for the intake register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room <= (INDEX_W + 1)'(DEPTH);
    end else begin
      room <= room - (INDEX_W + 1)'(in_valid && in_ready) + (INDEX_W + 1)'(entry_freed);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_valid <= 1'b0;
    end else if (in_ready) begin
      intake_valid <= in_valid;
    end else if (intake_go) begin
      intake_valid <= 1'b0;
    end
  end

  // Mark a ray that a flush of its context must release. The flush level covers the rays ahead of the
  // store, so the mark is taken with the ray and kept while it waits here, and the list it joins or
  // opens carries the flush even after the level has fallen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_flush_q <= 1'b0;
    end else if (in_valid && in_ready) begin
      intake_flush_q <= flush[in_data.ray.ctx];
    end else if (intake_valid) begin
      intake_flush_q <= intake_flush;
    end
  end

  assign intake_flush = intake_flush_q || flush[intake.ray.ctx];

  // Stamp the arrival and keep the bank's age limit. The deadline is formed in the next stage, so
  // that no adder sits behind the intake port.
  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      intake.ray <= in_data.ray;
      intake.epoch <= in_data.epoch;
      intake.bin <= in_data.bin;
      intake.threshold <= threshold16[in_data.ray.ctx][in_data.epoch] ?
          count_t'(THRESHOLD_LARGE) : count_t'(THRESHOLD_SMALL);
      intake.arrival <= now;
      intake.limit <= age_limit[in_data.ray.ctx][in_data.epoch];
    end
  end

  // Execute stage: a pick is dropped when its list closed or was reopened after the classes were read
  logic  [RELEASES-1:0] exec_valid;
  logic  [   LISTS-1:0] exec_mask;
  logic  [   LISTS-1:0] exec_close;
  logic  [RELEASES-1:0] exec_fresh;
  logic  [         1:0] history_valid;
  list_t [         1:0] history_list;

  always_comb begin
    exec_mask  = '0;
    exec_close = '0;
    for (int k = 0; k < RELEASES; k++) begin
      exec_fresh[k] = pick_valid_q[k] &&
          !(history_valid[0] && history_list[0] == pick_list_q[k]) &&
          !(history_valid[1] && history_list[1] == pick_list_q[k]);
      exec_valid[k] = exec_fresh[k] && list_open[pick_list_q[k]];
      exec_mask |= pick_onehot_q[k];
      if (exec_valid[k]) exec_close |= pick_onehot_q[k];
    end
  end

  // Look up the ray's list
  list_t              cur_list;
  logic               cur_open;
  logic   [CTX_W-1:0] cur_owner;
  entry_t             cur_head;
  entry_t             cur_tail;
  count_t             cur_count;
  logic               cur_due;
  logic               picked;
  logic               joins;
  logic               conflict;
  logic               reaches;
  count_t             count_new;
  stamp_t             deadline;
  stamp_t             deadline_new;
  stamp_t             deadline_gap;

  assign cur_list  = {intake.epoch, intake.bin[LIST_BIN_W-1:0]};
  assign cur_open  = list_open[cur_list];
  assign cur_owner = list_owner[cur_list];
  assign cur_head  = list_head[cur_list];
  assign cur_tail  = list_tail[cur_list];
  assign cur_count = list_count[cur_list];
  assign cur_due   = list_due[cur_list];

  // Leave the open bit out of the picked check: a list that is not open neither takes the ray nor
  // conflicts with it, so the answer is the same without the read of the picked list's open bit
  always_comb begin
    picked = 1'b0;
    for (int k = 0; k < RELEASES; k++) begin
      if (exec_fresh[k] && pick_list_q[k] == cur_list) picked = 1'b1;
    end
  end

  // A list being released this cycle takes no more rays
  assign joins = cur_open && !picked && (cur_owner == intake.ray.ctx);
  assign conflict = cur_open && !picked && (cur_owner != intake.ray.ctx);
  assign count_new = joins ? cur_count + 1'b1 : count_t'(1);
  assign reaches = joins && (count_new >= intake.threshold);

  // A deadline the list cannot see any more is moved to the next cycle
  assign deadline = intake.arrival + stamp_t'(intake.limit);
  assign deadline_gap = deadline - now;
  assign deadline_new = (deadline_gap == '0 || deadline_gap[TIME_W-1]) ? now + 1'b1 : deadline;

  // Store write and link array writes
  assign write_valid = intake_go;
  assign write_word = '{epoch: intake.epoch, bin: intake.bin, ray: intake.ray};
  assign append_valid = intake_go && joins;
  assign append_entry = cur_tail;
  assign append_next = alloc_entry;
  assign list_opened = intake_go && !joins;
  assign intake_list = cur_list;

  // Remember the lists opened in the last two cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_valid <= '0;
    end else begin
      history_valid <= {history_valid[0], list_opened};
    end
  end

  always_ff @(posedge clk) begin
    history_list <= {history_list[0], cur_list};
  end

  // Releases of the execute stage
  for (genvar k = 0; k < RELEASES; k++) begin : g_exec
    assign release_valid[k]  = exec_valid[k];
    assign release_ctx[k]    = list_owner[pick_list_q[k]];
    assign release_head[k]   = list_head[pick_list_q[k]];
    assign release_tail[k]   = list_tail[pick_list_q[k]];
    assign release_count[k]  = list_count[pick_list_q[k]];
    assign release_list[k]   = pick_list_q[k];
    assign release_reason[k] = pick_reason_q[k];
  end

  // Threshold and conflict releases of the intake; an earlier reason that also holds names it
  logic    intake_release;
  reason_e intake_reason;

  assign intake_release = intake_go && (conflict || reaches);

  always_comb begin
    if (cur_due) intake_reason = REASON_AGE;
    else if (abort[cur_owner]) intake_reason = REASON_ABORT;
    else if (conflict) intake_reason = REASON_CONFLICT;
    else intake_reason = REASON_THRESHOLD;
  end

  assign release_valid[INTAKE_SLOT]  = intake_release;
  assign release_ctx[INTAKE_SLOT]    = cur_owner;
  assign release_head[INTAKE_SLOT]   = cur_head;
  assign release_tail[INTAKE_SLOT]   = conflict ? cur_tail : alloc_entry;
  assign release_count[INTAKE_SLOT]  = conflict ? cur_count : count_new;
  assign release_list[INTAKE_SLOT]   = cur_list;
  assign release_reason[INTAKE_SLOT] = intake_reason;

  // List state updates
  logic [LISTS-1:0] due_hit;

  // Each list decides from its own state whether the intake's ray joins it, opens it or closes it,
  // the same answer as joins and reaches for the list the ray names. Selecting the state of that list
  // first and sending the answer to every list does not fit the cycle.
  for (genvar i = 0; i < LISTS; i++) begin : g_list
    logic   intake_here;
    logic   picked_here;
    logic   joins_here;
    logic   reaches_here;
    count_t count_here;
    logic   open_here;
    logic   close_here;
    logic   list_epoch;

    always_comb begin
      picked_here = 1'b0;
      for (int k = 0; k < RELEASES; k++) begin
        if (exec_fresh[k] && pick_list_q[k] == list_t'(i)) picked_here = 1'b1;
      end
    end

    assign joins_here   = list_open[i] && !picked_here && (list_owner[i] == intake.ray.ctx);
    assign count_here   = joins_here ? list_count[i] + 1'b1 : count_t'(1);
    assign reaches_here = joins_here && (count_here >= intake.threshold);

    assign list_epoch  = 1'(i >> LIST_BIN_W);
    assign intake_here = intake_go && (cur_list == list_t'(i));
    assign open_here   = intake_here && !joins_here;
    assign close_here  = (intake_here && reaches_here) || exec_close[i];
    assign due_hit[i]  = list_open[i] && (list_deadline[i] == now);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        list_open[i]   <= 1'b0;
        list_due[i]    <= 1'b0;
        list_flush[i]  <= 1'b0;
        list_commit[i] <= 1'b0;
      end else if (open_here) begin
        list_open[i]   <= 1'b1;
        list_due[i]    <= 1'b0;
        list_flush[i]  <= intake_flush;
        list_commit[i] <= 1'b0;
      end else if (close_here) begin
        list_open[i]   <= 1'b0;
        list_due[i]    <= 1'b0;
        list_flush[i]  <= 1'b0;
        list_commit[i] <= 1'b0;
      end else begin
        list_due[i] <= list_due[i] || due_hit[i];
        list_flush[i] <= list_flush[i] || (list_open[i] && flush[list_owner[i]]) ||
            (intake_here && intake_flush);
        list_commit[i] <= list_commit[i] ||
            (list_open[i] && commit[list_owner[i]] && (epoch[list_owner[i]] == list_epoch));
      end
    end

    always_ff @(posedge clk) begin
      if (open_here) begin
        list_owner[i]    <= intake.ray.ctx;
        list_head[i]     <= alloc_entry;
        list_deadline[i] <= deadline_new;
      end

      // Write the tail and count on every intake ray, so that the enables wait for no threshold
      // compare. A list that the ray closes never reads them again.
      if (intake_here) begin
        list_tail[i]  <= alloc_entry;
        list_count[i] <= count_here;
      end
    end
  end

  // Deadline queue
  logic [DUE_DEPTH-1:0][DUE_W-1:0] due_stamp;
  logic [DUE_PTR_W-1:0]            due_wptr;
  logic [DUE_PTR_W-1:0]            due_rptr;
  logic [  DUE_PTR_W:0]            due_count;
  logic                            due_push;
  logic [   EMPTIED_W-1:0]                    due_emptied;
  logic [EMPTIED_COUNTS-1:0][  DUE_PTR_W:0]   pops_if;
  logic [EMPTIED_COUNTS-1:0][DUE_PTR_W-1:0]   rptr_if;
  logic [EMPTIED_COUNTS-1:0][  DUE_PTR_W:0]   count_if;
  logic [ RELEASES-1:0][DUE_W-1:0] due_head;
  logic [ RELEASES-1:0]            due_head_valid;

  assign due_push = (due_hit != '0) && (due_count != (DUE_PTR_W + 1)'(DUE_DEPTH));
  assign due_overflow = (due_hit != '0) && !due_push;

  for (genvar k = 0; k < RELEASES; k++) begin : g_due_head
    assign due_head[k] = due_stamp[due_rptr+DUE_PTR_W'(k)];
    assign due_head_valid[k] = due_count > (DUE_PTR_W + 1)'(k);
  end

  always_ff @(posedge clk) begin
    if (due_push) due_stamp[due_wptr] <= now[DUE_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_wptr  <= '0;
      due_rptr  <= '0;
      due_count <= '0;
    end else begin
      due_wptr  <= due_wptr + DUE_PTR_W'(due_push);
      due_rptr  <= rptr_if[due_emptied];
      due_count <= count_if[due_emptied];
    end
  end

  // Release classes, registered, in picker order
  logic [  CLASSES-1:0][LISTS-1:0] class_d;
  logic [  CLASSES-1:0][LISTS-1:0] class_q;
  logic [DUE_PTR_W-1:0]            class_base_q;
  logic [ RELEASES-1:0]            class_head_valid_q;
  logic [    LISTS-1:0]            waiting;
  logic [    LISTS-1:0]            calm;
  logic [    LISTS-1:0]            aborting;
  logic [    LISTS-1:0]            oldest;
  logic                            over_hwm_q;
  logic [ HWM_HOLD-1:0]            hwm_hold;

  // Take the abort levels into the classes one cycle late, so that they pass no port path
  logic [  NUM_CTX-1:0]            abort_q;

  always_ff @(posedge clk) begin
    if (!rst_n) abort_q <= '0;
    else abort_q <= abort;
  end

  for (genvar i = 0; i < LISTS; i++) begin : g_aborting
    assign aborting[i] = abort_q[list_owner[i]];
  end

  assign waiting = list_open & list_due & ~exec_mask;
  assign calm = list_open & ~list_due & ~exec_mask;

  always_comb begin
    logic [LISTS-1:0] grouped;
    logic [LISTS-1:0] rest;
    grouped = '0;
    for (int k = 0; k < RELEASES; k++) begin
      for (int i = 0; i < LISTS; i++) begin
        class_d[k][i] = waiting[i] && due_head_valid[k] &&
            (list_deadline[i][DUE_W-1:0] == due_head[k]);
      end
      grouped |= class_d[k];
    end
    class_d[CLASS_LATE] = waiting & ~grouped;
    class_d[CLASS_ABORT] = calm & aborting;
    class_d[CLASS_HWM] = (over_hwm_q && hwm_hold == '0) ? oldest : '0;
    rest = calm & ~aborting & ~class_d[CLASS_HWM];
    class_d[CLASS_FLUSH] = rest & list_flush;
    class_d[CLASS_COMMIT] = rest & ~list_flush & list_commit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) class_q <= '0;
    else class_q <= class_d;
  end

  // Count the rays in open lists for the high watermark. Released rays wait for the drain whatever
  // the lists do, so they are left out. The intake and the release counts are registered before the
  // sum, and the sum before the compare, to keep the adders apart.
  logic               opened_ray_q;
  count_t [SLOTS-1:0] released_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened_ray_q <= 1'b0;
      released_q   <= '0;
    end else begin
      opened_ray_q <= intake_go;
      for (int s = 0; s < SLOTS; s++) released_q[s] <= release_valid[s] ? release_count[s] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_rays <= '0;
    end else begin
      logic [INDEX_W:0] released;
      released = '0;
      for (int s = 0; s < SLOTS; s++) released += (INDEX_W + 1)'(released_q[s]);
      open_rays <= open_rays + (INDEX_W + 1)'(opened_ray_q) - released;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) over_hwm_q <= 1'b0;
    else over_hwm_q <= (STORE_IDX_W + 1)'(open_rays) > store_hwm;
  end

  // Hold the watermark class from a watermark pick until its release count reaches the compare, so
  // that one excess ray releases one list rather than one per cycle of the count's latency
  always_ff @(posedge clk) begin
    if (!rst_n) hwm_hold <= '0;
    else hwm_hold <= {hwm_hold[HWM_HOLD-2:0], class_d[CLASS_HWM] != '0};
  end

  always_ff @(posedge clk) begin
    class_base_q       <= due_rptr;
    class_head_valid_q <= due_head_valid;
  end

  // Oldest list for the high watermark, ordered by opening. The intake's openings and closes reach
  // the queue a cycle late, in their order, so that the list lookup does not reach the queue.
  logic  [SLOTS-1:0] close_valid;
  list_t [SLOTS-1:0] close_list;
  logic              opened_q;
  logic              intake_closed_q;
  list_t             intake_list_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened_q        <= 1'b0;
      intake_closed_q <= 1'b0;
    end else begin
      opened_q        <= list_opened;
      intake_closed_q <= intake_go && (reaches || conflict);
    end
  end

  always_ff @(posedge clk) intake_list_q <= cur_list;

  for (genvar k = 0; k < RELEASES; k++) begin : g_close
    assign close_valid[k] = exec_valid[k];
    assign close_list[k]  = pick_list_q[k];
  end

  assign close_valid[INTAKE_SLOT] = intake_closed_q;
  assign close_list[INTAKE_SLOT]  = intake_list_q;

  bhr_bin_order #(
      .LISTS (LISTS),
      .CLOSES(SLOTS)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .open      (opened_q),
      .open_list (intake_list_q),
      .close     (close_valid),
      .close_list(close_list),
      .request   (calm & ~aborting),
      .oldest    (oldest),
      .overflow  (order_overflow)
  );

  // Pick up to RELEASES lists, the due lists first in deadline order
  logic [     RELEASES-1:0][CLASSES*LISTS-1:0] grant;
  logic [     RELEASES-1:0]                    granted;
  logic [     RELEASES-1:0][      CLASSES-1:0] grant_class;
  logic [      CLASSES-1:0]                    overflow;
  logic [CLASSES*LISTS-1:0]                    request;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) request[c*LISTS+:LISTS] = class_q[c] & ~exec_mask;
  end

  bhr_bin_pick #(
      .WIDTH   (CLASSES * LISTS),
      .PICKS   (RELEASES),
      .SEGMENTS(CLASSES)
  ) u_pick (
      .request(request),
      .grant(grant),
      .granted(granted),
      .segment(grant_class),
      .overflow(overflow)
  );

  logic    [RELEASES-1:0]            pick_valid_d;
  logic    [RELEASES-1:0][LISTS-1:0] pick_onehot_d;
  reason_e [RELEASES-1:0]            pick_reason_d;

  always_comb begin
    for (int p = 0; p < RELEASES; p++) begin
      pick_onehot_d[p] = '0;
      pick_reason_d[p] = REASON_AGE;
      for (int c = 0; c < CLASSES; c++) begin
        pick_onehot_d[p] |= grant[p][c*LISTS+:LISTS];
        if (grant_class[p][c]) begin
          if (c == CLASS_ABORT) pick_reason_d[p] = REASON_ABORT;
          else if (c == CLASS_HWM) pick_reason_d[p] = REASON_HWM;
          else if (c == CLASS_FLUSH) pick_reason_d[p] = REASON_FLUSH;
          else if (c == CLASS_COMMIT) pick_reason_d[p] = REASON_COMMIT;
        end
      end
      pick_valid_d[p] = granted[p];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q  <= '0;
      pick_onehot_q <= '0;
    end else begin
      pick_valid_q  <= pick_valid_d;
      pick_onehot_q <= pick_onehot_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < RELEASES; p++) begin
      pick_list_q[p] <= encode(pick_onehot_d[p]);
    end
    pick_reason_q <= pick_reason_d;
  end

  // Retire the deadline groups that this pick empties, less those retired since the classes were read.
  // The queue's next pointer and count are formed for every number of emptied groups beforehand, and
  // the pick's overflow only selects one, because it arrives late from the picker.
  always_comb begin
    logic [DUE_PTR_W:0] retired;
    retired = (DUE_PTR_W + 1)'(due_rptr - class_base_q);
    for (int e = 0; e < EMPTIED_COUNTS; e++) begin
      pops_if[e] = ((DUE_PTR_W + 1)'(e) > retired) ? (DUE_PTR_W + 1)'(e) - retired : '0;
      rptr_if[e] = due_rptr + DUE_PTR_W'(pops_if[e]);
      count_if[e] = due_count + (DUE_PTR_W + 1)'(due_push) - pops_if[e];
    end
    due_emptied = '0;
    for (int k = 0; k < RELEASES; k++) begin
      if (class_head_valid_q[k] && !overflow[k]) due_emptied = EMPTIED_W'(k + 1);
    end
  end

  // Flushes still releasing, registered after the reduction over every list and the intake
  // register. The context manager covers its flush level and the cycle after it itself.
  logic [NUM_CTX-1:0] flushing;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_flush_busy
    logic [LISTS-1:0] owned;

    for (genvar i = 0; i < LISTS; i++) begin : g_owned
      assign owned[i] = list_owner[i] == CTX_W'(c);
    end

    assign flushing[c] = ((list_flush & owned) != '0) ||
        (intake_valid && intake_flush && (intake.ray.ctx == CTX_W'(c)));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) flush_busy <= '0;
    else flush_busy <= flushing;
  end

  // Serialize age releases into one event per cycle, counted a cycle late off the release path
  logic [BACKLOG_W-1:0] age_backlog;
  logic [BACKLOG_W-1:0] age_new;
  logic [BACKLOG_W-1:0] age_new_q;

  always_comb begin
    age_new = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (release_valid[s] && release_reason[s] == REASON_AGE) age_new = age_new + 1'b1;
    end
  end

  assign age_release = age_backlog != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_new_q   <= '0;
      age_backlog <= '0;
    end else begin
      age_new_q   <= age_new;
      age_backlog <= age_backlog + age_new_q - BACKLOG_W'(age_release);
    end
  end

endmodule
