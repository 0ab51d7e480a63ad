// Leaf and event lane of the scheduler
module bhr_sched_leaf
  import bhr_pkg::*;
  import bhr_sched_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      event_filled,
    input  logic        [ SLOT_W-1:0] event_head,
    input  logic                      event_fault,
    output logic                      event_pop,
    input  logic                      spill_fault_pending,
    input  slot_state_t               state              [NUM_SLOTS],
    input  fp32_t                     closest_t          [NUM_SLOTS],
    input  logic        [NUM_CTX-1:0] ctx_abort,
    input  addr_t                     spill_base,
    input  logic        [GROUP_W-1:0] spill_stride,

    // Stack and instance reads
    output logic                    stack_re,
    output logic       [SLOT_W-1:0] stack_raddr,
    input  stack_row_t              stack_rdata,
    output logic                    note_re,
    output logic       [SLOT_W-1:0] note_raddr,
    input  inst_note_t              note_rdata,

    // Results of the lane
    output logic                        cursor_we,
    output logic           [SLOT_W-1:0] cursor_waddr,
    output cursor_t                     cursor_wdata,
    output slot_write_t                 slot_write,
    output push_t                       push,
           bhr_pipe_if.src              finish,
           bhr_pipe_if.src              proc_req,
    output logic                        fault_valid,
    output fault_evt_t                  fault
);

  // Stage 0: take the oldest event, held back while spill faults wait for the event port

  logic              read_valid;
  logic [SLOT_W-1:0] read_slot;

  assign event_pop = event_filled && !(spill_fault_pending && event_fault);
  assign stack_re = event_pop && rst_n;
  assign stack_raddr = event_head;
  assign note_re = event_pop && rst_n;
  assign note_raddr = event_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= event_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (event_pop) read_slot <= event_head;
  end

  // Stage 1: gather the slot state

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    stack_row_t         row;
    inst_note_t         note;
    logic [CTX_W-1:0]   ctx;
    logic               skip_proc;
    logic               spill_error;
    logic [DEPTH_W-1:0] depth;
    logic [GROUP_W-1:0] groups;
    logic [AREA_W-1:0]  area;
    step_t              step;
    event_e             event_kind;
    logic [1:0]         event_arg;
    fp32_t              closest;
    logic               aborting;
  } gather_t;

  logic    gather_valid;
  gather_t gather;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gather_valid <= 1'b0;
    end else begin
      gather_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      gather.slot        <= read_slot;
      gather.row         <= stack_rdata;
      gather.note        <= note_rdata;
      gather.ctx         <= state[read_slot].ctx;
      gather.skip_proc   <= state[read_slot].skip_proc;
      gather.spill_error <= state[read_slot].spill_error;
      gather.depth       <= state[read_slot].depth;
      gather.groups      <= state[read_slot].groups;
      gather.area        <= area_of(spill_stride, read_slot);
      gather.step        <= state[read_slot].step;
      gather.event_kind  <= state[read_slot].event_kind;
      gather.event_arg   <= state[read_slot].event_arg;
      gather.closest     <= closest_t[read_slot];
      gather.aborting    <= ctx_abort[state[read_slot].ctx];
    end
  end

  // Stage 2: continue the leaf, enter the instance, pop, or end the ray

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [CTX_W-1:0]   ctx;
    logic               set_step;
    step_t              step;
    logic               set_depth;
    logic [DEPTH_W-1:0] depth;
    logic               set_cursor;
    cursor_t            cursor;
    logic               enqueue;
    queue_e             target;
    logic               end_ray;
    status_e            status;
    logic               request_proc;
    logic [31:0]        inst_id;
    logic               record;
    fault_kind_e        fault_kind;
    axi_resp_e          resp;
    addr_t              fault_addr;
  } action_t;

  action_t decide;

  always_comb begin
    step_t                    next_record;
    logic                     pop;
    logic                     found;
    logic       [DEPTH_W-1:0] found_index;
    child_ref_t               found_child;
    logic                     found_level;
    logic       [GROUP_W-1:0] fault_group;

    next_record = next_record_of(gather.step);

    // Pop the newest entry that is not skipped
    found       = 1'b0;
    found_index = '0;
    found_child = gather.row[0].child;
    found_level = gather.row[0].level;
    for (int e = 0; e < STACK_DEPTH; e++) begin
      if (DEPTH_W'(e) < gather.depth && !entry_skipped(
              gather.row[e].entry_hi, gather.row[e].child.kind, gather.closest, gather.skip_proc
          )) begin
        found       = 1'b1;
        found_index = DEPTH_W'(e);
        found_child = gather.row[e].child;
        found_level = gather.row[e].level;
      end
    end

    decide         = '0;
    decide.slot    = gather.slot;
    decide.ctx     = gather.ctx;
    decide.step    = gather.step;
    decide.inst_id = gather.step.level ? gather.note.inst_id : INST_NONE;
    pop            = 1'b0;

    // Fault records, kept even when the ray ends for another reason
    fault_group    = gather.groups;
    case (gather.event_kind)
      EVENT_FILL_FAULT: begin
        decide.record     = 1'b1;
        decide.fault_kind = FAULT_FILL;
        decide.resp       = axi_resp_e'(gather.event_arg);
      end
      EVENT_REFILL_ERROR: begin
        decide.record     = 1'b1;
        decide.fault_kind = FAULT_REFILL;
        decide.resp       = axi_resp_e'(gather.event_arg);
        fault_group       = gather.groups - 1'b1;
      end
      EVENT_FINISH: begin
        if (finish_e'(gather.event_arg) == FINISH_OVERFLOW) begin
          decide.record     = 1'b1;
          decide.fault_kind = FAULT_OVERFLOW;
          decide.resp       = AXI_OKAY;
        end
      end
      default: begin
      end
    endcase
    if (gather.event_kind == EVENT_FILL_FAULT) begin
      decide.fault_addr = {gather.step.line, {LINE_OFFSET_W{1'b0}}};
    end else begin
      decide.fault_addr = area_address(spill_base, gather.area, fault_group);
    end

    if (gather.aborting) begin
      decide.end_ray = 1'b1;
      decide.status  = ST_ABORTED;
    end else if (gather.event_kind == EVENT_FINISH) begin
      decide.end_ray = 1'b1;
      case (finish_e'(gather.event_arg))
        FINISH_HIT:     decide.status = ST_HIT;
        FINISH_ABORTED: decide.status = ST_ABORTED;
        default:        decide.status = ST_FAULT;
      endcase
    end else if (gather.spill_error || gather.event_kind == EVENT_FILL_FAULT ||
                 gather.event_kind == EVENT_REFILL_ERROR) begin
      decide.end_ray = 1'b1;
      decide.status  = ST_FAULT;
    end else begin
      case (gather.event_kind)
        EVENT_LEAF_DONE: begin
          if (gather.event_arg[0]) begin
            decide.end_ray = 1'b1;
            decide.status  = ST_HIT;
          end else if (gather.step.work inside {WORK_TRI, WORK_QTRI} &&
                       gather.step.rest != '0) begin
            decide.set_step = 1'b1;
            decide.step     = next_record;
          end else begin
            pop = 1'b1;
          end
        end
        EVENT_INST: begin
          if (gather.note.more) begin
            // Fetch line 1 of the same record
            decide.set_step  = 1'b1;
            decide.step.line = gather.step.line + 1'b1;
            decide.step.work = WORK_MOTION1;
          end else if (gather.note.enter) begin
            decide.set_cursor = gather.step.rest != '0;
            decide.cursor = '{
                motion: next_record.work == WORK_MOTION0,
                line: next_record.line,
                rest: next_record.rest
            };
            decide.set_step = 1'b1;
            decide.step = '{
                line: gather.note.blas_root,
                rest: '0,
                level: 1'b1,
                work: WORK_BOX,
                index: '0
            };
          end else if (gather.step.rest != '0) begin
            decide.set_step = 1'b1;
            decide.step     = next_record;
          end else begin
            pop = 1'b1;
          end
        end
        EVENT_PROC: begin
          if (gather.skip_proc) begin
            pop = 1'b1;
          end else begin
            decide.request_proc = 1'b1;
          end
        end
        default: begin
          pop = 1'b1;
        end
      endcase
    end

    if (pop) begin
      decide.set_depth = 1'b1;
      if (found) begin
        decide.depth        = found_index;
        decide.set_step     = 1'b1;
        decide.step         = step_of(found_child, found_level);
        decide.inst_id      = found_level ? gather.note.inst_id : INST_NONE;
        decide.request_proc = found_child.kind == CHILD_PROC;
      end else if (gather.groups != '0) begin
        decide.depth   = '0;
        decide.enqueue = 1'b1;
        decide.target  = QUEUE_REFILL;
      end else begin
        decide.depth   = '0;
        decide.end_ray = 1'b1;
        decide.status  = ST_HIT;
      end
    end

    if (decide.set_step && !decide.request_proc) begin
      decide.enqueue = 1'b1;
      decide.target  = queue_of(decide.step.work, decide.step.line[0]);
    end
  end

  logic    act_valid;
  action_t act;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_valid <= 1'b0;
    end else begin
      act_valid <= gather_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (gather_valid) act <= decide;
  end

  // Stage 3: update the slot and hand it on

  assign cursor_we    = act_valid && act.set_cursor;
  assign cursor_waddr = act.slot;
  assign cursor_wdata = act.cursor;

  always_comb begin
    slot_write            = '0;
    slot_write.valid      = act_valid;
    slot_write.slot       = act.slot;
    slot_write.set_step   = act.set_step;
    slot_write.step       = act.step;
    slot_write.set_depth  = act.set_depth;
    slot_write.depth      = act.depth;
    slot_write.set_cursor = act.set_cursor;
    slot_write.cursor     = 1'b1;
  end

  assign push = '{
          valid: act_valid && act.enqueue,
          target: act.target,
          slot: act.slot,
          fault: 1'b0
      };

  assign finish.valid = act_valid && act.end_ray;
  assign finish.data = '{slot: act.slot, status: act.status};

  assign proc_req.valid = act_valid && act.request_proc && !act.end_ray;
  assign proc_req.data = '{slot: act.slot, prim_id: act.step.line[31:0], inst_id: act.inst_id};

  assign fault_valid = act_valid && act.record;
  assign fault = '{ctx: act.ctx, kind: act.fault_kind, resp: act.resp, addr: act.fault_addr};

endmodule
