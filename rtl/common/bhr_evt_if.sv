// Events from the units to the context manager
interface bhr_evt_if;
  import bhr_pkg::*;

  // Ray accounting
  logic                                 accept_valid;
  logic [CTX_W-1:0]                     accept_ctx;
  logic                                 accept_epoch;
  logic                                 retire_valid;
  logic [CTX_W-1:0]                     retire_ctx;
  logic                                 retire_epoch;
  logic                                 store_valid;
  logic [CTX_W-1:0]                     store_ctx;
  logic                                 invalid_valid;
  logic [CTX_W-1:0]                     invalid_ctx;
  logic                                 publish_valid;
  logic [CTX_W-1:0]                     publish_ctx;
  logic                                 publish_epoch;
  logic [PKT_COUNT_W-1:0]               publish_count;

  // Faults
  logic                                 trav_fault_valid;
  fault_evt_t                           trav_fault;
  logic                                 mem_fault_valid;
  fault_evt_t                           mem_fault;

  // Ring pointers of the sort-only build
  logic [NUM_CTX-1:0][RING_PTR_W-1:0]   ring_wptr;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0]   ring_iptr;

  // Bin manager state
  logic [NUM_CTX-1:0]                   flush_busy;
  logic                                 store_init_done;

  // Performance events, one pulse per cycle each
  logic                                 perf_intake_stall;
  logic                                 perf_packet;
  logic                                 perf_node_fetch;
  logic                                 perf_box_node;
  logic                                 perf_tri_test;
  logic                                 perf_cache_hit;
  logic                                 perf_cache_miss;
  logic                                 perf_spill;
  logic                                 perf_refill;
  logic                                 perf_age_release;

  modport ctx(
      input accept_valid, input accept_ctx, input accept_epoch,
      input retire_valid, input retire_ctx, input retire_epoch,
      input store_valid, input store_ctx, input invalid_valid, input invalid_ctx,
      input publish_valid, input publish_ctx, input publish_epoch, input publish_count,
      input trav_fault_valid, input trav_fault, input mem_fault_valid, input mem_fault,
      input ring_wptr, input ring_iptr, input flush_busy, input store_init_done,
      input perf_intake_stall, input perf_packet, input perf_node_fetch, input perf_box_node,
      input perf_tri_test, input perf_cache_hit, input perf_cache_miss, input perf_spill,
      input perf_refill, input perf_age_release
  );
  modport key(output accept_valid, output accept_ctx, output accept_epoch, output perf_intake_stall);
  modport hit(
      output retire_valid, output retire_ctx, output retire_epoch, output invalid_valid,
      output invalid_ctx
  );
  modport bin(
      output store_valid, output store_ctx, output flush_busy, output store_init_done,
      output perf_packet, output perf_age_release
  );
  modport mem(
      output publish_valid, output publish_ctx, output publish_epoch, output publish_count,
      output mem_fault_valid, output mem_fault, output ring_wptr, output ring_iptr,
      output perf_node_fetch
  );
  modport sched(output trav_fault_valid, output trav_fault, output perf_spill, output perf_refill);
  modport ncache(output perf_cache_hit, output perf_cache_miss);
  modport box_tester(output perf_box_node);
  modport tri_tester(output perf_tri_test);
endinterface
