// Box result lane of the scheduler
module bhr_sched_box
  import bhr_pkg::*;
  import bhr_sched_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
          bhr_pipe_if.dst               box_res,
    input logic                         accepting,
    input slot_state_t                  state    [NUM_SLOTS],
    input fp32_t                        closest_t[NUM_SLOTS],
    input logic           [NUM_CTX-1:0] ctx_abort,
    input logic           [GROUP_W-1:0] capacity,

    // Stack and cursor reads
    output logic                    stack_re,
    output logic       [SLOT_W-1:0] stack_raddr,
    input  stack_row_t              stack_rdata,
    output logic                    cursor_re,
    output logic       [SLOT_W-1:0] cursor_raddr,
    input  cursor_t                 cursor_rdata,

    // Results of the lane
    output logic                                  stack_we,
    output logic        [             SLOT_W-1:0] stack_waddr,
    output stack_row_t                            stack_wdata,
    output logic                                  spill_we,
    output logic        [             SLOT_W-1:0] spill_waddr,
    output logic        [GROUP_W+GROUP_ROW_W-1:0] spill_wdata,
    output slot_write_t                           slot_write,
    output push_t                                 push
);

  // Stage 0: read the stack and the cursor of the slot

  logic take;

  assign take         = box_res.valid && accepting && rst_n;
  assign stack_re     = take;
  assign stack_raddr  = box_res.data.slot;
  assign cursor_re    = take;
  assign cursor_raddr = box_res.data.slot;

  // The nearest child is taken at once, so only the others keep their entry distance
  typedef struct packed {
    logic [SLOT_W-1:0]                     slot;
    logic                                  level;
    logic [2:0]                            num_hit;
    child_ref_t [CHILDREN-1:0]             child;
    logic [CHILDREN-1:1][ENTRY_KEEP_W-1:0] key;
  } result_t;

  typedef struct packed {
    logic [SLOT_W-1:0]         slot;
    logic                      level;
    logic [2:0]                num_hit;
    child_ref_t [CHILDREN-1:0] child;
    fp32_t [CHILDREN-1:1]      entry;
  } taken_t;

  logic                      read_valid;
  taken_t                    read_result;
  result_t                   keyed;
  logic       [         2:0] kept_count;
  child_ref_t [CHILDREN-1:0] kept_child;

  // The entry distance of the nearest child is not kept
  /* verilator lint_off UNUSEDSIGNAL */
  fp32_t      [CHILDREN-1:0] kept_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Drop instance children of BLAS nodes, which count as empty because instances do not nest
  always_comb begin
    kept_count = '0;
    kept_child = '0;
    kept_entry = '0;
    for (int c = 0; c < CHILDREN; c++) begin
      if (3'(c) < box_res.data.num_hit && !(box_res.data.level &&
          box_res.data.child[c].kind inside {CHILD_INST, CHILD_MINST})) begin
        kept_child[kept_count] = box_res.data.child[c];
        kept_entry[kept_count] = box_res.data.entry[c];
        kept_count             = kept_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      read_result.slot    <= box_res.data.slot;
      read_result.level   <= box_res.data.level;
      read_result.num_hit <= kept_count;
      read_result.child   <= kept_child;
      read_result.entry   <= kept_entry[CHILDREN-1:1];
    end
  end

  // Round the entry distances a stage after the port, to keep the input path short
  always_comb begin
    keyed.slot    = read_result.slot;
    keyed.level   = read_result.level;
    keyed.num_hit = read_result.num_hit;
    keyed.child   = read_result.child;
    for (int c = 1; c < CHILDREN; c++) keyed.key[c] = entry_key(read_result.entry[c]);
  end

  // Stage 1: gather the slot state

  typedef struct packed {
    result_t            result;
    stack_row_t         row;
    cursor_t            cursor;
    logic [DEPTH_W-1:0] depth;
    logic [GROUP_W-1:0] groups;
    logic               cursor_held;
    logic               skip_proc;
    logic               spill_error;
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
      gather.result      <= keyed;
      gather.row         <= stack_rdata;
      gather.cursor      <= cursor_rdata;
      gather.depth       <= state[read_result.slot].depth;
      gather.groups      <= state[read_result.slot].groups;
      gather.cursor_held <= state[read_result.slot].cursor;
      gather.skip_proc   <= state[read_result.slot].skip_proc;
      gather.spill_error <= state[read_result.slot].spill_error;
      gather.closest     <= closest_t[read_result.slot];
      gather.aborting    <= ctx_abort[state[read_result.slot].ctx];
    end
  end

  // Stage 2: push the farther children, go to the nearest, or pop

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic               write_stack;
    stack_row_t         row;
    logic               spill;
    logic [GROUP_W-1:0] group;
    spill_group_t       spilled;
    logic [DEPTH_W-1:0] depth;
    logic [GROUP_W-1:0] groups;
    logic               set_step;
    step_t              step;
    logic               defer;
    logic [1:0]         event_arg;
    queue_e             target;
  } action_t;

  action_t decide;

  always_comb begin
    stack_entry_t [CHILDREN-1:0] pushes;
    logic         [         2:0] push_count;
    logic         [   DEPTH_W:0] total;
    logic                        overflow;
    logic         [ DEPTH_W-1:0] base;
    logic                        found;
    logic         [ DEPTH_W-1:0] found_index;
    child_ref_t                  found_child;
    logic                        found_level;
    result_t                     result;

    result     = gather.result;

    // List the pushes oldest first: the cursor, then the hit children farthest first
    pushes     = '0;
    push_count = '0;
    if (gather.cursor_held && result.num_hit != '0) begin
      pushes[0]  = cursor_entry(gather.cursor);
      push_count = 3'd1;
    end
    for (int c = CHILDREN - 1; c >= 1; c--) begin
      if (3'(c) < result.num_hit) begin
        pushes[push_count] = '{
            entry_hi: result.key[c],
            level: result.level,
            child: result.child[c]
        };
        push_count = push_count + 1'b1;
      end
    end

    // A push that finds the stack full spills its four oldest entries first
    total          = (DEPTH_W + 1)'(gather.depth) + (DEPTH_W + 1)'(push_count);
    overflow       = total > (DEPTH_W + 1)'(STACK_DEPTH);
    base           = overflow ? gather.depth - DEPTH_W'(SPILL_GROUP) : gather.depth;

    decide         = '0;
    decide.slot    = result.slot;
    decide.row     = gather.row;
    decide.spilled = gather.row[SPILL_GROUP-1:0];
    decide.group   = gather.groups;
    decide.depth   = gather.depth;
    decide.groups  = gather.groups;
    if (overflow) begin
      for (int e = 0; e < STACK_DEPTH - SPILL_GROUP; e++) begin
        decide.row[e] = gather.row[e+SPILL_GROUP];
      end
    end
    for (int p = 0; p < CHILDREN; p++) begin
      logic [DEPTH_W-2:0] place;
      place = (DEPTH_W - 1)'(base + DEPTH_W'(p));
      if (3'(p) < push_count) decide.row[place] = pushes[p];
    end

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

    if (gather.aborting) begin
      decide.defer     = 1'b1;
      decide.event_arg = FINISH_ABORTED;
    end else if (gather.spill_error) begin
      decide.defer     = 1'b1;
      decide.event_arg = FINISH_FAULT;
    end else if (result.num_hit != '0) begin
      if (overflow && gather.groups >= capacity) begin
        decide.defer     = 1'b1;
        decide.event_arg = FINISH_OVERFLOW;
      end else begin
        decide.write_stack = push_count != '0;
        decide.spill       = overflow;
        decide.depth       = DEPTH_W'(total) - (overflow ? DEPTH_W'(SPILL_GROUP) : '0);
        decide.groups      = gather.groups + GROUP_W'(overflow);
        decide.set_step    = 1'b1;
        decide.step        = step_of(result.child[0], result.level);
      end
    end else if (gather.cursor_held) begin
      // Go to the next instance record without touching the stack
      decide.set_step = 1'b1;
      decide.step = '{
          line: gather.cursor.line,
          rest: gather.cursor.rest,
          level: 1'b0,
          work: gather.cursor.motion ? WORK_MOTION0 : WORK_INST,
          index: '0
      };
    end else if (found) begin
      decide.depth    = found_index;
      decide.set_step = 1'b1;
      decide.step     = step_of(found_child, found_level);
    end else begin
      decide.depth = '0;
      if (gather.groups == '0) begin
        decide.defer     = 1'b1;
        decide.event_arg = FINISH_HIT;
      end
    end

    if (decide.defer) begin
      decide.target = QUEUE_EVENT;
    end else if (decide.spill) begin
      decide.target = QUEUE_SPILL;
    end else if (decide.set_step) begin
      decide.target = queue_of(decide.step.work, decide.step.line[0]);
    end else begin
      decide.target = QUEUE_REFILL;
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

  // Stage 3: write the stack, the spill group and the slot, and queue the slot

  assign stack_we    = act_valid && act.write_stack;
  assign stack_waddr = act.slot;
  assign stack_wdata = act.row;
  assign spill_we    = act_valid && act.spill;
  assign spill_waddr = act.slot;
  assign spill_wdata = {act.group, act.spilled};

  always_comb begin
    slot_write            = '0;
    slot_write.valid      = act_valid;
    slot_write.slot       = act.slot;
    slot_write.set_depth  = !act.defer;
    slot_write.depth      = act.depth;
    slot_write.set_groups = !act.defer;
    slot_write.groups     = act.groups;
    slot_write.set_step   = act.set_step;
    slot_write.step       = act.step;
    slot_write.set_cursor = 1'b1;
    slot_write.cursor     = 1'b0;
    slot_write.set_event  = act.target == QUEUE_EVENT || (act.spill && act.step.work == WORK_PROC);
    slot_write.event_kind = act.defer ? EVENT_FINISH : EVENT_PROC;
    slot_write.event_arg  = act.event_arg;
  end

  assign push = '{
          valid: act_valid,
          target: act.target,
          slot: act.slot,
          fault: act.defer && act.event_arg == FINISH_OVERFLOW
      };

endmodule
