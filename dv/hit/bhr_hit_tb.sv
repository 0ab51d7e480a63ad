// Hit unit testbench
module bhr_hit_tb
  import bhr_pkg::*;
  import bhr_hit_tb_pkg::*;
  import bhr_hit_pkg::ABORT_PICK_BOUND;
  import bhr_hit_pkg::PARK_BOUND;
#(
    parameter int BUILD_SEL = 0
);

  localparam build_e BUILD = (BUILD_SEL != 0) ? BUILD_SORT : BUILD_FULL;
  localparam bit TRAVERSAL = (BUILD_SEL == 0);
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int NUM_EXTERNAL = 3;
  localparam int NUM_SOURCES = 4;
  localparam logic [1:0] TAG_TRAVERSAL = 2'd3;
  localparam int WAIT_LIMIT = 2000;
  localparam int OUT_BUFFER = 4;
  // Cycles from the triangle tester's pop to its result
  localparam int TRI_LATENCY = TRI_LAT;
  localparam int VERDICT_WAIT_BOUND = TRI_LATENCY + 2;
  // Cycles a slot release that settles an owed verdict may wait for the slot_free port
  localparam int RELEASE_WAIT_BOUND = 7;

  typedef enum logic [2:0] {
    PH_FREE,
    PH_READY,
    PH_LEAF,
    PH_CAND,
    PH_DONE
  } phase_e;

  typedef struct {
    phase_e           phase;
    logic [TAG_W-1:0] tag;
    logic [CTX_W-1:0] ctx;
    logic             epoch;
    logic [7:0]       flags;
    logic [31:0]      tmin;
    logic [31:0]      tmax;
    bit               has_hit;
    ref_hit_t         best;
    int               steps_left;
    bit               expect_terminate;
    bit               leaf_from_verdict;
    cand_t            cand_expect;
    bit               cand_pending;
    bit               cand_seen;
    bit               verdict_sent;
    bit               cut_by_abort;
    status_e          finish_status;
    bit               result_taken;
  } slot_rec_t;

  typedef struct {
    int            slot;
    verdict_kind_e kind;
    logic [31:0]   t;
    longint        due;
  } verdict_plan_t;

  // Clock, reset and ports
  logic                             clk;
  logic                             rst_n;
  logic                             hit_valid;
  logic                             hit_ready;
  logic          [       HIT_W-1:0] hit_data;
  logic                             cand_valid;
  logic                             cand_ready;
  logic          [      CAND_W-1:0] cand_data;
  logic                             verdict_valid;
  logic                             verdict_ready;
  logic          [   VERDICT_W-1:0] verdict_data;
  fp32_t                            closest_t           [   NUM_SLOTS];
  logic          [NUM_EXTERNAL-1:0] source_valid;
  logic          [NUM_EXTERNAL-1:0] source_ready;
  hit_t          [NUM_EXTERNAL-1:0] source_data;
  logic                             init_valid;
  slot_init_t                       init_data;
  logic                             tri_valid;
  tri_res_t                         tri_data;
  logic                             tri_hold;
  logic          [ TRI_LATENCY-1:0] hold_line;
  logic                             tri_gap;
  logic                             proc_valid;
  proc_req_t                        proc_data;
  logic                             finish_valid;
  finish_t                          finish_data;
  logic          [     NUM_CTX-1:0] init_done;
  logic          [     NUM_CTX-1:0] ctx_abort;

  // Testbench state
  slot_rec_t                        slots               [   NUM_SLOTS];
  int                               tag_slot            [int];
  hit_t                             external_expect     [int];
  int                               external_order      [NUM_EXTERNAL] [$];
  verdict_plan_t                    verdict_plans       [           $];
  hit_t                             last_result         [   NUM_SLOTS];
  bit                               source_taken        [NUM_EXTERNAL];
  bit                               verdict_taken;
  longint                           cycle;
  int                               errors;

  // Knobs of the current phase
  int                               hit_ready_percent;
  int                               cand_ready_percent;
  int                               source_percent      [NUM_EXTERNAL];
  int                               launch_percent;
  int                               stray_percent;
  int                               verdict_delay_max;
  int                               duplicate_percent;
  longint                           hit_pulse_cycle;
  bit                               traffic;
  bit                               launching;
  bit                               auto_verdicts;
  bit                               generate_external;

  // Counters
  int                               external_sent       [NUM_EXTERNAL];
  int                               external_received   [NUM_EXTERNAL];
  int                               rays_launched;
  int                               rays_discarded;
  int                               results_checked;
  int                               slots_freed;
  int                               leaves_checked;
  int                               candidates_checked;
  int                               verdicts_applied;
  int                               verdicts_owed;
  int                               strays_sent;
  int                               abort_cuts;
  int                               late_candidates;
  int                               release_races;
  int                               updates_seen;
  int                               tie_events;
  int                               fairness_worst;
  int                               stall_cycles;
  int                               next_tag            [ NUM_SOURCES];
  int                               others_served       [ NUM_SOURCES];
  logic                             previous_stall;
  logic          [       HIT_W-1:0] previous_data;
  logic                             previous_cand_stall;
  logic          [      CAND_W-1:0] previous_cand_data;

  // Design and its interfaces
  bhr_vr_if #(.T(hit_t)) invalid_res ();
  bhr_vr_if #(.T(hit_t)) aborted_res ();
  bhr_vr_if #(.T(hit_t)) fault_res ();
  bhr_pipe_if #(.T(slot_init_t)) slot_init ();
  bhr_pipe_if #(.T(tri_res_t)) tri_res ();
  bhr_pipe_if #(.T(proc_req_t)) proc_req ();
  bhr_pipe_if #(.T(finish_t)) finish ();
  bhr_pipe_if #(.T(leaf_done_t)) leaf_done ();
  bhr_pipe_if #(.T(logic [SLOT_W-1:0])) slot_free ();
  bhr_cfg_if cfg ();
  bhr_evt_if evt ();

  assign invalid_res.valid = source_valid[0];
  assign invalid_res.data = source_data[0];
  assign source_ready[0] = invalid_res.ready;
  assign aborted_res.valid = source_valid[1];
  assign aborted_res.data = source_data[1];
  assign source_ready[1] = aborted_res.ready;
  assign fault_res.valid = source_valid[2];
  assign fault_res.data = source_data[2];
  assign source_ready[2] = fault_res.ready;
  assign slot_init.valid = init_valid;
  assign slot_init.data = init_data;
  assign tri_res.valid = tri_valid;
  assign tri_res.data = tri_data;
  assign proc_req.valid = proc_valid;
  assign proc_req.data = proc_data;
  assign finish.valid = finish_valid;
  assign finish.data = finish_data;
  assign cfg.bank = '0;
  assign cfg.ring = '0;
  assign cfg.global_cfg = '0;
  assign cfg.epoch = '0;
  assign cfg.init_done = init_done;
  assign cfg.abort = ctx_abort;
  assign cfg.flush = '0;
  assign cfg.commit = '0;
  assign cfg.ring_rptr = '0;

  bhr_hit #(
      .BUILD      (BUILD),
      .TRI_LATENCY(TRI_LATENCY)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .hit_valid    (hit_valid),
      .hit_ready    (hit_ready),
      .hit_data     (hit_data),
      .cand_valid   (cand_valid),
      .cand_ready   (cand_ready),
      .cand_data    (cand_data),
      .verdict_valid(verdict_valid),
      .verdict_ready(verdict_ready),
      .verdict_data (verdict_data),
      .invalid_res  (invalid_res),
      .aborted_res  (aborted_res),
      .fault_res    (fault_res),
      .slot_init    (slot_init),
      .tri_res      (tri_res),
      .tri_hold     (tri_hold),
      .proc_req     (proc_req),
      .finish       (finish),
      .leaf_done    (leaf_done),
      .slot_free    (slot_free),
      .closest_t    (closest_t),
      .cfg          (cfg),
      .evt          (evt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model the triangle tester's pop: a held cycle pops nothing, so the cycle the tester's latency
  // later carries no triangle result
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_line <= '0;
    end else begin
      hold_line <= {hold_line[TRI_LATENCY-2:0], tri_hold};
    end
  end

  assign tri_gap = hold_line[TRI_LATENCY-1];

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [31:0] random_word();
    return $urandom;
  endfunction

  function automatic logic [TAG_W-1:0] take_tag(int source);
    logic [TAG_W-1:0] tag;
    tag = {source[1:0], next_tag[source][13:0]};
    next_tag[source]++;
    return tag;
  endfunction

  function automatic logic [31:0] slot_tc(int slot);
    return slots[slot].has_hit ? slots[slot].best.t : slots[slot].tmax;
  endfunction

  // Reference view of every slot after a reset
  function automatic void clear_state();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slots[slot].phase = PH_FREE;
      slots[slot].cand_pending = 1'b0;
      slots[slot].cand_seen = 1'b0;
      slots[slot].verdict_sent = 1'b0;
    end
    tag_slot.delete();
    external_expect.delete();
    for (int source = 0; source < NUM_EXTERNAL; source++) begin
      external_order[source].delete();
      source_taken[source] = 1'b0;
    end
    verdict_plans.delete();
    verdict_taken = 1'b0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      others_served[source] = 0;
    end
    previous_stall = 1'b0;
    previous_cand_stall = 1'b0;
  endfunction

  // Beats on the traversal inputs, applied to the reference as they are driven
  function automatic void drive_init(int slot, logic [CTX_W-1:0] ctx, logic [7:0] flags,
                                     logic [31:0] tmin, logic [31:0] tmax);
    logic [TAG_W-1:0] tag;
    tag = take_tag(TAG_TRAVERSAL);
    init_valid = 1'b1;
    init_data = '{
        slot: SLOT_W'(slot),
        tag: tag,
        ctx: ctx,
        epoch: 1'($urandom),
        flags: flags,
        tmin: tmin,
        tmax: tmax
    };
    slots[slot].phase = PH_READY;
    slots[slot].tag = tag;
    slots[slot].ctx = ctx;
    slots[slot].epoch = init_data.epoch;
    slots[slot].flags = flags;
    slots[slot].tmin = tmin;
    slots[slot].tmax = tmax;
    slots[slot].has_hit = 1'b0;
    slots[slot].best = '0;
    slots[slot].steps_left = $urandom_range(1, 8);
    slots[slot].cand_pending = 1'b0;
    slots[slot].cand_seen = 1'b0;
    slots[slot].verdict_sent = 1'b0;
    slots[slot].cut_by_abort = 1'b0;
    slots[slot].result_taken = 1'b0;
    tag_slot[int'(tag)] = slot;
    rays_launched++;
  endfunction

  function automatic void apply_hit(int slot, ref_hit_t hit);
    if (slots[slot].has_hit && same(hit.t, slots[slot].best.t)) begin
      tie_events++;
    end
    if (replaces(slots[slot].has_hit, slots[slot].best, hit.t, hit.prim_id, hit.inst_id)) begin
      slots[slot].has_hit = 1'b1;
      slots[slot].best = hit;
      updates_seen++;
    end
  endfunction

  function automatic void drive_tri(int slot, bit hit, bit opaque, ref_hit_t record);
    tri_valid = 1'b1;
    tri_data = '{
        slot: SLOT_W'(slot),
        hit: hit,
        opaque: opaque,
        front_face: record.front_face,
        prim_id: record.prim_id,
        inst_id: record.inst_id,
        v: record.v,
        u: record.u,
        t: record.t
    };
    slots[slot].leaf_from_verdict = 1'b0;
    if (!hit) begin
      slots[slot].phase = PH_LEAF;
      slots[slot].expect_terminate = 1'b0;
    end else if (opaque) begin
      apply_hit(slot, record);
      slots[slot].phase = PH_LEAF;
      slots[slot].expect_terminate = slots[slot].flags[RAY_FLAG_TERMINATE_FIRST];
    end else begin
      slots[slot].phase = PH_CAND;
      slots[slot].cand_expect = '{
          rsvd: '0,
          slot: SLOT_W'(slot),
          front_face: record.front_face,
          kind: CAND_TRIANGLE,
          ctx: slots[slot].ctx,
          tag: slots[slot].tag,
          inst_id: record.inst_id,
          prim_id: record.prim_id,
          v: record.v,
          u: record.u,
          t: record.t
      };
      slots[slot].cand_pending = 1'b1;
      slots[slot].cand_seen = 1'b0;
      slots[slot].verdict_sent = 1'b0;
    end
  endfunction

  function automatic void drive_proc(int slot, logic [31:0] prim_id, logic [31:0] inst_id);
    proc_valid = 1'b1;
    proc_data = '{slot: SLOT_W'(slot), prim_id: prim_id, inst_id: inst_id};
    slots[slot].phase = PH_CAND;
    slots[slot].cand_expect = '{
        rsvd: '0,
        slot: SLOT_W'(slot),
        front_face: 1'b0,
        kind: CAND_PROCEDURAL,
        ctx: slots[slot].ctx,
        tag: slots[slot].tag,
        inst_id: inst_id,
        prim_id: prim_id,
        v: '0,
        u: '0,
        t: '0
    };
    slots[slot].cand_pending = 1'b1;
    slots[slot].cand_seen = 1'b0;
    slots[slot].verdict_sent = 1'b0;
  endfunction

  function automatic void drive_finish(int slot, status_e status);
    finish_valid = 1'b1;
    finish_data = '{slot: SLOT_W'(slot), status: status};
    slots[slot].phase = PH_DONE;
    slots[slot].finish_status = status;
  endfunction

  // Verdict for a presented candidate, weighted toward the edges of the procedural range
  function automatic void plan_verdict(int slot, longint delay);
    verdict_plan_t plan;
    logic [31:0] tmin;
    logic [31:0] tc;
    int choice;
    plan.slot = slot;
    plan.due = cycle + delay;
    choice = $urandom_range(99);
    plan.kind = (choice < 30) ? VERDICT_IGNORE : (choice < 80) ? VERDICT_ACCEPT : VERDICT_TERMINATE;
    tmin = slots[slot].tmin;
    tc = slot_tc(slot);
    case ($urandom_range(
        9
    ))
      0: plan.t = tmin;
      1: plan.t = tc;
      2: plan.t = tc + 32'd1;
      3: plan.t = (tmin[30:0] != '0) ? tmin - 32'd1 : 32'hbf80_0000;
      4: plan.t = NAN_BITS;
      5: plan.t = INF_BITS;
      default: plan.t = tmin + 32'($urandom_range(0, int'((tc - tmin) & 32'h7fff_ffff)));
    endcase
    verdict_plans.push_back(plan);
  endfunction

  function automatic void plan_directed_verdict(int slot, verdict_kind_e kind, logic [31:0] t);
    verdict_plan_t plan;
    plan.slot = slot;
    plan.kind = kind;
    plan.t = t;
    plan.due = cycle;
    verdict_plans.push_back(plan);
  endfunction

  // Apply a verdict to the reference when the port takes it
  function automatic void take_verdict(verdict_t verdict);
    int slot;
    bit accepted;
    bit accepting;
    ref_hit_t hit;
    slot = int'(verdict.slot);
    if (slots[slot].phase == PH_FREE || !slots[slot].cand_seen || slots[slot].verdict_sent) begin
      return;
    end
    slots[slot].verdict_sent = 1'b1;
    if (slots[slot].cut_by_abort || slots[slot].phase != PH_CAND) begin
      verdicts_owed++;
      return;
    end
    accepting = (verdict.kind == VERDICT_ACCEPT) || (verdict.kind == VERDICT_TERMINATE);
    if (slots[slot].cand_expect.kind == CAND_PROCEDURAL) begin
      hit = '{
          front_face: 1'b0,
          inst_id: slots[slot].cand_expect.inst_id,
          prim_id: slots[slot].cand_expect.prim_id,
          v: '0,
          u: '0,
          t: verdict.t
      };
      accepted = accepting && in_range(verdict.t, slots[slot].tmin, slot_tc(slot));
    end else begin
      hit = '{
          front_face: slots[slot].cand_expect.front_face,
          inst_id: slots[slot].cand_expect.inst_id,
          prim_id: slots[slot].cand_expect.prim_id,
          v: slots[slot].cand_expect.v,
          u: slots[slot].cand_expect.u,
          t: slots[slot].cand_expect.t
      };
      accepted = accepting;
    end
    if (accepted) begin
      apply_hit(slot, hit);
    end
    slots[slot].phase = PH_LEAF;
    slots[slot].leaf_from_verdict = 1'b1;
    // A refused procedural TERMINATE acts as IGNORE (Closest hit)
    slots[slot].expect_terminate = accepted &&
        ((verdict.kind == VERDICT_TERMINATE) || slots[slot].flags[RAY_FLAG_TERMINATE_FIRST]);
    verdicts_applied++;
  endfunction

  // Retire event expected in the next cycle
  bit retire_expected;
  logic [CTX_W-1:0] retire_ctx_expected;
  logic retire_epoch_expected;

  // Checks of every cycle, made before the edge moves the design
  always @(posedge clk) begin
    if (!rst_n) begin
      retire_expected = 1'b0;
      if (hit_valid || cand_valid || verdict_ready || evt.retire_valid) begin
        errors++;
        $error("port open during reset: hit_valid %b cand_valid %b verdict_ready %b", hit_valid,
               cand_valid, verdict_ready);
      end
    end else begin
      cycle++;
      if (tri_valid && tri_gap) begin
        errors++;
        $error("triangle result in the cycle that a hold emptied");
      end
      if (!TRAVERSAL && tri_hold) begin
        errors++;
        $error("hold raised in the sort-only build");
      end
      check_port();
      check_fairness();
      if (!TRAVERSAL) begin
        check_idle_traversal();
      end else begin
        check_leaf_done();
        check_verdict();
        check_candidate();
        check_slot_free();
      end
    end
  end

  task automatic check_port();
    hit_t result;
    int   source;
    result = hit_data;

    // A presented result holds until taken
    if (previous_stall && (!hit_valid || hit_data !== previous_data)) begin
      errors++;
      $error("result changed or dropped while stalled");
    end
    previous_stall = hit_valid && !hit_ready;
    previous_data  = hit_data;
    if (hit_valid && !hit_ready) begin
      stall_cycles++;
    end

    // Retire event in the cycle after every handshake
    if (evt.retire_valid !== retire_expected ||
        (evt.retire_valid && (evt.retire_ctx !== retire_ctx_expected ||
                              evt.retire_epoch !== retire_epoch_expected))) begin
      errors++;
      $error("retire event %b ctx %0d epoch %b does not match the port", evt.retire_valid,
             evt.retire_ctx, evt.retire_epoch);
    end
    retire_expected = hit_valid && hit_ready;
    retire_ctx_expected = result.ctx;
    retire_epoch_expected = result.epoch;

    if (!(hit_valid && hit_ready)) begin
      return;
    end
    source = int'(result.tag[TAG_W-1-:2]);
    if (source != int'(TAG_TRAVERSAL)) begin
      if (!external_expect.exists(int'(result.tag))) begin
        errors++;
        $error("result with tag %h was never sent", result.tag);
      end else begin
        if (result !== external_expect[int'(result.tag)]) begin
          errors++;
          $error("result %h, sent as %h", result, external_expect[int'(result.tag)]);
        end
        if (external_order[source].size() == 0 ||
            external_order[source][0] != int'(result.tag)) begin
          errors++;
          $error("source %0d result %h out of order", source, result.tag);
        end else begin
          void'(external_order[source].pop_front());
        end
        external_expect.delete(int'(result.tag));
        external_received[source]++;
      end
    end else begin
      check_traversal_result(result);
    end
  endtask

  task automatic check_traversal_result(hit_t result);
    int slot;
    hit_t expected;
    status_e status;
    if (!tag_slot.exists(int'(result.tag))) begin
      errors++;
      $error("traversal result with unknown tag %h", result.tag);
      return;
    end
    slot = tag_slot[int'(result.tag)];
    if (slots[slot].phase != PH_DONE || slots[slot].result_taken) begin
      errors++;
      $error("result for slot %0d, which has not finished or already returned", slot);
      return;
    end
    status = slots[slot].cut_by_abort ? ST_ABORTED : slots[slot].finish_status;
    expected = expected_result(
        slots[slot].tag,
        slots[slot].ctx,
        slots[slot].epoch,
        status,
        slots[slot].has_hit,
        slots[slot].best
    );
    if (result !== expected) begin
      errors++;
      $error("slot %0d result %h, expected %h", slot, result, expected);
    end
    slots[slot].result_taken = 1'b1;
    last_result[slot] = result;
    tag_slot.delete(int'(result.tag));
    results_checked++;
  endtask

  // Round robin: a waiting source sees at most three other results go ahead of it
  task automatic check_fairness();
    logic [NUM_SOURCES-1:0] waiting;
    logic [NUM_SOURCES-1:0] served;
    for (int source = 0; source < NUM_EXTERNAL; source++) begin
      waiting[source] = source_valid[source];
      served[source] = source_valid[source] && source_ready[source];
      source_taken[source] = served[source];
    end
    waiting[TAG_TRAVERSAL] = u_dut.trav_valid;
    served[TAG_TRAVERSAL]  = u_dut.trav_valid && u_dut.trav_ready;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (!waiting[source] || served[source]) begin
        others_served[source] = 0;
      end else begin
        others_served[source] += $countones(served);
        if (others_served[source] > fairness_worst) begin
          fairness_worst = others_served[source];
        end
        if (others_served[source] > NUM_SOURCES - 1) begin
          errors++;
          $error("source %0d passed over %0d times", source, others_served[source]);
        end
      end
    end
  endtask

  // Coverage only: an owed verdict settled in the cycle its ray's result is taken
  if (TRAVERSAL) begin : g_release_race
    always @(posedge clk) begin
      if (rst_n && u_dut.g_traversal.u_cand.verdict_resolve &&
          u_dut.g_traversal.u_cand.taken_valid &&
          u_dut.g_traversal.u_cand.verdict_q_slot == u_dut.g_traversal.u_cand.taken_slot) begin
        release_races++;
      end
    end
  end

  task automatic check_idle_traversal();
    if (cand_valid || verdict_ready || leaf_done.valid || slot_free.valid) begin
      errors++;
      $error("traversal port active in the sort-only build");
    end
  endtask

  task automatic check_leaf_done();
    int slot;
    bit terminate;
    bit aborting;
    if (!leaf_done.valid) begin
      return;
    end
    slot = int'(leaf_done.data.slot);
    terminate = leaf_done.data.terminate;
    aborting = ctx_abort[slots[slot].ctx];
    leaves_checked++;
    if (slots[slot].phase == PH_LEAF) begin
      if (terminate != slots[slot].expect_terminate &&
          !(aborting && terminate && slots[slot].leaf_from_verdict)) begin
        errors++;
        $error("slot %0d leaf done with terminate %b, expected %b", slot, terminate,
               slots[slot].expect_terminate);
      end
    end else if (slots[slot].phase == PH_CAND && aborting && terminate) begin
      slots[slot].cut_by_abort = 1'b1;
      abort_cuts++;
    end else begin
      errors++;
      $error("leaf done for slot %0d in phase %s", slot, slots[slot].phase.name());
      return;
    end
    slots[slot].phase = PH_READY;
    if (terminate) begin
      slots[slot].steps_left = 0;
    end

    // Closest t as the testers see it
    if (!aborting && closest_t[slot] !== slot_tc(slot)) begin
      errors++;
      $error("slot %0d closest_t %h, expected %h", slot, closest_t[slot], slot_tc(slot));
    end
  endtask

  task automatic check_verdict();
    if (verdict_valid && verdict_ready) begin
      take_verdict(verdict_t'(verdict_data));
    end
    verdict_taken = verdict_valid && verdict_ready;
  endtask

  task automatic check_candidate();
    int slot;
    cand_t cand;
    cand = cand_data;
    if (previous_cand_stall && (!cand_valid || cand_data !== previous_cand_data)) begin
      errors++;
      $error("candidate changed or dropped while stalled");
    end
    previous_cand_stall = cand_valid && !cand_ready;
    previous_cand_data  = cand_data;
    if (!(cand_valid && cand_ready)) begin
      return;
    end
    slot = int'(cand.slot);
    if (!slots[slot].cand_pending || slots[slot].cand_seen || slots[slot].phase == PH_FREE) begin
      errors++;
      $error("candidate for slot %0d, which has none pending", slot);
      return;
    end
    if (cand !== slots[slot].cand_expect) begin
      errors++;
      $error("slot %0d candidate %h, expected %h", slot, cand, slots[slot].cand_expect);
    end
    if (slots[slot].cut_by_abort) begin
      late_candidates++;
    end
    slots[slot].cand_pending = 1'b0;
    slots[slot].cand_seen = 1'b1;
    candidates_checked++;
    if (auto_verdicts) begin
      plan_verdict(slot, longint'($urandom_range(0, verdict_delay_max)));
    end
  endtask

  task automatic check_slot_free();
    int slot;
    if (!slot_free.valid) begin
      return;
    end
    slot = int'(slot_free.data);
    if (slots[slot].phase != PH_DONE || !slots[slot].result_taken ||
        (slots[slot].cand_seen && !slots[slot].verdict_sent)) begin
      errors++;
      $error("slot %0d freed in phase %s, result taken %b, verdict owed %b", slot,
             slots[slot].phase.name(), slots[slot].result_taken,
             slots[slot].cand_seen && !slots[slot].verdict_sent);
    end
    slots[slot].phase = PH_FREE;
    slots[slot].cand_pending = 1'b0;
    slots_freed++;
  endtask

  // One cycle of stimulus, driven on the falling edge
  task automatic step();
    @(negedge clk);
    init_valid   = 1'b0;
    tri_valid    = 1'b0;
    proc_valid   = 1'b0;
    finish_valid = 1'b0;
    hit_ready    = chance(hit_ready_percent) || (cycle + 1 == hit_pulse_cycle);
    cand_ready   = chance(cand_ready_percent);
    drive_external();
    if (TRAVERSAL) begin
      drive_verdict();
      if (traffic) begin
        drive_traffic();
      end
    end
  endtask

  task automatic drive_external();
    for (int source = 0; source < NUM_EXTERNAL; source++) begin
      if (source_valid[source] && !source_taken[source]) begin
        continue;
      end
      source_taken[source] = 1'b0;
      source_valid[source] = 1'b0;
      if (generate_external && chance(source_percent[source])) begin
        hit_t result;
        result = '0;
        result.inst_id = 32'hffff_ffff;
        result.ctx = CTX_W'($urandom);
        result.epoch = 1'($urandom);
        result.tag = take_tag(source);
        result.status = (source == 0) ? ST_INVALID : (source == 1) ? ST_ABORTED : ST_FAULT;
        if (external_expect.exists(int'(result.tag))) begin
          errors++;
          $error("tag %h reused while outstanding", result.tag);
        end
        external_expect[int'(result.tag)] = result;
        external_order[source].push_back(int'(result.tag));
        source_valid[source] = 1'b1;
        source_data[source]  = result;
        external_sent[source]++;
      end
    end
  endtask

  task automatic drive_verdict();
    if (verdict_valid && !verdict_taken) begin
      return;
    end
    verdict_taken = 1'b0;
    verdict_valid = 1'b0;
    for (int index = 0; index < verdict_plans.size(); index++) begin
      if (verdict_plans[index].due <= cycle) begin
        verdict_valid = 1'b1;
        verdict_data = '0;
        verdict_data[31:0] = verdict_plans[index].t;
        verdict_data[39:32] = SLOT_W'(verdict_plans[index].slot);
        verdict_data[41:40] = verdict_plans[index].kind;
        verdict_data[63:42] = $urandom;
        if (chance(duplicate_percent)) begin
          verdict_plans.push_back('{verdict_plans[index].slot, verdict_plans[index].kind,
                                  verdict_plans[index].t, cycle});
        end
        verdict_plans.delete(index);
        return;
      end
    end

    // A verdict for a slot without a candidate outstanding is taken and dropped
    if (chance(stray_percent)) begin
      int slot;
      slot = $urandom_range(NUM_SLOTS - 1);
      if (!(slots[slot].cand_seen && !slots[slot].verdict_sent)) begin
        verdict_valid = 1'b1;
        verdict_data = {$urandom, $urandom};
        verdict_data[39:32] = SLOT_W'(slot);
        verdict_data[41:40] = 2'($urandom_range(2));
        strays_sent++;
      end
    end
  endtask

  // Random record for a triangle of the slot, with t inside [tmin, tc]
  function automatic ref_hit_t random_triangle(int slot);
    ref_hit_t record;
    logic [31:0] tc;
    logic [31:0] span;
    tc = slot_tc(slot);
    record = '{
        front_face: 1'($urandom),
        inst_id: (chance(50)) ? 32'hffff_ffff : 32'($urandom_range(3)),
        prim_id: 32'($urandom_range(3)),
        v: random_word(),
        u: random_word(),
        t: '0
    };
    span = tc - slots[slot].tmin;
    if (slots[slot].has_hit && chance(40)) begin
      record.t = tc;
    end else if (chance(10)) begin
      record.t = slots[slot].tmin;
    end else begin
      record.t = slots[slot].tmin + 32'($urandom_range(0, int'(span & 32'h7fff_ffff)));
    end
    return record;
  endfunction

  task automatic drive_traffic();
    int start;
    bit tri_done;
    bit proc_done;
    bit finish_done;

    // Admit a ray into a free slot of a context that is not aborting
    if (launching && chance(launch_percent)) begin
      start = $urandom_range(NUM_SLOTS - 1);
      for (int offset = 0; offset < NUM_SLOTS; offset++) begin
        int slot;
        logic [CTX_W-1:0] ctx;
        slot = (start + offset) % NUM_SLOTS;
        ctx  = CTX_W'($urandom_range(NUM_CTX - 1));
        if (slots[slot].phase == PH_FREE && !ctx_abort[ctx]) begin
          logic [31:0] tmin;
          logic [31:0] tmax;
          tmin = chance(20) ? 32'h0000_0000 : 32'h3f00_0000 + 32'($urandom_range(0, 32'h0080_0000));
          tmax = chance(15) ? INF_BITS : tmin + 32'($urandom_range(1, 32'h0200_0000));
          drive_init(slot, ctx, 8'($urandom_range(0, 1)), tmin, tmax);
          break;
        end
      end
    end

    // Take the next step of a few ready rays
    tri_done = 1'b0;
    proc_done = 1'b0;
    finish_done = 1'b0;
    start = $urandom_range(NUM_SLOTS - 1);
    for (int offset = 0; offset < NUM_SLOTS; offset++) begin
      int slot;
      slot = (start + offset) % NUM_SLOTS;
      if (slots[slot].phase != PH_READY || (init_valid && int'(init_data.slot) == slot)) begin
        continue;
      end
      if (ctx_abort[slots[slot].ctx] || slots[slot].steps_left == 0) begin
        if (!finish_done) begin
          status_e status;
          // A ray cut by an abort returns ABORTED whatever status ends it
          if (slots[slot].cut_by_abort) begin
            status = chance(50) ? ST_HIT : chance(50) ? ST_FAULT : ST_ABORTED;
          end else if (ctx_abort[slots[slot].ctx]) begin
            status = ST_ABORTED;
          end else begin
            status = chance(8) ? ST_FAULT : ST_HIT;
          end
          drive_finish(slot, status);
          finish_done = 1'b1;
        end
      end else if (chance(25)) begin
        if (!proc_done) begin
          drive_proc(slot, 32'($urandom_range(3)), chance(50) ? 32'hffff_ffff : 32'($urandom_range(3
                     )));
          slots[slot].steps_left--;
          proc_done = 1'b1;
        end
      end else if (!tri_done && !tri_gap) begin
        int kind;
        kind = $urandom_range(99);
        drive_tri(slot, kind >= 25, kind < 65, random_triangle(slot));
        slots[slot].steps_left--;
        tri_done = 1'b1;
      end
      if (tri_done && proc_done && finish_done) begin
        break;
      end
    end
  endtask

  // Helpers of the directed tests
  task automatic wait_phase(int slot, phase_e phase, string what);
    int waited;
    waited = 0;
    while (slots[slot].phase != phase) begin
      step();
      waited++;
      if (waited > WAIT_LIMIT) begin
        errors++;
        $error("slot %0d: no %s after %0d cycles", slot, what, WAIT_LIMIT);
        return;
      end
    end
  endtask

  task automatic wait_candidate(int slot);
    int waited;
    waited = 0;
    while (!slots[slot].cand_seen) begin
      step();
      waited++;
      if (waited > WAIT_LIMIT) begin
        errors++;
        $error("slot %0d: no candidate after %0d cycles", slot, WAIT_LIMIT);
        return;
      end
    end
  endtask

  task automatic expect_closest(int slot, logic [31:0] t, logic [31:0] prim_id,
                                logic [31:0] inst_id, string what);
    if (closest_t[slot] !== t || slots[slot].best.prim_id !== prim_id ||
        slots[slot].best.inst_id !== inst_id) begin
      errors++;
      $error("%s: closest %h prim %0d inst %0h, expected %h prim %0d inst %0h", what,
             closest_t[slot], slots[slot].best.prim_id, slots[slot].best.inst_id, t, prim_id,
             inst_id);
    end
  endtask

  task automatic directed_tri(int slot, bit opaque, logic [31:0] t, logic [31:0] prim_id,
                              logic [31:0] inst_id, logic [31:0] u, bit terminate);
    ref_hit_t record;
    step();
    record = '{front_face: 1'b1, inst_id: inst_id, prim_id: prim_id, v: ~u, u: u, t: t};
    while (tri_gap) step();
    drive_tri(slot, 1'b1, opaque, record);
    if (opaque) begin
      wait_phase(slot, PH_READY, "leaf done");
      if (slots[slot].expect_terminate != terminate) begin
        errors++;
        $error("slot %0d: terminate %b, expected %b", slot, slots[slot].expect_terminate,
               terminate);
      end
    end else begin
      wait_candidate(slot);
    end
  endtask

  task automatic directed_verdict(int slot, verdict_kind_e kind, logic [31:0] t, bit terminate);
    plan_directed_verdict(slot, kind, t);
    wait_phase(slot, PH_READY, "leaf done after a verdict");
    if (slots[slot].expect_terminate != terminate) begin
      errors++;
      $error("slot %0d: verdict terminate %b, expected %b", slot, slots[slot].expect_terminate,
             terminate);
    end
  endtask

  task automatic directed_finish(int slot, status_e status, hit_t expected);
    step();
    drive_finish(slot, status);
    wait_phase(slot, PH_FREE, "slot release");
    if (last_result[slot] !== expected) begin
      errors++;
      $error("slot %0d: result %h, expected %h", slot, last_result[slot], expected);
    end
  endtask

  function automatic hit_t literal_result(int slot, status_e status, logic [31:0] t, logic [31:0] u,
                                          logic [31:0] v, logic [31:0] prim_id,
                                          logic [31:0] inst_id, bit front_face);
    hit_t result;
    result = '0;
    result.tag = slots[slot].tag;
    result.ctx = slots[slot].ctx;
    result.epoch = slots[slot].epoch;
    result.status = status;
    result.t = t;
    result.u = u;
    result.v = v;
    result.prim_id = prim_id;
    result.inst_id = inst_id;
    result.front_face = front_face;
    return result;
  endfunction

  task automatic quiet_phase();
    traffic = 1'b0;
    launching = 1'b0;
    auto_verdicts = 1'b0;
    generate_external = 1'b0;
    stray_percent = 0;
    duplicate_percent = 0;
    hit_ready_percent = 100;
    cand_ready_percent = 100;
  endtask

  // Equal t keeps the lower primitive, then the lower instance
  task automatic test_tie_rule();
    localparam int SLOT = 5;
    localparam int ZERO_SLOT = 6;
    $display("[%0d] tie rule", cycle);
    quiet_phase();
    step();
    drive_init(SLOT, 2'd1, 8'h00, 32'h3f80_0000, 32'h42c8_0000);
    directed_tri(SLOT, 1'b1, 32'h4000_0000, 32'd10, 32'd3, 32'h1111_1111, 1'b0);
    expect_closest(SLOT, 32'h4000_0000, 32'd10, 32'd3, "first hit");
    directed_tri(SLOT, 1'b1, 32'h4000_0000, 32'd12, 32'd0, 32'h2222_2222, 1'b0);
    expect_closest(SLOT, 32'h4000_0000, 32'd10, 32'd3, "equal t, higher primitive");
    directed_tri(SLOT, 1'b1, 32'h4000_0000, 32'd10, 32'd1, 32'h3333_3333, 1'b0);
    expect_closest(SLOT, 32'h4000_0000, 32'd10, 32'd1, "equal t and primitive, lower instance");
    directed_tri(SLOT, 1'b1, 32'h4000_0000, 32'd10, 32'd1, 32'h4444_4444, 1'b0);
    expect_closest(SLOT, 32'h4000_0000, 32'd10, 32'd1, "identical hit");
    directed_tri(SLOT, 1'b1, 32'h4000_0000, 32'd4, 32'd9, 32'h5555_5555, 1'b0);
    expect_closest(SLOT, 32'h4000_0000, 32'd4, 32'd9, "equal t, lower primitive");
    directed_tri(SLOT, 1'b1, 32'h3fff_ffff, 32'd4, 32'd9, 32'h6666_6666, 1'b0);
    expect_closest(SLOT, 32'h3fff_ffff, 32'd4, 32'd9, "one ulp nearer");
    directed_tri(SLOT, 1'b1, 32'h3fc0_0000, 32'd99, 32'd99, 32'h7777_7777, 1'b0);
    expect_closest(SLOT, 32'h3fc0_0000, 32'd99, 32'd99, "nearer");
    directed_finish(SLOT, ST_HIT, literal_result(
                    SLOT, ST_HIT, 32'h3fc0_0000, 32'h7777_7777, 32'h8888_8888, 32'd99, 32'd99, 1'b1
                    ));

    // Both zeros are equal, so the primitive decides
    step();
    drive_init(ZERO_SLOT, 2'd2, 8'h00, 32'h8000_0000, 32'h3f80_0000);
    directed_tri(ZERO_SLOT, 1'b1, 32'h0000_0000, 32'd7, 32'd5, 32'h0000_0001, 1'b0);
    directed_tri(ZERO_SLOT, 1'b1, 32'h8000_0000, 32'd3, 32'd5, 32'h0000_0002, 1'b0);
    expect_closest(ZERO_SLOT, 32'h8000_0000, 32'd3, 32'd5, "negative zero, lower primitive");
    directed_tri(ZERO_SLOT, 1'b1, 32'h0000_0000, 32'd3, 32'd4, 32'h0000_0003, 1'b0);
    expect_closest(ZERO_SLOT, 32'h0000_0000, 32'd3, 32'd4, "positive zero, lower instance");
    directed_finish(
        ZERO_SLOT, ST_HIT, literal_result(
        ZERO_SLOT, ST_HIT, 32'h0000_0000, 32'h0000_0003, 32'hffff_fffc, 32'd3, 32'd4, 1'b1));
  endtask

  // Candidates and each verdict kind, with the procedural range
  task automatic test_verdicts();
    localparam int SLOT = 17;
    localparam int TERMINATE_SLOT = 18;
    localparam int STRAY_SLOT = 19;
    logic [CAND_W-1:0] expected;
    $display("[%0d] verdicts", cycle);
    quiet_phase();
    step();
    drive_init(SLOT, 2'd3, 8'h00, 32'h3f80_0000, 32'h4120_0000);
    directed_tri(SLOT, 1'b0, 32'h40a0_0000, 32'd1, 32'd2, 32'h1234_5678, 1'b0);
    expected = {
      4'h0,
      8'(SLOT),
      1'b1,
      1'b0,
      2'd3,
      slots[SLOT].tag,
      32'd2,
      32'd1,
      32'hedcb_a987,
      32'h1234_5678,
      32'h40a0_0000
    };
    if (slots[SLOT].cand_expect !== expected) begin
      errors++;
      $error("triangle candidate layout %h, expected %h", slots[SLOT].cand_expect, expected);
    end
    directed_verdict(SLOT, VERDICT_IGNORE, 32'h0, 1'b0);
    expect_closest(SLOT, 32'h4120_0000, 32'd0, 32'd0, "ignored candidate");

    directed_tri(SLOT, 1'b0, 32'h40a0_0000, 32'd1, 32'd2, 32'h1234_5678, 1'b0);
    directed_verdict(SLOT, VERDICT_ACCEPT, 32'h0, 1'b0);
    expect_closest(SLOT, 32'h40a0_0000, 32'd1, 32'd2, "accepted triangle");

    step();
    drive_proc(SLOT, 32'd7, 32'd2);
    wait_candidate(SLOT);
    expected = {4'h0, 8'(SLOT), 1'b0, 1'b1, 2'd3, slots[SLOT].tag, 32'd2, 32'd7, 96'h0};
    if (slots[SLOT].cand_expect !== expected) begin
      errors++;
      $error("procedural candidate layout %h, expected %h", slots[SLOT].cand_expect, expected);
    end
    directed_verdict(SLOT, VERDICT_ACCEPT, 32'h40c0_0000, 1'b0);
    expect_closest(SLOT, 32'h40a0_0000, 32'd1, 32'd2, "procedural t beyond the closest hit");

    step();
    drive_proc(SLOT, 32'd7, 32'd2);
    wait_candidate(SLOT);
    directed_verdict(SLOT, VERDICT_ACCEPT, 32'h3f00_0000, 1'b0);
    expect_closest(SLOT, 32'h40a0_0000, 32'd1, 32'd2, "procedural t below tmin");

    step();
    drive_proc(SLOT, 32'd7, 32'd2);
    wait_candidate(SLOT);
    directed_verdict(SLOT, VERDICT_ACCEPT, NAN_BITS, 1'b0);
    expect_closest(SLOT, 32'h40a0_0000, 32'd1, 32'd2, "procedural NaN");

    step();
    drive_proc(SLOT, 32'd7, 32'd2);
    wait_candidate(SLOT);
    directed_verdict(SLOT, VERDICT_ACCEPT, 32'h40a0_0000, 1'b0);
    expect_closest(SLOT, 32'h40a0_0000, 32'd1, 32'd2, "procedural tie, higher primitive");

    step();
    drive_proc(SLOT, 32'd0, 32'd9);
    wait_candidate(SLOT);
    directed_verdict(SLOT, VERDICT_ACCEPT, 32'h40a0_0000, 1'b0);
    expect_closest(SLOT, 32'h40a0_0000, 32'd0, 32'd9, "procedural tie, lower primitive");

    step();
    drive_proc(SLOT, 32'd5, 32'd5);
    wait_candidate(SLOT);
    directed_verdict(SLOT, VERDICT_ACCEPT, 32'h3f80_0000, 1'b0);
    expect_closest(SLOT, 32'h3f80_0000, 32'd5, 32'd5, "procedural t equal to tmin");

    step();
    drive_proc(SLOT, 32'd0, 32'd0);
    wait_candidate(SLOT);
    directed_verdict(SLOT, VERDICT_TERMINATE, 32'h41a0_0000, 1'b0);
    expect_closest(SLOT, 32'h3f80_0000, 32'd5, 32'd5, "terminate outside the range");
    directed_finish(SLOT, ST_HIT, literal_result(
                    SLOT, ST_HIT, 32'h3f80_0000, 32'h0, 32'h0, 32'd5, 32'd5, 1'b0));

    // Terminate on a triangle accepts it and ends the ray
    step();
    drive_init(TERMINATE_SLOT, 2'd0, 8'h00, 32'h0000_0000, INF_BITS);
    directed_tri(TERMINATE_SLOT, 1'b0, 32'h4480_0000, 32'd3, 32'hffff_ffff, 32'h0bad_cafe, 1'b0);
    directed_verdict(TERMINATE_SLOT, VERDICT_TERMINATE, 32'h0, 1'b1);
    expect_closest(TERMINATE_SLOT, 32'h4480_0000, 32'd3, 32'hffff_ffff, "terminated triangle");
    directed_finish(TERMINATE_SLOT, ST_HIT, literal_result(
                    TERMINATE_SLOT,
                    ST_HIT,
                    32'h4480_0000,
                    32'h0bad_cafe,
                    32'hf452_3501,
                    32'd3,
                    32'hffff_ffff,
                    1'b1
                    ));

    // A verdict with no candidate outstanding is taken and changes nothing
    step();
    drive_init(STRAY_SLOT, 2'd0, 8'h00, 32'h0000_0000, 32'h3f80_0000);
    plan_directed_verdict(STRAY_SLOT, VERDICT_TERMINATE, 32'h3f00_0000);
    plan_directed_verdict(200, VERDICT_ACCEPT, 32'h3f00_0000);
    repeat (20) step();
    if (verdict_plans.size() != 0 || verdict_valid) begin
      errors++;
      $error("verdicts without a candidate were not taken");
    end
    directed_finish(STRAY_SLOT, ST_HIT, literal_result(
                    STRAY_SLOT, ST_MISS, '0, '0, '0, '0, 32'hffff_ffff, 1'b0));
  endtask

  // The ray flag ends a ray at its first accepted hit
  task automatic test_terminate_first();
    localparam int SLOT = 40;
    localparam int PROC_SLOT = 41;
    $display("[%0d] terminate on first hit", cycle);
    quiet_phase();
    step();
    drive_init(SLOT, 2'd1, 8'h01, 32'h0000_0000, 32'h4000_0000);
    step();
    drive_tri(SLOT, 1'b0, 1'b1, '0);
    wait_phase(SLOT, PH_READY, "leaf done of a miss");
    directed_tri(SLOT, 1'b0, 32'h3f80_0000, 32'd1, 32'd1, 32'h1, 1'b0);
    directed_verdict(SLOT, VERDICT_IGNORE, 32'h0, 1'b0);
    directed_tri(SLOT, 1'b1, 32'h3f80_0000, 32'd1, 32'd1, 32'h2, 1'b1);
    directed_finish(SLOT, ST_HIT, literal_result(
                    SLOT, ST_HIT, 32'h3f80_0000, 32'h2, 32'hffff_fffd, 32'd1, 32'd1, 1'b1));

    step();
    drive_init(PROC_SLOT, 2'd1, 8'h01, 32'h3f80_0000, 32'h4000_0000);
    step();
    drive_proc(PROC_SLOT, 32'd8, 32'd8);
    wait_candidate(PROC_SLOT);
    directed_verdict(PROC_SLOT, VERDICT_ACCEPT, 32'h4040_0000, 1'b0);
    step();
    drive_proc(PROC_SLOT, 32'd8, 32'd8);
    wait_candidate(PROC_SLOT);
    directed_verdict(PROC_SLOT, VERDICT_ACCEPT, 32'h3fc0_0000, 1'b1);
    directed_finish(PROC_SLOT, ST_HIT, literal_result(
                    PROC_SLOT, ST_HIT, 32'h3fc0_0000, '0, '0, 32'd8, 32'd8, 1'b0));
  endtask

  // FAULT and ABORTED endings clear the hit fields
  task automatic test_endings();
    localparam int SLOT = 60;
    $display("[%0d] fault and aborted endings", cycle);
    quiet_phase();
    step();
    drive_init(SLOT, 2'd2, 8'h00, 32'h0000_0000, 32'h4000_0000);
    directed_tri(SLOT, 1'b1, 32'h3f80_0000, 32'd1, 32'd1, 32'h2, 1'b0);
    directed_finish(SLOT, ST_FAULT, literal_result(
                    SLOT, ST_FAULT, '0, '0, '0, '0, 32'hffff_ffff, 1'b0));
    step();
    drive_init(SLOT, 2'd2, 8'h00, 32'h0000_0000, 32'h4000_0000);
    directed_tri(SLOT, 1'b1, 32'h3f80_0000, 32'd1, 32'd1, 32'h2, 1'b0);
    directed_finish(SLOT, ST_ABORTED, literal_result(
                    SLOT, ST_ABORTED, '0, '0, '0, '0, 32'hffff_ffff, 1'b0));
  endtask

  // Abort while rays wait: presented candidates keep their slot until the verdict, queued ones drop
  task automatic test_abort_waiting();
    localparam int FIRST = 100;
    localparam int COUNT = 8;
    localparam int OTHER = 120;
    int presented;
    int cut;
    int seen_before;
    $display("[%0d] abort while awaiting verdicts", cycle);
    quiet_phase();
    cand_ready_percent = 0;
    step();
    drive_init(OTHER, 2'd2, 8'h00, 32'h0000_0000, 32'h4000_0000);
    for (int index = 0; index < COUNT; index++) begin
      step();
      drive_init(FIRST + index, 2'd1, 8'h00, 32'h0000_0000, 32'h4000_0000);
    end
    step();
    drive_proc(OTHER, 32'd1, 32'd1);
    for (int index = 0; index < COUNT; index++) begin
      step();
      if (index % 2 == 0) begin
        drive_proc(FIRST + index, 32'd2, 32'd2);
      end else begin
        drive_tri(FIRST + index, 1'b1, 1'b0, '{1'b0, 32'd3, 32'd3, 32'h1, 32'h1, 32'h3f80_0000});
      end
    end

    // Let two candidates out, then raise the abort with the port stalled
    repeat (10) step();
    cand_ready_percent = 100;
    seen_before = candidates_checked;
    while (candidates_checked < seen_before + 2) step();
    cand_ready_percent = 0;
    step();
    ctx_abort[1] = 1'b1;
    repeat (40) step();
    cut = 0;
    for (int index = 0; index < COUNT; index++) begin
      if (slots[FIRST+index].cut_by_abort) cut++;
    end
    if (cut != COUNT || slots[OTHER].phase != PH_CAND) begin
      errors++;
      $error("abort ended %0d of %0d waiting rays; the other context is in %s", cut, COUNT,
             slots[OTHER].phase.name());
    end

    // Finish the aborted rays; presented ones must wait for their verdict
    for (int index = 0; index < COUNT; index++) begin
      step();
      drive_finish(FIRST + index,
                   (index % 3 == 0) ? ST_HIT : (index % 3 == 1) ? ST_FAULT : ST_ABORTED);
    end
    cand_ready_percent = 100;
    repeat (40) step();
    presented = 0;
    for (int index = 0; index < COUNT; index++) begin
      int slot;
      slot = FIRST + index;
      if (slots[slot].cand_seen) begin
        presented++;
        if (slots[slot].phase == PH_FREE) begin
          errors++;
          $error("slot %0d freed before its verdict", slot);
        end
      end else if (slots[slot].phase != PH_FREE) begin
        errors++;
        $error("slot %0d with a dropped candidate was not freed", slot);
      end
    end
    if (presented > 2 + OUT_BUFFER) begin
      errors++;
      $error("%0d candidates presented, at most %0d expected", presented, 2 + OUT_BUFFER);
    end
    $display("abort: %0d waiting rays ended, %0d candidates presented, %0d dropped", cut,
             presented, COUNT - presented);
    ctx_abort[1] = 1'b0;

    // Owed verdicts release the slots
    for (int index = 0; index < COUNT; index++) begin
      if (slots[FIRST+index].cand_seen) begin
        plan_directed_verdict(FIRST + index, VERDICT_ACCEPT, 32'h3f80_0000);
      end
    end
    for (int index = 0; index < COUNT; index++) begin
      wait_phase(FIRST + index, PH_FREE, "release after the owed verdict");
    end

    // The other context carries on
    wait_candidate(OTHER);
    directed_verdict(OTHER, VERDICT_ACCEPT, 32'h3f80_0000, 1'b0);
    directed_finish(OTHER, ST_HIT, literal_result(
                    OTHER, ST_HIT, 32'h3f80_0000, '0, '0, 32'd1, 32'd1, 1'b0));
  endtask

  // A second verdict for one candidate is dropped, however close behind the first
  task automatic test_duplicate_verdict();
    localparam int SLOT = 70;
    $display("[%0d] duplicate verdicts", cycle);
    quiet_phase();
    step();
    drive_init(SLOT, 2'd0, 8'h00, 32'h0000_0000, 32'h4000_0000);
    for (int gap = 0; gap < 3; gap++) begin
      step();
      drive_proc(SLOT, 32'd1, 32'd1);
      wait_candidate(SLOT);
      plan_directed_verdict(SLOT, VERDICT_ACCEPT, 32'h3f80_0000);
      repeat (gap) step();
      plan_directed_verdict(SLOT, VERDICT_TERMINATE, 32'h3f00_0000);
      wait_phase(SLOT, PH_READY, "leaf done after a verdict");
      repeat (10) step();
      if (slots[SLOT].expect_terminate || verdict_plans.size() != 0) begin
        errors++;
        $error("duplicate verdict %0d cycles behind was acted on", gap);
      end
    end
    directed_finish(SLOT, ST_HIT, literal_result(
                    SLOT, ST_HIT, 32'h3f80_0000, '0, '0, 32'd1, 32'd1, 1'b0));
  endtask

  // Abort of waiting rays while a triangle result arrives in every cycle
  task automatic test_abort_under_traffic();
    localparam int WAITERS = 24;
    localparam int WAIT_FIRST = 160;
    localparam int BUSY = 64;
    localparam int BOUND = ABORT_PICK_BOUND + PARK_BOUND + 4;
    int next_busy;
    int cut;
    int waited;
    int gaps;
    int finished;
    $display("[%0d] abort of waiting rays under continuous leaf traffic, bound %0d cycles", cycle,
             BOUND);
    quiet_phase();
    cand_ready_percent = 0;
    for (int index = 0; index < WAITERS; index++) begin
      step();
      drive_init(WAIT_FIRST + index, 2'd1, 8'h00, 32'h0000_0000, 32'h4000_0000);
    end
    for (int index = 0; index < WAITERS; index++) begin
      step();
      drive_proc(WAIT_FIRST + index, 32'(index), 32'(index));
    end
    for (int index = 0; index < BUSY; index++) begin
      step();
      drive_init(index, 2'd2, 8'h00, 32'h0000_0000, 32'h4000_0000);
    end
    repeat (4) step();

    // Keep a triangle result on the port in every cycle, then raise the abort
    next_busy = 0;
    gaps = 0;
    waited = -1;
    for (int count = 0; count < 20 + 4 * BOUND; count++) begin
      bit driven;
      step();
      if (count == 20) ctx_abort[1] = 1'b1;
      driven = 1'b0;
      for (int offset = 0; offset < BUSY && !driven; offset++) begin
        int slot;
        slot = (next_busy + offset) % BUSY;
        if (slots[slot].phase == PH_READY && !tri_gap) begin
          drive_tri(slot, 1'b0, 1'b1, random_triangle(slot));
          next_busy = (slot + 1) % BUSY;
          driven = 1'b1;
        end
      end
      if (!driven) gaps++;
      cut = 0;
      for (int index = 0; index < WAITERS; index++) begin
        if (slots[WAIT_FIRST+index].cut_by_abort) cut++;
      end
      if (count >= 20 && cut == WAITERS) begin
        waited = count - 20;
        break;
      end
    end
    $display("abort under traffic: %0d of %0d waiting rays ended after %0d cycles, %0d cycles without a triangle result",
             cut, WAITERS, waited, gaps);
    if (waited < 0 || waited > BOUND) begin
      errors++;
      $error("abort ended %0d of %0d waiting rays, bound %0d cycles", cut, WAITERS, BOUND);
    end
    if (gaps != 0) begin
      errors++;
      $error("leaf traffic had %0d idle cycles, so the bound was not tested", gaps);
    end

    // Finish every ray
    finished = 0;
    while (finished < WAITERS + BUSY) begin
      bit done;
      step();
      done = 1'b0;
      for (int index = 0; index < WAITERS + BUSY && !done; index++) begin
        int slot;
        slot = (index < BUSY) ? index : WAIT_FIRST + index - BUSY;
        if (slots[slot].phase == PH_READY) begin
          drive_finish(slot, (index < BUSY) ? ST_HIT : ST_ABORTED);
          finished++;
          done = 1'b1;
        end
      end
    end
    // Candidates already in the output buffer still go out, and their verdicts release the slots
    cand_ready_percent = 100;
    repeat (20) step();
    ctx_abort[1] = 1'b0;
    for (int index = 0; index < WAITERS; index++) begin
      if (slots[WAIT_FIRST+index].cand_seen && !slots[WAIT_FIRST+index].verdict_sent) begin
        plan_directed_verdict(WAIT_FIRST + index, VERDICT_ACCEPT, 32'h3f80_0000);
      end
    end
    drain();
  endtask

  // Verdicts while a triangle result arrives in every cycle the tester's pops allow
  task automatic test_verdicts_under_traffic();
    localparam int WAITERS = 16;
    localparam int WAIT_FIRST = 200;
    localparam int BUSY = 64;
    localparam int STRAYS = 4;
    localparam int LIMIT = 40 + (WAITERS + STRAYS) * (VERDICT_WAIT_BOUND + 4);
    int next_busy;
    int gaps;
    int holds;
    int stall;
    int worst;
    int settled;
    int count;
    $display("[%0d] verdicts under continuous triangle results, bound %0d cycles", cycle,
             VERDICT_WAIT_BOUND);
    quiet_phase();

    // Give every waiter a candidate, triangle and procedural in turn
    for (int index = 0; index < WAITERS; index++) begin
      step();
      drive_init(WAIT_FIRST + index, 2'(index), 8'(index % 2), 32'h0000_0000, 32'h4000_0000);
    end
    for (int index = 0; index < WAITERS; index++) begin
      step();
      while (tri_gap) step();
      if (index % 2 == 0) begin
        drive_proc(WAIT_FIRST + index, 32'(index), 32'(index));
      end else begin
        drive_tri(WAIT_FIRST + index, 1'b1, 1'b0, random_triangle(WAIT_FIRST + index));
      end
    end
    for (int index = 0; index < BUSY; index++) begin
      step();
      drive_init(index, 2'(index), 8'h00, 32'h0000_0000, 32'h4000_0000);
    end
    for (int index = 0; index < WAITERS; index++) begin
      wait_candidate(WAIT_FIRST + index);
    end
    repeat (4) step();

    // Keep a triangle result on the port in every cycle that no hold emptied, send the verdicts
    // and a few strays, and time every verdict the port keeps waiting
    next_busy = 0;
    gaps = 0;
    holds = 0;
    stall = 0;
    worst = 0;
    settled = 0;
    for (count = 0; count < LIMIT; count++) begin
      bit driven;
      step();
      if (count == 20) begin
        for (int index = 0; index < WAITERS; index++) begin
          plan_directed_verdict(WAIT_FIRST + index, verdict_kind_e'(index % 3), 32'h3f00_0000);
          if (index % (WAITERS / STRAYS) == 0) begin
            plan_directed_verdict(index, VERDICT_ACCEPT, 32'h3f00_0000);
          end
        end
      end
      driven = 1'b0;
      for (int offset = 0; offset < BUSY && !driven && !tri_gap; offset++) begin
        int slot;
        slot = (next_busy + offset) % BUSY;
        if (slots[slot].phase == PH_READY) begin
          drive_tri(slot, 1'b1, 1'b1, random_triangle(slot));
          next_busy = (slot + 1) % BUSY;
          driven = 1'b1;
        end
      end
      if (tri_gap) begin
        holds++;
      end else if (!driven) begin
        gaps++;
      end
      if (verdict_valid && !verdict_ready) begin
        stall++;
        if (stall > worst) worst = stall;
      end else begin
        stall = 0;
      end
      settled = 0;
      for (int index = 0; index < WAITERS; index++) begin
        if (slots[WAIT_FIRST+index].verdict_sent && slots[WAIT_FIRST+index].phase == PH_READY) begin
          settled++;
        end
      end
      if (count > 20 && settled == WAITERS && verdict_plans.size() == 0 && !verdict_valid) begin
        break;
      end
    end
    $display(
        "verdicts under traffic: %0d of %0d settled in %0d cycles, longest wait %0d cycles, %0d held cycles, %0d other idle cycles",
        settled, WAITERS, count - 20, worst, holds, gaps);
    if (settled != WAITERS || worst > VERDICT_WAIT_BOUND) begin
      errors++;
      $error("%0d of %0d verdicts settled, a verdict waited %0d cycles, bound %0d", settled,
             WAITERS, worst, VERDICT_WAIT_BOUND);
    end
    if (holds == 0 || holds > WAITERS) begin
      errors++;
      $error("%0d held cycles for %0d verdicts", holds, WAITERS);
    end
    if (gaps != 0) begin
      errors++;
      $error(
          "triangle traffic had %0d idle cycles besides the held ones, so the bound was not tested",
          gaps);
    end

    // Finish every ray
    for (int index = 0; index < WAITERS + BUSY; index++) begin
      int slot;
      slot = (index < BUSY) ? index : WAIT_FIRST + index - BUSY;
      wait_phase(slot, PH_READY, "leaf done before the finish");
      step();
      drive_finish(slot, ST_HIT);
    end
    drain();
  endtask

  // The owed verdict of an aborted ray and its result taken in nearby cycles, each order
  task automatic test_release_race();
    localparam int SLOT = 90;
    int races_before;
    $display("[%0d] owed verdict beside the result", cycle);
    quiet_phase();
    races_before = release_races;
    for (int offset = -3; offset <= 3; offset++) begin
      step();
      drive_init(SLOT, 2'd3, 8'h00, 32'h0000_0000, 32'h4000_0000);
      step();
      drive_proc(SLOT, 32'd4, 32'd4);
      wait_candidate(SLOT);
      step();
      ctx_abort[3] = 1'b1;
      wait_phase(SLOT, PH_READY, "leaf done after the abort");
      hit_ready_percent = 0;
      step();
      drive_finish(SLOT, (offset % 2 == 0) ? ST_HIT : ST_ABORTED);
      while (!(hit_valid && hit_data[175:160] == slots[SLOT].tag)) step();
      ctx_abort[3] = 1'b0;
      plan_directed_verdict(SLOT, VERDICT_ACCEPT, 32'h3f80_0000);
      hit_pulse_cycle = cycle + 5 + offset;
      wait_phase(SLOT, PH_FREE, "release after the owed verdict");
      hit_pulse_cycle   = -1;
      hit_ready_percent = 100;
    end
    if (release_races == races_before) begin
      errors++;
      $error("no owed verdict was settled in the cycle its result was taken");
    end
  endtask

  // A verdict behind the settled owed verdict of an aborted ray, while a traversal result is taken
  // in every cycle that the design offers one
  task automatic test_verdict_behind_release();
    localparam int OWED = 240;
    localparam int WAITER = 241;
    localparam int STRAY = 250;
    localparam int BUSY = 160;
    localparam int WINDOW = BUSY;
    int next_finish;
    int stall;
    int worst;
    int idle;
    int taken_before;
    bit sent;
    $display("[%0d] verdict behind an owed verdict's release, a result taken in every cycle",
             cycle);
    quiet_phase();

    // Leave OWED with its result taken and its verdict owed, and WAITER with a candidate out
    step();
    drive_init(OWED, 2'd3, 8'h00, 32'h0000_0000, 32'h4000_0000);
    step();
    drive_init(WAITER, 2'd0, 8'h00, 32'h0000_0000, 32'h4000_0000);
    step();
    drive_proc(OWED, 32'd5, 32'd5);
    step();
    drive_proc(WAITER, 32'd6, 32'd6);
    wait_candidate(OWED);
    wait_candidate(WAITER);
    step();
    ctx_abort[3] = 1'b1;
    wait_phase(OWED, PH_READY, "leaf done after the abort");
    step();
    drive_finish(OWED, ST_HIT);
    while (!slots[OWED].result_taken) step();
    ctx_abort[3] = 1'b0;

    // Fill the result path with rays that end one per cycle
    for (int index = 0; index < BUSY; index++) begin
      step();
      drive_init(index, 2'd1, 8'h00, 32'h0000_0000, 32'h4000_0000);
    end
    next_finish = 0;
    stall = 0;
    worst = 0;
    idle = 0;
    sent = 1'b0;
    taken_before = results_checked;
    for (int count = 0; count < WINDOW; count++) begin
      step();
      if (next_finish < BUSY) begin
        drive_finish(next_finish, ST_HIT);
        next_finish++;
      end
      if (count == 20) begin
        plan_directed_verdict(OWED, VERDICT_ACCEPT, 32'h3f80_0000);
        plan_directed_verdict(WAITER, VERDICT_ACCEPT, 32'h3f80_0000);
        plan_directed_verdict(STRAY, VERDICT_IGNORE, 32'h3f80_0000);
        sent = 1'b1;
      end
      if (count >= 12 && count < WINDOW - 8 && !(hit_valid && hit_ready)) begin
        idle++;
      end
      if (verdict_valid && !verdict_ready) begin
        stall++;
        if (stall > worst) worst = stall;
      end else begin
        stall = 0;
      end
    end
    $display(
        "verdict behind a release: %0d results taken in %0d cycles, %0d without one, longest verdict wait %0d cycles, bound %0d",
        results_checked - taken_before, WINDOW, idle, worst, VERDICT_WAIT_BOUND);
    if (!sent || slots[WAITER].phase != PH_READY || slots[OWED].phase != PH_FREE) begin
      errors++;
      $error("verdict behind the release not applied (waiter %s, owed slot %s)",
             slots[WAITER].phase.name(), slots[OWED].phase.name());
    end
    if (worst > VERDICT_WAIT_BOUND) begin
      errors++;
      $error("verdict waited %0d cycles behind a slot release, bound %0d", worst,
             VERDICT_WAIT_BOUND);
    end
    if (idle > RELEASE_WAIT_BOUND) begin
      errors++;
      $error("%0d cycles without a taken result, at most %0d expected", idle,
             RELEASE_WAIT_BOUND);
    end

    wait_phase(WAITER, PH_READY, "leaf done after the verdict");
    step();
    drive_finish(WAITER, ST_HIT);
    drain();
  endtask

  // Every source saturated: one result a cycle and a bounded wait for each
  task automatic test_arbiter();
    int taken_before;
    int taken_after;
    $display("[%0d] arbiter throughput and fairness", cycle);
    quiet_phase();
    generate_external = 1'b1;
    for (int source = 0; source < NUM_EXTERNAL; source++) source_percent[source] = 100;
    repeat (20) step();
    taken_before = external_received[0] + external_received[1] + external_received[2];
    repeat (300) step();
    taken_after = external_received[0] + external_received[1] + external_received[2];
    if (taken_after - taken_before != 300) begin
      errors++;
      $error("%0d results in 300 saturated cycles", taken_after - taken_before);
    end
    for (int source = 0; source < NUM_EXTERNAL; source++) begin
      $display("arbiter: source %0d sent %0d, returned %0d", source, external_sent[source],
               external_received[source]);
    end
    hit_ready_percent = 30;
    repeat (500) step();
    generate_external = 1'b0;
    drain();
  endtask

  task automatic drain();
    int waited;
    bit busy;
    launching = 1'b0;
    generate_external = 1'b0;
    hit_ready_percent = 100;
    cand_ready_percent = 100;
    waited = 0;
    do begin
      step();
      busy = (external_expect.size() != 0) || (verdict_plans.size() != 0) || verdict_valid;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slots[slot].phase != PH_FREE) busy = 1'b1;
      end
      waited++;
    end while (busy && waited < 20 * WAIT_LIMIT);
    if (busy) begin
      errors++;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slots[slot].phase != PH_FREE) begin
          $display("slot %0d in phase %s, context %0d, result taken %b", slot,
                   slots[slot].phase.name(), slots[slot].ctx, slots[slot].result_taken);
        end
      end
      $error("traffic did not drain");
    end
  endtask

  // Random traffic with backpressure, strays and aborts
  task automatic test_random(int length, int hit_percent, int cand_percent, bit with_abort);
    int aborting;
    $display("[%0d] random traffic: %0d cycles, hit ready %0d%%, candidate ready %0d%%", cycle,
             length, hit_percent, cand_percent);
    traffic = TRAVERSAL;
    launching = TRAVERSAL;
    auto_verdicts = 1'b1;
    generate_external = 1'b1;
    launch_percent = 60;
    stray_percent = 3;
    duplicate_percent = 5;
    verdict_delay_max = 40;
    hit_ready_percent = hit_percent;
    cand_ready_percent = cand_percent;
    for (int source = 0; source < NUM_EXTERNAL; source++)
      source_percent[source] = $urandom_range(5, 40);
    aborting = -1;
    for (int index = 0; index < length; index++) begin
      step();
      if (with_abort && aborting < 0 && chance(1) && index < length - 2000) begin
        aborting = $urandom_range(NUM_CTX - 1);
        ctx_abort[aborting] = 1'b1;
      end else if (aborting >= 0 && !context_busy(aborting)) begin
        ctx_abort[aborting] = 1'b0;
        aborting = -1;
      end
    end
    while (aborting >= 0 && context_busy(aborting)) step();
    if (aborting >= 0) ctx_abort[aborting] = 1'b0;
    drain();
    traffic = 1'b0;
  endtask

  function automatic bit context_busy(int ctx);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slots[slot].phase != PH_FREE && int'(slots[slot].ctx) == ctx && !slots[slot].result_taken) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Reset with traffic in flight, then use every port in the first cycle after it
  task automatic test_reset();
    $display("[%0d] reset in mid-traffic", cycle);
    traffic = TRAVERSAL;
    launching = TRAVERSAL;
    auto_verdicts = 1'b1;
    generate_external = 1'b1;
    hit_ready_percent = 40;
    cand_ready_percent = 40;
    repeat (600) step();
    @(negedge clk);
    rst_n = 1'b0;
    traffic = 1'b0;
    generate_external = 1'b0;
    source_valid = '0;
    verdict_valid = 1'b0;
    init_valid = 1'b0;
    tri_valid = 1'b0;
    proc_valid = 1'b0;
    finish_valid = 1'b0;
    ctx_abort = '0;
    repeat (3) @(negedge clk);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slots[slot].phase != PH_FREE && !slots[slot].result_taken) rays_discarded++;
    end
    clear_state();

    // Hold the ports closed until initialization ends
    init_done = '0;
    rst_n = 1'b1;
    verdict_valid = 1'b1;
    verdict_data = '0;
    repeat (5) begin
      @(posedge clk);
      if (verdict_ready) begin
        errors++;
        $error("verdict_ready before initialization ended");
      end
    end
    @(negedge clk);
    verdict_valid = 1'b0;
    init_done = '1;

    // First cycle after the ports open
    generate_external = 1'b1;
    for (int source = 0; source < NUM_EXTERNAL; source++) source_percent[source] = 100;
    hit_ready_percent = 100;
    step();
    if (TRAVERSAL) begin
      drive_init(7, 2'd0, 8'h00, 32'h0, 32'h3f80_0000);
    end
    generate_external = 1'b0;
    if (TRAVERSAL) begin
      step();
      drive_finish(7, ST_HIT);
    end
    drain();
  endtask

  initial begin
    rst_n  = 1'b0;
    cycle  = 0;
    errors = 0;
    for (int source = 0; source < NUM_SOURCES; source++) next_tag[source] = 0;
    for (int source = 0; source < NUM_EXTERNAL; source++) begin
      external_sent[source] = 0;
      external_received[source] = 0;
      source_percent[source] = 0;
    end
    rays_launched = 0;
    rays_discarded = 0;
    results_checked = 0;
    slots_freed = 0;
    leaves_checked = 0;
    candidates_checked = 0;
    verdicts_applied = 0;
    verdicts_owed = 0;
    strays_sent = 0;
    abort_cuts = 0;
    late_candidates = 0;
    release_races = 0;
    hit_pulse_cycle = -1;
    updates_seen = 0;
    tie_events = 0;
    fairness_worst = 0;
    stall_cycles = 0;
    source_valid = '0;
    source_data = '0;
    init_valid = 1'b0;
    init_data = '0;
    tri_valid = 1'b0;
    tri_data = '0;
    proc_valid = 1'b0;
    proc_data = '0;
    finish_valid = 1'b0;
    finish_data = '0;
    verdict_valid = 1'b0;
    verdict_data = '0;
    hit_ready = 1'b0;
    cand_ready = 1'b0;
    init_done = '0;
    ctx_abort = '0;
    quiet_phase();
    clear_state();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    init_done = '1;

    fork
      begin
        test_arbiter();
        if (TRAVERSAL) begin
          test_tie_rule();
          test_verdicts();
          test_terminate_first();
          test_endings();
          test_abort_waiting();
          test_abort_under_traffic();
          test_verdicts_under_traffic();
          test_duplicate_verdict();
          test_release_race();
          test_verdict_behind_release();
        end
        test_random(6000, 100, 100, 1'b0);
        test_random(8000, 50, 40, 1'b1);
        test_reset();
        test_random(8000, 20, 70, 1'b1);
        test_random(4000, 90, 10, 1'b0);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        errors++;
        $error("watchdog expired after %0d cycles", WATCHDOG_CYCLES);
      end
    join_any

    $display("hit: %0d cycles, build %s", cycle, BUILD.name());
    $display(
        "hit: external results %0d/%0d/%0d returned, worst wait %0d others, %0d stalled cycles",
        external_received[0], external_received[1], external_received[2], fairness_worst,
        stall_cycles);
    if (TRAVERSAL) begin
      $display("hit: %0d rays, %0d results checked, %0d slots released, %0d leaf steps checked",
               rays_launched, results_checked, slots_freed, leaves_checked);
      $display("hit: %0d candidates checked, %0d verdicts applied, %0d owed, %0d strays",
               candidates_checked, verdicts_applied, verdicts_owed, strays_sent);
      $display(
          "hit: %0d closest-hit updates, %0d equal-t hits, %0d rays ended by aborts, %0d late candidates",
          updates_seen, tie_events, abort_cuts, late_candidates);
      $display("hit: %0d owed verdicts settled in the cycle of their result", release_races);
      $display("hit: %0d rays discarded by the reset", rays_discarded);
      if (results_checked + rays_discarded != rays_launched) begin
        errors++;
        $error("%0d results for %0d rays, %0d discarded", results_checked, rays_launched,
               rays_discarded);
      end
    end
    if (errors == 0) begin
      $display("PASS bhr_hit_tb");
    end else begin
      $display("FAIL bhr_hit_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
