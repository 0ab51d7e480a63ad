// Hit unit definitions
package bhr_hit_pkg;
  import bhr_pkg::*;

  // Return arbiter sources
  localparam int NUM_SOURCES = 4;
  localparam int SOURCE_W = 2;
  localparam int SOURCE_INVALID = 0;
  localparam int SOURCE_ABORTED = 1;
  localparam int SOURCE_FAULT = 2;
  localparam int SOURCE_TRAVERSAL = 3;

  // Output buffers of the candidate and result paths
  localparam int OUT_DEPTH = 4;

  // Cycles within which an abort ends a ray that waits for a verdict: the abort picker takes at
  // most two cycles a slot, and a parked ending leaves within one round of the park picker
  localparam int ABORT_PICK_BOUND = 2 * NUM_SLOTS + 4;
  localparam int PARK_BOUND = NUM_SLOTS;

  // Cycles a settled owed verdict's slot release may wait for the slot_free port: the results
  // already read when it starts waiting, in the result buffer and the port's skid buffer, leave first
  localparam int RELEASE_HOLD_BOUND = OUT_DEPTH + 3;

  // Hit record, as kept for the closest hit and for a triangle candidate
  typedef struct packed {
    logic        front_face;
    logic [31:0] inst_id;
    logic [31:0] prim_id;
    fp32_t       v;
    fp32_t       u;
    fp32_t       t;
  } hit_entry_t;

  // Procedural candidate
  typedef struct packed {
    logic [31:0] inst_id;
    logic [31:0] prim_id;
  } proc_entry_t;

  // Ray fields that candidates and verdicts need
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    fp32_t            tmin;
  } cand_info_t;

  // Ray fields that results need
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [CTX_W-1:0] ctx;
    logic             epoch;
  } result_info_t;

  // Ending requested by the scheduler
  typedef enum logic [1:0] {
    END_CLOSEST = 2'd0,
    END_FAULT   = 2'd1,
    END_ABORTED = 2'd2
  } end_e;

  // Candidate state of a slot; a picked candidate may still be dropped, a sent one may not
  typedef enum logic [2:0] {
    CAND_IDLE        = 3'd0,
    CAND_QUEUED      = 3'd1,
    CAND_PICKED      = 3'd2,
    CAND_SENT        = 3'd3,
    CAND_OUTSTANDING = 3'd4
  } cand_state_e;

  // Order of two hits at an equal t: lower primitive, then lower instance
  function automatic logic closer_on_tie(logic [31:0] prim_id, logic [31:0] inst_id,
                                         logic [31:0] best_prim_id, logic [31:0] best_inst_id);
    return (prim_id < best_prim_id) || ((prim_id == best_prim_id) && (inst_id < best_inst_id));
  endfunction

endpackage
