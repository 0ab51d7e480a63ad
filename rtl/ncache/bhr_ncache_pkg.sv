// Node cache types
package bhr_ncache_pkg;
  import bhr_pkg::*;

  // Geometry
  localparam int NUM_BANKS = 2;
  localparam int NUM_SETS = 64;
  localparam int SET_W = 6;
  localparam int NUM_WAYS = 4;
  localparam int WAY_W = 2;
  localparam int CACHE_TAG_W = LINE_PTR_W - 1 - SET_W;
  localparam int DATA_ADDR_W = SET_W + WAY_W;

  // Misses
  localparam int MSHR_W = 5;
  localparam int BEAT_W = 2;
  localparam int HOLD_DEPTH = 4;

  // Testers and their credits
  localparam int NUM_TESTERS = 3;
  localparam int TESTER_CREDITS = 16;
  localparam int CREDIT_W = 5;
  localparam int BOX_QUEUE_DEPTH = TESTER_CREDITS;
  localparam int BOX_QUEUE_W = 4;

  // Performance event backlog
  localparam int PERF_BACKLOG_W = 16;

  typedef logic [NUM_CTX-1:0] ctx_mask_t;
  typedef logic [CACHE_TAG_W-1:0] cache_tag_t;
  typedef logic [MSHR_W-1:0] mshr_id_t;
  typedef logic [CACHE_TAG_W*NUM_WAYS-1:0] set_tags_t;

  // Tree pseudo-LRU of a set: bit 0 picks the pair, bits 1 and 2 the way in ways 0-1 and 2-3. A
  // set bit points at the upper half.
  typedef logic [NUM_WAYS-2:0] plru_t;

  typedef enum logic [1:0] {
    TESTER_BOX  = 2'd0,
    TESTER_TRI  = 2'd1,
    TESTER_INST = 2'd2
  } tester_e;

  // A lookup and the context it reads for
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [CTX_W-1:0]  ctx;
    logic              level;
    step_kind_e        kind;
    inst_line_e        inst_line;
    tri_pick_t         tri_pick;
    line_ptr_t         line;
  } request_t;

  // What a slot needs to replay, kept per slot
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic             level;
    step_kind_e       kind;
    inst_line_e       inst_line;
    tri_pick_t        tri_pick;
    line_ptr_t        line;
  } stored_t;

  typedef enum logic [1:0] {
    OP_LOOKUP  = 2'd0,
    OP_REPLAY  = 2'd1,
    OP_REISSUE = 2'd2,
    OP_INSTALL = 2'd3
  } op_kind_e;

  // One operation in a bank pipeline
  typedef struct packed {
    logic     valid;
    op_kind_e kind;
    mshr_id_t mshr;
    request_t request;
  } op_t;

  function automatic tester_e tester_of(step_kind_e kind);
    case (kind)
      STEP_TRI:  return TESTER_TRI;
      STEP_INST: return TESTER_INST;
      default:   return TESTER_BOX;
    endcase
  endfunction

  function automatic logic [WAY_W-1:0] plru_victim(plru_t bits);
    return bits[0] ? {1'b1, bits[2]} : {1'b0, bits[1]};
  endfunction

  // Point every node on the way's path away from it
  function automatic plru_t plru_touch(plru_t bits, logic [WAY_W-1:0] way);
    plru_t touched;
    touched = bits;
    touched[0] = !way[1];
    if (way[1]) touched[2] = !way[0];
    else touched[1] = !way[0];
    return touched;
  endfunction

  // The line fields take the whole line pointer and keep some of its bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(line_ptr_t line);
    return line[SET_W:1];
  endfunction

  function automatic cache_tag_t tag_of(line_ptr_t line);
    return line[LINE_PTR_W-1:SET_W+1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
