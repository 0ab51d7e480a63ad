// Lint harness of the hit unit
module bhr_hit_lint
  import bhr_pkg::*;
#(
    parameter bit SORT_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Hit return
    output logic             hit_valid,
    input  logic             hit_ready,
    output logic [HIT_W-1:0] hit_data,

    // Candidates and verdicts
    output logic                 cand_valid,
    input  logic                 cand_ready,
    output logic [   CAND_W-1:0] cand_data,
    input  logic                 verdict_valid,
    output logic                 verdict_ready,
    input  logic [VERDICT_W-1:0] verdict_data,

    // Result sources
    input  logic [2:0] source_valid,
    output logic [2:0] source_ready,
    input  hit_t [2:0] source_data,

    // Traversal
    input  logic                    slot_init_valid,
    input  slot_init_t              slot_init_data,
    input  logic                    tri_valid,
    input  tri_res_t                tri_data,
    output logic                    tri_hold,
    input  logic                    proc_valid,
    input  proc_req_t               proc_data,
    input  logic                    finish_valid,
    input  finish_t                 finish_data,
    output logic                    leaf_valid,
    output leaf_done_t              leaf_data,
    output logic                    free_valid,
    output logic       [SLOT_W-1:0] free_slot,
    output fp32_t                   closest_t      [NUM_SLOTS],

    // Configuration and events
    input  logic [NUM_CTX-1:0] init_done,
    input  logic [NUM_CTX-1:0] ctx_abort,
    output logic               retire_valid,
    output logic [  CTX_W-1:0] retire_ctx,
    output logic               retire_epoch,
    output logic               invalid_valid,
    output logic [  CTX_W-1:0] invalid_ctx
);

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

  // Result sources
  assign invalid_res.valid = source_valid[0];
  assign invalid_res.data = source_data[0];
  assign source_ready[0] = invalid_res.ready;
  assign aborted_res.valid = source_valid[1];
  assign aborted_res.data = source_data[1];
  assign source_ready[1] = aborted_res.ready;
  assign fault_res.valid = source_valid[2];
  assign fault_res.data = source_data[2];
  assign source_ready[2] = fault_res.ready;

  // Traversal
  assign slot_init.valid = slot_init_valid;
  assign slot_init.data = slot_init_data;
  assign tri_res.valid = tri_valid;
  assign tri_res.data = tri_data;
  assign proc_req.valid = proc_valid;
  assign proc_req.data = proc_data;
  assign finish.valid = finish_valid;
  assign finish.data = finish_data;
  assign leaf_valid = leaf_done.valid;
  assign leaf_data = leaf_done.data;
  assign free_valid = slot_free.valid;
  assign free_slot = slot_free.data;

  // Configuration and events
  assign cfg.bank = '0;
  assign cfg.ring = '0;
  assign cfg.global_cfg = '0;
  assign cfg.epoch = '0;
  assign cfg.init_done = init_done;
  assign cfg.abort = ctx_abort;
  assign cfg.flush = '0;
  assign cfg.commit = '0;
  assign cfg.ring_rptr = '0;
  assign retire_valid = evt.retire_valid;
  assign retire_ctx = evt.retire_ctx;
  assign retire_epoch = evt.retire_epoch;
  assign invalid_valid = evt.invalid_valid;
  assign invalid_ctx = evt.invalid_ctx;

  bhr_hit #(
      .BUILD(SORT_BUILD ? BUILD_SORT : BUILD_FULL)
  ) u_hit (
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

endmodule
