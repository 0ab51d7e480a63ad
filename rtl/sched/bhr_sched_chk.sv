// Traversal scheduler checker
`ifndef SYNTHESIS
module bhr_sched_chk
  import bhr_pkg::*;
  import bhr_sched_pkg::*;
#(
    localparam int QUEUE_COUNT_W = $clog2(NUM_SLOTS + 1)
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input slot_state_t                                         state             [NUM_SLOTS],
    input logic        [       GROUP_W-1:0]                    spill_stride,
    input logic                                                admit_valid,
    input logic        [        SLOT_W-1:0]                    admit_slot,
    input logic                                                accepting,
    input push_t       [      NUM_PUSH-1:0]                    push,
    input logic        [    NUM_QUEUES-1:0]                    pop,
    input logic        [    NUM_QUEUES-1:0]                    filled,
    input logic        [    NUM_QUEUES-1:0][       SLOT_W-1:0] head,
    input logic        [    NUM_QUEUES-1:0][QUEUE_COUNT_W-1:0] queue_count,
    input logic                                                event_fault,
    input logic                                                box_valid,
    input logic        [        SLOT_W-1:0]                    box_slot,
    input logic                                                done_valid,
    input logic        [        SLOT_W-1:0]                    done_slot,
    input logic                                                inst_valid,
    input logic        [        SLOT_W-1:0]                    inst_slot,
    input logic                                                inst_more,
    input logic                                                fault_valid,
    input logic        [        SLOT_W-1:0]                    fault_slot,
    input logic                                                free_valid,
    input logic        [        SLOT_W-1:0]                    free_slot,
    input logic                                                finish_valid,
    input logic        [        SLOT_W-1:0]                    finish_slot,
    input logic                                                proc_valid,
    input logic        [        SLOT_W-1:0]                    proc_slot,
    input logic                                                box_write_valid,
    input logic        [        SLOT_W-1:0]                    box_write_slot,
    input logic                                                box_set_depth,
    input logic        [       DEPTH_W-1:0]                    box_depth,
    input logic                                                box_set_groups,
    input logic        [       GROUP_W-1:0]                    box_groups,
    input logic                                                box_set_step,
    input logic        [  QTRI_INDEX_W-1:0]                    box_step_index,
    input logic                                                leaf_write_valid,
    input logic        [        SLOT_W-1:0]                    leaf_write_slot,
    input logic                                                leaf_set_depth,
    input logic        [       DEPTH_W-1:0]                    leaf_depth,
    input logic                                                leaf_set_step,
    input step_t                                               leaf_step,
    input logic                                                refill_write_valid,
    input logic        [        SLOT_W-1:0]                    refill_write_slot,
    input logic                                                refill_set_depth,
    input logic        [       DEPTH_W-1:0]                    refill_depth,
    input logic                                                refill_set_groups,
    input logic        [       GROUP_W-1:0]                    refill_groups,
    input logic                                                leaf_act_valid,
    input logic        [               1:0]                    lookup_valid,
    input logic        [               1:0]                    lookup_ready,
    input lookup_req_t [               1:0]                    lookup_data,
    input logic                                                stack_we,
    input logic        [        SLOT_W-1:0]                    stack_waddr,
    input logic                                                refill_we,
    input logic        [        SLOT_W-1:0]                    refill_waddr,
    input logic                                                box_stack_re,
    input logic        [        SLOT_W-1:0]                    box_stack_raddr,
    input logic                                                leaf_stack_re,
    input logic        [        SLOT_W-1:0]                    leaf_stack_raddr,
    input logic                                                pkt_valid,
    input logic                                                pkt_ready,
    input logic                                                pkt_sop,
    input logic                                                pkt_eop,
    input logic        [   PKT_COUNT_W-1:0]                    packet_left,
    input logic        [         CTX_W-1:0]                    pkt_ctx,
    input logic        [       NUM_CTX-1:0]                    take,
    input logic        [       NUM_CTX-1:0][  PKT_COUNT_W-1:0] head_count,
    input logic        [       NUM_CTX-1:0][      QUOTA_W-1:0] quota,
    input logic        [               1:0]                    release_valid,
    input logic        [               1:0][        CTX_W-1:0] release_ctx,
    input logic                                                order_in,
    input logic                                                order_ready,
    input logic                                                order_out,
    input logic                                                order_valid,
    input logic                                                spill_out_in,
    input logic                                                spill_out_ready,
    input logic                                                spill_fault_in,
    input logic                                                spill_fault_ready,
    input logic                                                refill_done_in,
    input logic                                                refill_done_ready,
    input logic                                                spill_issue_valid,
    input logic                                                b_valid,
    input axi_id_t                                             b_id,
    input logic        [ NUM_SPILL_IDS-1:0]                    spill_id_busy,
    input logic                                                r_valid,
    input axi_id_t                                             r_id,
    input logic        [NUM_REFILL_IDS-1:0]                    refill_id_busy,
    input logic                                                refill_pop,
    input logic        [               1:0]                    issue_room,
    input logic        [   REFILL_ID_W-1:0]                    refill_last_id,
    input logic                                                refill_land,
    input logic        [   REFILL_ID_W-1:0]                    refill_land_id,
    input logic        [        SLOT_W-1:0]                    refill_head
);

  // Where each slot's one operation is, followed from the events at the unit's edges

  typedef enum logic [3:0] {
    PHASE_FREE,
    PHASE_ADMIT,
    PHASE_QUEUED,
    PHASE_WAIT_BOX,
    PHASE_WAIT_TRI,
    PHASE_WAIT_INST,
    PHASE_WAIT_PROC,
    PHASE_BOX_LANE,
    PHASE_LEAF_LANE,
    PHASE_REFILL,
    PHASE_SPILL,
    PHASE_DONE
  } phase_e;

  phase_e phase         [NUM_SLOTS];
  queue_e queued_in     [NUM_SLOTS];
  phase_e phase_next    [NUM_SLOTS];
  queue_e queue_next    [NUM_SLOTS];
  logic   owner_error;
  string  owner_message;

  always_comb begin
    owner_error   = 1'b0;
    owner_message = "";
    phase_next    = phase;
    queue_next    = queued_in;

    // Move one slot, when it is where the event expects it
    for (int event_index = 0; event_index < 32; event_index++) begin
      logic                happens;
      logic   [SLOT_W-1:0] slot;
      phase_e              expect_a;
      phase_e              expect_b;
      phase_e              expect_c;
      phase_e              to_phase;
      logic                to_queue;
      queue_e              target;
      string               name;
      happens  = 1'b0;
      slot     = '0;
      expect_a = PHASE_FREE;
      expect_b = PHASE_FREE;
      expect_c = PHASE_FREE;
      to_phase = PHASE_FREE;
      to_queue = 1'b0;
      target   = QUEUE_EVENT;
      name     = "";
      case (event_index)
        0: begin
          happens  = admit_valid;
          slot     = admit_slot;
          to_phase = PHASE_ADMIT;
          name     = "admission";
        end
        1: begin
          happens  = push[PUSH_ADMIT].valid;
          slot     = push[PUSH_ADMIT].slot;
          expect_a = PHASE_ADMIT;
          expect_b = PHASE_ADMIT;
          expect_c = PHASE_ADMIT;
          to_queue = 1'b1;
          target   = push[PUSH_ADMIT].target;
          name     = "entry at the root";
        end
        2, 3, 4, 5: begin
          queue_e ready_queue;
          ready_queue = queue_e'(event_index - 2);
          happens     = pop[ready_queue] && filled[ready_queue];
          slot        = head[ready_queue];
          expect_a    = PHASE_QUEUED;
          expect_b    = PHASE_QUEUED;
          expect_c    = PHASE_QUEUED;
          case (state[head[ready_queue]].step.work)
            WORK_BOX:            to_phase = PHASE_WAIT_BOX;
            WORK_TRI, WORK_QTRI: to_phase = PHASE_WAIT_TRI;
            default:             to_phase = PHASE_WAIT_INST;
          endcase
          if (happens && queued_in[slot] != ready_queue) begin
            owner_error = 1'b1;
            owner_message = $sformatf(
                "slot %0d issued from queue %0d but queued in %0d",
                slot,
                ready_queue,
                queued_in[slot]
            );
          end
          name = "lookup issue";
        end
        6: begin
          happens  = box_valid;
          slot     = box_slot;
          expect_a = PHASE_WAIT_BOX;
          expect_b = PHASE_WAIT_BOX;
          expect_c = PHASE_WAIT_BOX;
          to_phase = PHASE_BOX_LANE;
          name     = "box result";
        end
        7: begin
          happens  = push[PUSH_BOX].valid;
          slot     = push[PUSH_BOX].slot;
          expect_a = PHASE_BOX_LANE;
          expect_b = PHASE_BOX_LANE;
          expect_c = PHASE_BOX_LANE;
          to_queue = 1'b1;
          target   = push[PUSH_BOX].target;
          name     = "box lane outcome";
        end
        8: begin
          happens  = done_valid;
          slot     = done_slot;
          expect_a = PHASE_WAIT_TRI;
          expect_b = PHASE_WAIT_PROC;
          expect_c = PHASE_WAIT_PROC;
          to_queue = 1'b1;
          name     = "leaf done";
        end
        9: begin
          happens  = inst_valid;
          slot     = inst_slot;
          expect_a = PHASE_WAIT_INST;
          expect_b = PHASE_WAIT_INST;
          expect_c = PHASE_WAIT_INST;
          to_queue = 1'b1;
          name     = "instance result";
        end
        10: begin
          happens  = fault_valid;
          slot     = fault_slot;
          expect_a = PHASE_WAIT_BOX;
          expect_b = PHASE_WAIT_TRI;
          expect_c = PHASE_WAIT_INST;
          to_queue = 1'b1;
          name     = "fill fault";
        end
        11: begin
          happens  = pop[QUEUE_EVENT] && filled[QUEUE_EVENT];
          slot     = head[QUEUE_EVENT];
          expect_a = PHASE_QUEUED;
          expect_b = PHASE_QUEUED;
          expect_c = PHASE_QUEUED;
          to_phase = PHASE_LEAF_LANE;
          name     = "event";
        end
        12: begin
          happens  = push[PUSH_LEAF].valid;
          slot     = push[PUSH_LEAF].slot;
          expect_a = PHASE_LEAF_LANE;
          expect_b = PHASE_LEAF_LANE;
          expect_c = PHASE_LEAF_LANE;
          to_queue = 1'b1;
          target   = push[PUSH_LEAF].target;
          name     = "leaf lane step";
        end
        13: begin
          happens  = proc_valid;
          slot     = proc_slot;
          expect_a = PHASE_LEAF_LANE;
          expect_b = PHASE_LEAF_LANE;
          expect_c = PHASE_LEAF_LANE;
          to_phase = PHASE_WAIT_PROC;
          name     = "procedural request";
        end
        14: begin
          happens  = finish_valid;
          slot     = finish_slot;
          expect_a = PHASE_LEAF_LANE;
          expect_b = PHASE_LEAF_LANE;
          expect_c = PHASE_LEAF_LANE;
          to_phase = PHASE_DONE;
          name     = "finish";
        end
        15: begin
          happens  = free_valid;
          slot     = free_slot;
          expect_a = PHASE_DONE;
          expect_b = PHASE_DONE;
          expect_c = PHASE_DONE;
          to_phase = PHASE_FREE;
          name     = "slot free";
        end
        16: begin
          happens  = refill_pop;
          slot     = refill_head;
          expect_a = PHASE_QUEUED;
          expect_b = PHASE_QUEUED;
          expect_c = PHASE_QUEUED;
          to_phase = PHASE_REFILL;
          name     = "refill read";
        end
        17: begin
          happens  = push[PUSH_REFILL].valid;
          slot     = push[PUSH_REFILL].slot;
          expect_a = PHASE_REFILL;
          expect_b = PHASE_REFILL;
          expect_c = PHASE_REFILL;
          to_queue = 1'b1;
          target   = push[PUSH_REFILL].target;
          name     = "refill done";
        end
        18: begin
          happens  = pop[QUEUE_SPILL] && filled[QUEUE_SPILL];
          slot     = head[QUEUE_SPILL];
          expect_a = PHASE_QUEUED;
          expect_b = PHASE_QUEUED;
          expect_c = PHASE_QUEUED;
          to_phase = PHASE_SPILL;
          name     = "spill";
        end
        19: begin
          happens  = push[PUSH_SPILL].valid;
          slot     = push[PUSH_SPILL].slot;
          expect_a = PHASE_SPILL;
          expect_b = PHASE_SPILL;
          expect_c = PHASE_SPILL;
          to_queue = 1'b1;
          target   = push[PUSH_SPILL].target;
          name     = "queued on after its spill";
        end
        default: begin
        end
      endcase
      if (happens) begin
        if (event_index == 0 ? phase_next[slot] != PHASE_FREE :
            (phase_next[slot] != expect_a && phase_next[slot] != expect_b &&
             phase_next[slot] != expect_c)) begin
          owner_error = 1'b1;
          owner_message =
              $sformatf("%s for slot %0d in phase %s", name, slot, phase_next[slot].name());
        end
        if (phase_next[slot] != phase[slot]) begin
          owner_error   = 1'b1;
          owner_message = $sformatf("%s for slot %0d, which already moved this cycle", name, slot);
        end
        if (to_queue) begin
          phase_next[slot] = PHASE_QUEUED;
          queue_next[slot] = (event_index >= 8 && event_index <= 10) ? QUEUE_EVENT : target;
        end else begin
          phase_next[slot] = to_phase;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) phase[s] <= PHASE_FREE;
    end else begin
      phase <= phase_next;
    end
    queued_in <= queue_next;
  end

  a_slot_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !owner_error)
  else $error("%s", owner_message);

  // The busy bit follows the phases
  a_admit_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_valid |-> !state[admit_slot].busy && state[admit_slot].spills == '0)
  else $error("slot %0d admitted while busy or with spill writes outstanding", admit_slot);

  // Nothing is taken while the free-slot queue is being filled after reset
  a_no_admission_at_init :
  assert property (@(posedge clk) disable iff (!rst_n) !accepting |-> !pkt_ready && !admit_valid)
  else $error("packet beat taken while the scheduler initializes");

  // Each push reaches only the queues whose banks count it
  for (genvar p = 0; p < NUM_PUSH; p++) begin : g_push
    a_push_port :
    assert property (@(posedge clk) disable iff (!rst_n) push[p].valid |-> queue_ports(
        push[p].target
    ) [p])
    else $error("push port %0d reaches queue %0d", p, push[p].target);
  end

  a_free_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> state[free_slot].busy)
  else $error("slot %0d freed while not busy", free_slot);

  // Leaf lane ends each event with exactly one outcome
  a_leaf_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_act_valid |-> $onehot(
      {push[PUSH_LEAF].valid, proc_valid, finish_valid}
  ))
  else $error("leaf lane event without exactly one outcome");

  a_leaf_outcome_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !leaf_act_valid |-> !push[PUSH_LEAF].valid && !proc_valid && !finish_valid)
  else $error("leaf lane outcome without an event");

  // Queues
  a_queue_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count[0]) + int'(queue_count[1]) + int'(queue_count[2]) +
      int'(queue_count[3]) + int'(queue_count[4]) + int'(queue_count[5]) +
      int'(queue_count[6]) <= NUM_SLOTS)
  else $error("queues hold more entries than there are slots");

  // The mark kept in the event queue matches the slot's event
  a_event_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled[QUEUE_EVENT] |-> event_fault == fault_event(
      state[head[QUEUE_EVENT]].event_kind, state[head[QUEUE_EVENT]].event_arg
  ))
  else $error("event of slot %0d queued with the wrong fault mark", head[QUEUE_EVENT]);

  // Every event is taken within a fixed time of its arrival, which bounds the end of an aborted ray
  longint cycle_count;
  longint event_since [NUM_SLOTS];

  always_ff @(posedge clk) begin
    cycle_count <= rst_n ? cycle_count + 1 : '0;
    for (int p = 0; p < NUM_PUSH; p++) begin
      if (push[p].valid && push[p].target == QUEUE_EVENT) event_since[push[p].slot] <= cycle_count;
    end
  end

  longint worst_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      worst_wait <= 0;
    end else if (pop[QUEUE_EVENT] && filled[QUEUE_EVENT] &&
                 cycle_count - event_since[head[QUEUE_EVENT]] > worst_wait) begin
      worst_wait <= cycle_count - event_since[head[QUEUE_EVENT]];
    end
  end

  final
    $display(
        "sched checker: longest stay in the event queue %0d cycles, bound %0d",
        worst_wait,
        EVENT_WAIT_MAX
    );

  a_event_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop[QUEUE_EVENT] && filled[QUEUE_EVENT] |->
      cycle_count - event_since[head[QUEUE_EVENT]] <= longint'(EVENT_WAIT_MAX))
  else
    $error(
        "slot %0d waited %0d cycles in the event queue",
        head[QUEUE_EVENT],
        cycle_count - event_since[head[QUEUE_EVENT]]
    );

  // Every ready queue issues its head within ISSUE_WAIT_MAX cycles in which the head's bank can take a
  // step, counted from a running count of such cycles per bank
  longint room_cycles[2];
  longint room_since [NUM_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_cycles <= '{0, 0};
    end else begin
      for (int b = 0; b < 2; b++) room_cycles[b] <= room_cycles[b] + longint'(issue_room[b]);
    end
    for (int p = 0; p < NUM_PUSH; p++) begin
      if (push[p].valid && push[p].target inside {QUEUE_BOX0, QUEUE_BOX1, QUEUE_LEAF0, QUEUE_LEAF1})
        room_since[push[p].slot] <= room_cycles[queue_bank(push[p].target)];
    end
  end

  for (genvar q = 0; q < READY_QUEUES; q++) begin : g_issue_wait
    a_issue_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop[q] && filled[q] |->
        room_cycles[queue_bank(queue_e'(q))] - room_since[head[q]] <= longint'(ISSUE_WAIT_MAX))
    else
      $error(
          "slot %0d waited %0d cycles with room in queue %0d",
          head[q],
          room_cycles[queue_bank(queue_e'(q))] - room_since[head[q]],
          q
      );
  end

  // The refill and spill queues serve in arrival order, so a slot leaves within a pop of every slot
  // ahead of it
  longint pops        [NUM_QUEUES];
  longint pop_since   [NUM_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) pops[q] <= 0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) pops[q] <= pops[q] + longint'(pop[q] && filled[q]);
    end
    for (int p = 0; p < NUM_PUSH; p++) begin
      if (push[p].valid) pop_since[push[p].slot] <= pops[push[p].target];
    end
  end

  for (genvar q = int'(QUEUE_REFILL); q <= int'(QUEUE_SPILL); q++) begin : g_order_wait
    a_order_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop[q] && filled[q] |-> pops[q] - pop_since[head[q]] < longint'(NUM_SLOTS))
    else $error("slot %0d left queue %0d after %0d pops", head[q], q, pops[q] - pop_since[head[q]]);
  end

  // A refill's group is in the stack, and its slot in the event queue, within REFILL_LAND_MAX cycles of
  // its last beat
  longint land_since[NUM_REFILL_IDS];

  always_ff @(posedge clk) begin
    if (refill_done_in) land_since[refill_last_id] <= cycle_count;
  end

  a_refill_land :
  assert property (@(posedge clk) disable iff (!rst_n)
      refill_land |-> cycle_count - land_since[refill_land_id] <= longint'(REFILL_LAND_MAX))
  else
    $error(
        "refill ID %0d landed %0d cycles after its last beat",
        refill_land_id,
        cycle_count - land_since[refill_land_id]
    );

  longint worst_issue;
  longint worst_land;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      worst_issue <= 0;
      worst_land  <= 0;
    end else begin
      for (int q = 0; q < READY_QUEUES; q++) begin
        if (pop[q] && filled[q] &&
            room_cycles[queue_bank(queue_e'(q))] - room_since[head[q]] > worst_issue)
          worst_issue <= room_cycles[queue_bank(queue_e'(q))] - room_since[head[q]];
      end
      if (refill_land && cycle_count - land_since[refill_land_id] > worst_land)
        worst_land <= cycle_count - land_since[refill_land_id];
    end
  end

  final
    $display(
        "sched checker: longest issue wait %0d cycles with room, bound %0d; longest refill landing %0d cycles, bound %0d",
        worst_issue,
        ISSUE_WAIT_MAX,
        worst_land,
        REFILL_LAND_MAX
    );

  // Stack depth and spill area bounds
  a_box_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      box_write_valid && box_set_depth |-> int'(box_depth) <= STACK_DEPTH)
  else $error("box lane sets depth %0d", box_depth);

  a_leaf_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_write_valid && leaf_set_depth |->
      int'(leaf_depth) < int'(state[leaf_write_slot].depth) + (STACK_DEPTH + 1) &&
      int'(leaf_depth) <= STACK_DEPTH)
  else $error("leaf lane sets depth %0d", leaf_depth);

  a_leaf_pops_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_write_valid && leaf_set_depth |->
      leaf_depth <= state[leaf_write_slot].depth)
  else $error("leaf lane grows the stack of slot %0d", leaf_write_slot);

  a_spill_area :
  assert property (@(posedge clk) disable iff (!rst_n)
      box_write_valid && box_set_groups &&
      box_groups != state[box_write_slot].groups |->
      box_groups == state[box_write_slot].groups + 1'b1 &&
      state[box_write_slot].groups < spill_stride)
  else $error("spill past the area of slot %0d", box_write_slot);

  a_refill_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      refill_write_valid && refill_set_depth |->
      refill_depth == DEPTH_W'(SPILL_GROUP) && state[refill_write_slot].depth == '0 &&
      state[refill_write_slot].groups != '0)
  else $error("refill of slot %0d into a stack that is not empty", refill_write_slot);

  // The refill registers the group count a cycle before it writes it
  a_refill_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      refill_write_valid && refill_set_groups |->
      refill_groups == state[refill_write_slot].groups - 1'b1)
  else
    $error(
        "refill of slot %0d writes a group count that is not one below the slot's",
        refill_write_slot
    );

  a_refill_after_spills :
  assert property (@(posedge clk) disable iff (!rst_n)
      refill_pop |-> state[refill_head].spills == '0 && state[refill_head].groups != '0)
  else $error("refill of slot %0d issued with spill writes outstanding", refill_head);

  // Stack RAM reads never meet a write of the same row
  a_box_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      box_stack_re && stack_we |-> box_stack_raddr != stack_waddr)
  else $error("box lane reads stack row %0d while it is written", box_stack_raddr);

  a_leaf_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_stack_re && stack_we |-> leaf_stack_raddr != stack_waddr)
  else $error("leaf lane reads stack row %0d while it is written", leaf_stack_raddr);

  a_box_read_refill :
  assert property (@(posedge clk) disable iff (!rst_n)
      box_stack_re && refill_we |-> box_stack_raddr != refill_waddr)
  else $error("box lane reads the refilled group of slot %0d while it is written", box_stack_raddr);

  a_leaf_read_refill :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_stack_re && refill_we |-> leaf_stack_raddr != refill_waddr)
  else $error("leaf lane reads the refilled group of slot %0d while it is written", leaf_stack_raddr);

  // Lookup handshakes
  for (genvar b = 0; b < 2; b++) begin : g_lookup
    a_lookup_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[b] && !lookup_ready[b] |=> lookup_valid[b] && $stable(
        lookup_data[b]
    ))
    else $error("lookup of bank %0d dropped or changed before it was taken", b);

    a_lookup_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[b] |-> lookup_data[b].line[0] == 1'(b))
    else $error("lookup of line %h sent to bank %0d", lookup_data[b].line, b);
  end

  // Record lines of instance lookups
  for (genvar b = 0; b < 2; b++) begin : g_lookup_line
    a_lookup_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[b] |-> lookup_data[b].inst_line inside {
        INST_LINE_STATIC, INST_LINE_MOTION0, INST_LINE_MOTION1} &&
        (lookup_data[b].kind == STEP_INST || lookup_data[b].inst_line == INST_LINE_STATIC) &&
        (lookup_data[b].inst_line == INST_LINE_STATIC || !lookup_data[b].level))
    else $error("bank %0d lookup of kind %0d with record line %0d", b, lookup_data[b].kind,
                lookup_data[b].inst_line);
  end

  // Triangle picks: zero except on quantized steps, which carry the slot's triangle index
  for (genvar b = 0; b < 2; b++) begin : g_lookup_pick
    a_pick_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[b] && (lookup_data[b].kind != STEP_TRI ||
        state[lookup_data[b].slot].step.work == WORK_TRI) |-> lookup_data[b].tri_pick == '0)
    else $error("bank %0d lookup of kind %0d for slot %0d with triangle pick %b", b,
                lookup_data[b].kind, lookup_data[b].slot, lookup_data[b].tri_pick);

    a_pick_quant :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[b] && state[lookup_data[b].slot].step.work == WORK_QTRI |->
        lookup_data[b].kind == STEP_TRI && lookup_data[b].tri_pick.quant &&
        lookup_data[b].tri_pick.index == state[lookup_data[b].slot].step.index)
    else $error("bank %0d quantized step of slot %0d sent with kind %0d and pick %b", b,
                lookup_data[b].slot, lookup_data[b].kind, lookup_data[b].tri_pick);
  end

  // The triangles of a quantized line are looked up in order, each right after the one before
  tri_pick_t                 last_pick [NUM_SLOTS];
  line_ptr_t                 last_line [NUM_SLOTS];

  always_ff @(posedge clk) begin
    if (admit_valid) last_pick[admit_slot] <= '0;
    for (int b = 0; b < 2; b++) begin
      if (lookup_valid[b] && lookup_ready[b]) begin
        last_pick[lookup_data[b].slot] <= lookup_data[b].tri_pick;
        last_line[lookup_data[b].slot] <= lookup_data[b].line;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_qtri_order
    a_qtri_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[b] && lookup_ready[b] && lookup_data[b].tri_pick.quant &&
        lookup_data[b].tri_pick.index != '0 |->
        last_pick[lookup_data[b].slot].quant &&
        last_pick[lookup_data[b].slot].index == lookup_data[b].tri_pick.index - 1'b1 &&
        last_line[lookup_data[b].slot] == lookup_data[b].line)
    else $error("triangle %0d of line %h looked up by slot %0d after triangle %0d of line %h",
                lookup_data[b].tri_pick.index, lookup_data[b].line, lookup_data[b].slot,
                last_pick[lookup_data[b].slot].index, last_line[lookup_data[b].slot]);
  end

  // A quantized leaf goes on one triangle at a time and takes the next line after triangle 3
  a_qtri_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_write_valid && leaf_set_step && !leaf_set_depth && leaf_step.work == WORK_QTRI |->
      state[leaf_write_slot].step.work == WORK_QTRI &&
      state[leaf_write_slot].step.rest != '0 &&
      leaf_step.rest == state[leaf_write_slot].step.rest - 1'b1 &&
      leaf_step.index == state[leaf_write_slot].step.index + 1'b1 &&
      leaf_step.line == state[leaf_write_slot].step.line +
      LINE_PTR_W'(state[leaf_write_slot].step.index == '1) &&
      leaf_step.level == state[leaf_write_slot].step.level)
  else $error("slot %0d goes from triangle %0d of line %h to triangle %0d of line %h",
              leaf_write_slot, state[leaf_write_slot].step.index, state[leaf_write_slot].step.line,
              leaf_step.index, leaf_step.line);

  // Every step that starts a leaf, or is no quantized step, has index 0
  a_box_step_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      box_write_valid && box_set_step |-> box_step_index == '0)
  else $error("box lane sets a step of index %0d for slot %0d", box_step_index, box_write_slot);

  a_leaf_step_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_write_valid && leaf_set_step && (leaf_set_depth || leaf_step.work != WORK_QTRI) |->
      leaf_step.index == '0)
  else $error("leaf lane sets a step of index %0d for slot %0d", leaf_step.index, leaf_write_slot);

  a_inst_result_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      inst_valid |-> state[inst_slot].step.work inside {WORK_INST, WORK_MOTION0, WORK_MOTION1})
  else $error("instance result for slot %0d, whose step is not an instance", inst_slot);

  a_inst_more_line0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      inst_valid && inst_more |-> state[inst_slot].step.work == WORK_MOTION0)
  else $error("second line wanted for slot %0d, whose step is not line 0 of a motion record",
              inst_slot);

  // Line 1 of a motion record is looked up only after its line 0 asked for it, one line further
  logic      [NUM_SLOTS-1:0] line1_wanted;
  line_ptr_t                 line0_of     [NUM_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line1_wanted <= '0;
    end else begin
      if (admit_valid) line1_wanted[admit_slot] <= 1'b0;
      for (int b = 0; b < 2; b++) begin
        if (lookup_valid[b] && lookup_ready[b]) line1_wanted[lookup_data[b].slot] <= 1'b0;
      end
      if (inst_valid && inst_more) line1_wanted[inst_slot] <= 1'b1;
    end
    for (int b = 0; b < 2; b++) begin
      if (lookup_valid[b] && lookup_ready[b] && lookup_data[b].inst_line == INST_LINE_MOTION0) begin
        line0_of[lookup_data[b].slot] <= lookup_data[b].line;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_line1
    a_line1_after_line0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[b] && lookup_ready[b] && lookup_data[b].inst_line == INST_LINE_MOTION1 |->
        line1_wanted[lookup_data[b].slot] &&
        lookup_data[b].line == line0_of[lookup_data[b].slot] + 1'b1)
    else $error("line 1 lookup of slot %0d at line %h without its line 0 asking for it",
                lookup_data[b].slot, lookup_data[b].line);
  end

  // Packets
  a_packet_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && pkt_ready |-> pkt_sop == (packet_left == '0))
  else $error("packet beat out of order: sop %0d with %0d beats left", pkt_sop, packet_left);

  a_packet_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && pkt_ready && pkt_eop |=> packet_left == '0)
  else $error("beats left after the last beat of a packet");

  // Count the slots of each context from its beats to their release
  logic [NUM_CTX-1:0][  QUOTA_W:0] held;
  logic [NUM_CTX-1:0][QUOTA_W-1:0] quota_before;
  logic [NUM_CTX-1:0][QUOTA_W-1:0] quota_ruling;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        held[c] <= held[c] + (QUOTA_W + 1)'(pkt_valid && pkt_ready && pkt_ctx == CTX_W'(c)) -
            (QUOTA_W + 1)'(release_valid[0] && release_ctx[0] == CTX_W'(c)) -
            (QUOTA_W + 1)'(release_valid[1] && release_ctx[1] == CTX_W'(c));
      end
    end
  end

  // Delay the quotas by the two cycles they take to reach an offer
  always_ff @(posedge clk) begin
    quota_before <= quota;
    quota_ruling <= quota_before;
  end

  // Offer only with a nonzero quota, and only a packet that fits the quota left or finds no slot held
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_quota
    a_quota_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        take[c] && head_count[c] != '0 |-> quota_ruling[c] != '0)
    else
      $error("packet of %0d rays of context %0d offered with quota 0", $sampled(head_count[c]), c);

    a_quota_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        take[c] && head_count[c] != '0 |->
        int'(held[c]) + int'(head_count[c]) <= int'(quota_ruling[c]) || held[c] == '0)
    else
      $error(
          "packet of %0d rays of context %0d offered with %0d slots held, quota %0d",
          $sampled(head_count[c]),
          c,
          $sampled(held[c]),
          $sampled(quota_ruling[c])
      );
  end

  // Internal queues never overflow
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_in |-> order_ready)
  else $error("admission order queue full");

  a_order_present :
  assert property (@(posedge clk) disable iff (!rst_n) order_out |-> order_valid)
  else $error("setup output without an admission");

  a_spill_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) spill_out_in |-> spill_out_ready)
  else $error("spill output queue full");

  a_spill_fault_room :
  assert property (@(posedge clk) disable iff (!rst_n) spill_fault_in |-> spill_fault_ready)
  else $error("spill fault queue full");

  a_refill_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) refill_done_in |-> refill_done_ready)
  else $error("refill completion queue full");

  // Responses come only for IDs in use
  // Responses to requests made before a reset may still arrive while the scheduler initializes
  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && accepting |-> b_id < axi_id_t'(NUM_SPILL_IDS) && spill_id_busy[b_id[SPILL_ID_W-1:0]])
  else $error("write response for ID %0d, which has no spill outstanding", b_id);

  a_r_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid && accepting |-> r_id >= axi_id_t'(AXI_RID_REFILL_BASE) &&
      r_id < axi_id_t'(AXI_RID_REFILL_BASE + NUM_REFILL_IDS) &&
      refill_id_busy[r_id[REFILL_ID_W-1:0]])
  else $error("read data for ID %0d, which has no refill outstanding", r_id);

  a_spill_count :
  assert property (@(posedge clk) disable iff (!rst_n) spill_issue_valid |-> $countones(
      spill_id_busy
  ) < NUM_SPILL_IDS)
  else $error("spill issued with every write ID in use");

endmodule

bind bhr_sched bhr_sched_chk u_sched_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .state             (state),
    .spill_stride      (spill_stride),
    .admit_valid       (admit_valid),
    .admit_slot        (admit_slot),
    .accepting         (accepting),
    .push              (push),
    .pop               (pop),
    .filled            (filled),
    .head              (head),
    .queue_count       (queue_count),
    .event_fault       (event_fault),
    .box_valid         (u_box.take),
    .box_slot          (box_res.data.slot),
    .done_valid        (done_valid),
    .done_slot         (done_data.slot),
    .inst_valid        (inst_valid),
    .inst_slot         (inst_slot),
    .inst_more         (inst_note.more),
    .fault_valid       (fault_in_valid),
    .fault_slot        (fault_in.slot),
    .free_valid        (free_valid),
    .free_slot         (free_slot),
    .finish_valid      (finish.valid),
    .finish_slot       (finish.data.slot),
    .proc_valid        (proc_req.valid),
    .proc_slot         (proc_req.data.slot),
    .box_write_valid   (box_write.valid),
    .box_write_slot    (box_write.slot),
    .box_set_depth     (box_write.set_depth),
    .box_depth         (box_write.depth),
    .box_set_groups    (box_write.set_groups),
    .box_groups        (box_write.groups),
    .box_set_step      (box_write.set_step),
    .box_step_index    (box_write.step.index),
    .leaf_write_valid  (leaf_write.valid),
    .leaf_write_slot   (leaf_write.slot),
    .leaf_set_depth    (leaf_write.set_depth),
    .leaf_depth        (leaf_write.depth),
    .leaf_set_step     (leaf_write.set_step),
    .leaf_step         (leaf_write.step),
    .refill_write_valid(refill_write.valid),
    .refill_write_slot (refill_write.slot),
    .refill_set_depth  (refill_write.set_depth),
    .refill_depth      (refill_write.depth),
    .refill_set_groups (refill_write.set_groups),
    .refill_groups     (refill_write.groups),
    .leaf_act_valid    (u_leaf.act_valid),
    .lookup_valid      ({lookup[1].valid, lookup[0].valid}),
    .lookup_ready      ({lookup[1].ready, lookup[0].ready}),
    .lookup_data       ({lookup[1].data, lookup[0].data}),
    .stack_we          (stack_we),
    .stack_waddr       (box_stack_waddr),
    .refill_we         (refill_stack_we),
    .refill_waddr      (refill_stack_waddr),
    .box_stack_re      (box_stack_re),
    .box_stack_raddr   (box_stack_raddr),
    .leaf_stack_re     (leaf_stack_re),
    .leaf_stack_raddr  (leaf_stack_raddr),
    .pkt_valid         (pkt.valid),
    .pkt_ready         (pkt.ready),
    .pkt_sop           (pkt.data.sop),
    .pkt_eop           (pkt.data.eop),
    .packet_left       (u_admit.packet_left),
    .pkt_ctx           (pkt.data.ray.ctx),
    .take              (pkt.take),
    .head_count        (pkt.head_count),
    .quota             (cfg.global_cfg.quota),
    .release_valid     (release_valid),
    .release_ctx       (release_ctx),
    .order_in          (u_admit.take_beat),
    .order_ready       (u_admit.order_ready),
    .order_out         (u_admit.setup_out_valid),
    .order_valid       (u_admit.order_valid),
    .spill_out_in      (u_spill.read_valid),
    .spill_out_ready   (u_spill.out_ready),
    .spill_fault_in    (u_spill.done_valid && u_spill.b_error),
    .spill_fault_ready (u_spill.fault_ready),
    .refill_done_in    (u_refill.r_take && u_refill.r_last),
    .refill_done_ready (u_refill.done_ready),
    .spill_issue_valid (spill_issue_valid),
    .b_valid           (spill_wr.b_valid),
    .b_id              (spill_wr.b_id),
    .spill_id_busy     (u_spill.id_busy),
    .r_valid           (refill_rd.r_valid),
    .r_id              (refill_rd.r_id),
    .refill_id_busy    (u_refill.id_busy),
    .refill_pop        (refill_pop),
    .issue_room        (u_issue.out_free),
    .refill_last_id    (u_refill.r_index),
    .refill_land       (u_refill.hold_go),
    .refill_land_id    (u_refill.hold_id),
    .refill_head       (head[QUEUE_REFILL])
);
`endif
