// Records shared by the bus-functional models and the testbenches
package bhr_bfm_pkg;

  import bhr_pkg::*;

  // A write burst as the memory took it
  typedef struct {
    axi_id_t id;
    addr_t addr;
    int beats;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    axi_resp_e resp;
    longint aw_cycle;
    longint last_cycle;
  } axi_write_t;

  // An error response the memory gave
  typedef struct {
    longint cycle;
    axi_id_t id;
    addr_t addr;
    logic on_write;
    axi_resp_e resp;
  } axi_error_t;

  // A result or candidate taken from the block
  typedef struct {
    hit_t   hit;
    longint cycle;
  } taken_hit_t;

  typedef struct {
    cand_t  cand;
    longint cycle;
  } taken_cand_t;

  // Ready of a sink port: random at a percentage, or a fixed pattern
  typedef enum int {
    READY_RANDOM,
    READY_LOW,
    READY_LONG_LOW,
    READY_ALTERNATE,
    READY_AFTER_NEW,
    READY_HIGH
  } ready_pattern_e;

endpackage
