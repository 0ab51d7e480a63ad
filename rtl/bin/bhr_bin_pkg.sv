// Bin manager definitions
package bhr_bin_pkg;
  import bhr_pkg::*;

  // Release reasons, highest priority first
  typedef enum logic [2:0] {
    REASON_AGE       = 3'd0,
    REASON_ABORT     = 3'd1,
    REASON_THRESHOLD = 3'd2,
    REASON_CONFLICT  = 3'd3,
    REASON_HWM       = 3'd4,
    REASON_FLUSH     = 3'd5,
    REASON_COMMIT    = 3'd6
  } reason_e;

  // Cycles a list may stay in its bin past its age limit
  localparam int AGE_MARGIN = 40;

  // Cycle stamps cover the largest age limit plus the margin
  localparam int TIME_W = AGE_W + 1;

  // Store word: the ray with its bin and epoch
  typedef struct packed {
    logic             epoch;
    logic [BIN_W-1:0] bin;
    ray_t             ray;
  } word_t;

  localparam int WORD_W = $bits(word_t);

endpackage
