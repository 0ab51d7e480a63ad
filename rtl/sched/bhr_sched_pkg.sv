// Traversal scheduler definitions
package bhr_sched_pkg;
  import bhr_pkg::*;

  // Stack and spill area
  localparam int STACK_ROW_W = STACK_DEPTH * STACK_ENTRY_W;
  localparam int GROUP_ROW_W = SPILL_GROUP * STACK_ENTRY_W;
  localparam int DEPTH_W = $clog2(STACK_DEPTH + 1);
  localparam int GROUP_W = 11;
  localparam int SPILL_ID_W = $clog2(NUM_SPILL_IDS);
  localparam int REFILL_ID_W = $clog2(NUM_REFILL_IDS);
  localparam int SPILLS_W = $clog2(NUM_SPILL_IDS + 1);
  localparam int SPILL_BEATS = GROUP_ROW_W / AXI_DATA_W;
  localparam int GROUP_BYTES_W = 5;

  typedef stack_entry_t [STACK_DEPTH-1:0] stack_row_t;
  typedef stack_entry_t [SPILL_GROUP-1:0] spill_group_t;

  // What a slot does next. A motion record takes two steps, one for each of its lines, and a
  // quantized triangle leaf one step for each triangle.
  typedef enum logic [2:0] {
    WORK_BOX     = 3'd0,
    WORK_TRI     = 3'd1,
    WORK_INST    = 3'd2,
    WORK_PROC    = 3'd3,
    WORK_MOTION0 = 3'd4,
    WORK_MOTION1 = 3'd5,
    WORK_QTRI    = 3'd6
  } work_e;

  // A step: the line to fetch, the records left after it in its leaf, the level, and the triangle
  // of the line for a quantized step (zero on every other step)
  typedef struct packed {
    line_ptr_t               line;
    logic [COUNT_W-1:0]      rest;
    logic                    level;
    work_e                   work;
    logic [QTRI_INDEX_W-1:0] index;
  } step_t;

  // Instance records left to visit after the BLAS of an entered instance
  typedef struct packed {
    logic               motion;
    line_ptr_t          line;
    logic [COUNT_W-1:0] rest;
  } cursor_t;

  // Instance result fields kept for the leaf lane
  typedef struct packed {
    logic        more;
    logic        enter;
    logic [31:0] inst_id;
    line_ptr_t   blas_root;
  } inst_note_t;

  // Events that the leaf lane takes in arrival order
  typedef enum logic [2:0] {
    EVENT_LEAF_DONE    = 3'd0,
    EVENT_INST         = 3'd1,
    EVENT_FILL_FAULT   = 3'd2,
    EVENT_PROC         = 3'd3,
    EVENT_FINISH       = 3'd4,
    EVENT_REFILL_DONE  = 3'd5,
    EVENT_REFILL_ERROR = 3'd6
  } event_e;

  // Argument of EVENT_FINISH
  typedef enum logic [1:0] {
    FINISH_HIT      = 2'd0,
    FINISH_ABORTED  = 2'd1,
    FINISH_FAULT    = 2'd2,
    FINISH_OVERFLOW = 2'd3
  } finish_e;

  // Queues of slots
  typedef enum logic [2:0] {
    QUEUE_BOX0   = 3'd0,
    QUEUE_BOX1   = 3'd1,
    QUEUE_LEAF0  = 3'd2,
    QUEUE_LEAF1  = 3'd3,
    QUEUE_EVENT  = 3'd4,
    QUEUE_REFILL = 3'd5,
    QUEUE_SPILL  = 3'd6
  } queue_e;

  localparam int NUM_QUEUES = 7;

  // Longest stay of a slot in the event queue: every other slot ahead of it, and the spill fault
  // records that the leaf lane lets pass before a fault record of its own
  localparam int EVENT_WAIT_MAX = NUM_SLOTS + NUM_SPILL_IDS + 4;
  localparam int READY_QUEUES = 4;

  // Cycles in which a ready queue may lose the issue pairing before it wins, and the longest wait of a
  // slot in a box or leaf queue, in cycles in which its bank's skid buffer has room
  localparam int ISSUE_PASS_MAX = 2;
  localparam int ISSUE_WAIT_MAX = NUM_SLOTS * (ISSUE_PASS_MAX + 2);

  // Longest time from a refill's last beat to its group in the stack: every other read ahead in the
  // completion queue, two cycles each, then the buffer read
  localparam int REFILL_LAND_MAX = 2 * NUM_REFILL_IDS + 2;

  // Enqueue ports, in the order in which same-cycle arrivals join a queue
  localparam int PUSH_ADMIT = 0;
  localparam int PUSH_BOX = 1;
  localparam int PUSH_LEAF = 2;
  localparam int PUSH_SPILL = 3;
  localparam int PUSH_REFILL = 4;
  localparam int PUSH_LEAF_DONE = 5;
  localparam int PUSH_INST = 6;
  localparam int PUSH_FILL_FAULT = 7;
  localparam int NUM_PUSH = 8;

  // A push into the event queue is marked when its event makes a fault record
  typedef struct packed {
    logic              valid;
    queue_e            target;
    logic [SLOT_W-1:0] slot;
    logic              fault;
  } push_t;

  // Enqueue ports that can reach a queue, which sets the pushes a queue takes in one cycle
  function automatic logic [NUM_PUSH-1:0] queue_ports(queue_e queue);
    case (queue)
      QUEUE_BOX0, QUEUE_BOX1:   return NUM_PUSH'('b0000_1111);
      QUEUE_LEAF0, QUEUE_LEAF1: return NUM_PUSH'('b0000_1110);
      QUEUE_REFILL:             return NUM_PUSH'('b0000_0110);
      QUEUE_SPILL:              return NUM_PUSH'('b0000_0010);
      default:                  return NUM_PUSH'('b1111_1110);
    endcase
  endfunction

  function automatic int queue_banks(queue_e queue);
    case (queue)
      QUEUE_BOX0, QUEUE_BOX1, QUEUE_LEAF0, QUEUE_LEAF1: return 4;
      QUEUE_EVENT:                                      return 8;
      default:                                          return 2;
    endcase
  endfunction

  // Per-slot state
  typedef struct packed {
    logic                busy;
    logic [CTX_W-1:0]    ctx;
    logic                skip_proc;
    logic                spill_error;
    logic [SPILLS_W-1:0] spills;
    logic [DEPTH_W-1:0]  depth;
    logic [GROUP_W-1:0]  groups;
    logic                cursor;
    step_t               step;
    event_e              event_kind;
    logic [1:0]          event_arg;
  } slot_state_t;

  // Update of one slot by one writer, whose set bits pick the fields
  typedef struct packed {
    logic               valid;
    logic [SLOT_W-1:0]  slot;
    logic               set_step;
    step_t              step;
    logic               set_depth;
    logic [DEPTH_W-1:0] depth;
    logic               set_groups;
    logic [GROUP_W-1:0] groups;
    logic               set_cursor;
    logic               cursor;
    logic               set_event;
    event_e             event_kind;
    logic [1:0]         event_arg;
  } slot_write_t;

  // Entry distance kept in bits 31:9, rounded toward minus infinity
  function automatic logic [ENTRY_KEEP_W-1:0] entry_key(fp32_t distance);
    localparam int DROP_W = FP_W - ENTRY_KEEP_W;
    logic [ENTRY_KEEP_W-2:0] magnitude;
    magnitude = distance[FP_W-2:DROP_W];
    if (distance[FP_W-1] && distance[DROP_W-1:0] != '0) begin
      magnitude = magnitude + 1'b1;
    end
    return {distance[FP_W-1], magnitude};
  endfunction

  function automatic fp32_t entry_distance(logic [ENTRY_KEEP_W-1:0] key);
    return {key, {(FP_W - ENTRY_KEEP_W) {1'b0}}};
  endfunction

  // An entry is skipped when it starts beyond the closest hit, or is a skipped procedural leaf
  function automatic logic entry_skipped(logic [ENTRY_KEEP_W-1:0] key, child_kind_e kind,
                                         fp32_t closest, logic skip_proc);
    return fp_lt(closest, entry_distance(key)) || (skip_proc && kind == CHILD_PROC);
  endfunction

  function automatic work_e work_of(child_kind_e kind);
    case (kind)
      CHILD_TRI:   return WORK_TRI;
      CHILD_INST:  return WORK_INST;
      CHILD_PROC:  return WORK_PROC;
      CHILD_MINST: return WORK_MOTION0;
      CHILD_QTRI:  return WORK_QTRI;
      default:     return WORK_BOX;
    endcase
  endfunction

  // Kind and record line of the lookup that a step makes
  function automatic step_kind_e step_kind_of(work_e work);
    case (work)
      WORK_TRI, WORK_QTRI:                   return STEP_TRI;
      WORK_INST, WORK_MOTION0, WORK_MOTION1: return STEP_INST;
      default:                               return STEP_BOX;
    endcase
  endfunction

  function automatic inst_line_e inst_line_of(work_e work);
    case (work)
      WORK_MOTION0: return INST_LINE_MOTION0;
      WORK_MOTION1: return INST_LINE_MOTION1;
      default:      return INST_LINE_STATIC;
    endcase
  endfunction

  function automatic tri_pick_t tri_pick_of(work_e work, logic [QTRI_INDEX_W-1:0] index);
    tri_pick_t pick;
    pick.quant = work == WORK_QTRI;
    pick.index = pick.quant ? index : '0;
    return pick;
  endfunction

  // The next record of a leaf: a line on, or two from line 0 of a motion record. A quantized leaf
  // moves to the next triangle and takes the next line after triangle 3.
  function automatic step_t next_record_of(step_t step);
    step_t next;
    next      = step;
    next.rest = step.rest - 1'b1;
    case (step.work)
      WORK_MOTION0: next.line = step.line + LINE_PTR_W'(2);
      WORK_QTRI: begin
        next.line  = step.line + LINE_PTR_W'(step.index == '1);
        next.index = step.index + 1'b1;
      end
      default: next.line = step.line + LINE_PTR_W'(1);
    endcase
    if (step.work == WORK_MOTION1) next.work = WORK_MOTION0;
    return next;
  endfunction

  function automatic step_t step_of(child_ref_t child, logic level);
    step_t step;
    step.line  = child.ptr;
    step.rest  = child.count_m1;
    step.level = level;
    step.work  = work_of(child.kind);
    step.index = '0;
    return step;
  endfunction

  function automatic int queue_bank(queue_e queue);
    return (queue == QUEUE_BOX1 || queue == QUEUE_LEAF1) ? 1 : 0;
  endfunction

  // Bank 1 holds the odd lines
  function automatic queue_e queue_of(work_e work, logic bank);
    case (work)
      WORK_BOX:  return bank ? QUEUE_BOX1 : QUEUE_BOX0;
      WORK_PROC: return QUEUE_EVENT;
      default:   return bank ? QUEUE_LEAF1 : QUEUE_LEAF0;
    endcase
  endfunction

  // The remaining instance records, pushed below the BLAS entries and never skipped
  function automatic stack_entry_t cursor_entry(cursor_t cursor);
    stack_entry_t entry;
    entry.child.ptr      = cursor.line;
    entry.child.kind     = cursor.motion ? CHILD_MINST : CHILD_INST;
    entry.child.count_m1 = cursor.rest;
    entry.level          = 1'b0;
    entry.entry_hi       = entry_key(FP_NEG_INF);
    return entry;
  endfunction

  // Byte address of a spill group of a slot, with the stride in 32-byte units
  localparam int AREA_W = SLOT_W + GROUP_W + 1;

  function automatic logic [AREA_W-1:0] area_of(logic [GROUP_W-1:0] stride,
                                                logic [SLOT_W-1:0] slot);
    return AREA_W'(slot) * AREA_W'(stride);
  endfunction

  function automatic addr_t offset_address(addr_t base, logic [AREA_W-1:0] offset);
    return base + ADDR_W'({offset, {GROUP_BYTES_W{1'b0}}});
  endfunction

  function automatic addr_t area_address(addr_t base, logic [AREA_W-1:0] area,
                                         logic [GROUP_W-1:0] group);
    return offset_address(base, area + AREA_W'(group));
  endfunction

  function automatic logic fault_event(event_e kind, logic [1:0] arg);
    return kind == EVENT_FILL_FAULT || kind == EVENT_REFILL_ERROR ||
        (kind == EVENT_FINISH && finish_e'(arg) == FINISH_OVERFLOW);
  endfunction

endpackage
