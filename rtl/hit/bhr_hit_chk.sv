// Hit unit checker
`ifndef SYNTHESIS
module bhr_hit_chk
  import bhr_pkg::*;
  import bhr_hit_pkg::*;
#(
    parameter bit TRAVERSAL = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                hit_valid,
    input logic                hit_ready,
    input hit_t                hit_data,
    input logic                cand_valid,
    input logic                cand_ready,
    input cand_t               cand_data,
    input logic                verdict_valid,
    input logic                verdict_ready,
    input logic  [ SLOT_W-1:0] verdict_slot,
    input logic  [NUM_CTX-1:0] init_done,
    input logic                retire_valid,
    input logic  [  CTX_W-1:0] retire_ctx,
    input logic                retire_epoch,

    // Result sources
    input logic [NUM_SOURCES-1:0] source_valid,
    input logic [NUM_SOURCES-1:0] source_ready,
    input hit_t [NUM_SOURCES-1:0] source_data,

    // Traversal
    input logic                init_valid,
    input logic [  SLOT_W-1:0] init_slot,
    input logic                tri_valid,
    input logic [  SLOT_W-1:0] tri_slot,
    input logic                proc_valid,
    input logic [  SLOT_W-1:0] proc_slot,
    input logic                finish_valid,
    input logic [  SLOT_W-1:0] finish_slot,
    input logic                leaf_valid,
    input logic [  SLOT_W-1:0] leaf_slot,
    input logic                free_valid,
    input logic [  SLOT_W-1:0] free_slot,
    input logic                taken,
    input logic [SOURCE_W-1:0] taken_source,
    input logic [  SLOT_W-1:0] taken_slot
);

  // Life of each slot, from admission to release
  logic [NUM_SLOTS-1:0] live;
  logic [NUM_SLOTS-1:0] ended;
  logic [NUM_SLOTS-1:0] returned;
  logic [NUM_SLOTS-1:0] outstanding;
  logic                 traversal;
  logic                 trav_taken;
  logic                 presented;
  logic                 verdict_taken;

  // Build as a signal, so that the properties of the other build stay legal
  assign traversal = TRAVERSAL;
  assign trav_taken = taken && (taken_source == SOURCE_W'(SOURCE_TRAVERSAL));
  assign presented = cand_valid && cand_ready;
  assign verdict_taken = verdict_valid && verdict_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live        <= '0;
      ended       <= '0;
      returned    <= '0;
      outstanding <= '0;
    end else begin
      if (init_valid) begin
        live[init_slot]  <= 1'b1;
        ended[init_slot] <= 1'b0;
      end
      if (finish_valid) begin
        ended[finish_slot] <= 1'b1;
      end
      if (trav_taken) begin
        live[taken_slot]     <= 1'b0;
        returned[taken_slot] <= 1'b1;
      end
      if (free_valid) begin
        returned[free_slot] <= 1'b0;
      end
      if (verdict_taken && outstanding[verdict_slot]) begin
        outstanding[verdict_slot] <= 1'b0;
      end
      if (presented) begin
        outstanding[cand_data.slot] <= 1'b1;
      end
    end
  end

  // Closed ports in reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !hit_valid && !cand_valid && !verdict_ready && !retire_valid)
  else $error("port open during reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hit_valid, cand_valid, verdict_ready, leaf_valid, free_valid, source_ready}
  ))
  else $error("unknown control output");

  // Presented results and candidates hold until taken
  a_hit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid && !hit_ready |=> hit_valid && $stable(
      hit_data
  ))
  else $error("result changed or dropped while stalled");

  a_cand_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid && !cand_ready |=> cand_valid && $stable(
      cand_data
  ))
  else $error("candidate changed or dropped while stalled");

  a_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid && hit_ready |=> retire_valid && retire_ctx == $past(
      hit_data.ctx
  ) && retire_epoch == $past(
      hit_data.epoch
  ))
  else $error("retire event does not follow the hit port handshake");

  a_retire_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hit_valid && hit_ready) |=> !retire_valid)
  else $error("retire event without a handshake on the hit port");

  a_source_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(source_ready & source_valid))
  else $error("two result sources taken in one cycle");

  // Sources hold their results too
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    a_source_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        source_valid[source] && !source_ready[source] |=> source_valid[source] && $stable(
        source_data[source]
    ))
    else $error("result source %0d changed or dropped a result before it was taken", source);
  end

  a_sort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !traversal |-> !cand_valid && !verdict_ready && !leaf_valid && !free_valid &&
      !source_valid[SOURCE_TRAVERSAL])
  else $error("traversal side active in the sort-only build");

  // A slot is admitted only once released, and every admitted ray returns one result
  a_admit_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      traversal && init_valid |-> !live[init_slot] && !returned[init_slot])
  else $error("slot %0d admitted before it was released", init_slot);

  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) traversal && trav_taken |-> live[taken_slot] && ended[taken_slot])
  else $error("result for slot %0d, which holds no ended ray", taken_slot);

  a_release_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) traversal && free_valid |-> returned[free_slot])
  else $error("slot %0d released before its result was taken", free_slot);

  // Steps arrive for live rays only, and a ray ends once
  a_tri_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      traversal && tri_valid |-> live[tri_slot] && !ended[tri_slot])
  else $error("triangle result for slot %0d, which holds no running ray", tri_slot);

  a_proc_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      traversal && proc_valid |-> live[proc_slot] && !ended[proc_slot])
  else $error("procedural leaf for slot %0d, which holds no running ray", proc_slot);

  a_finish_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      traversal && finish_valid |-> live[finish_slot] && !ended[finish_slot])
  else $error("slot %0d ended twice or without a ray", finish_slot);

  a_leaf_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      traversal && leaf_valid |-> live[leaf_slot] && !ended[leaf_slot])
  else $error("leaf done for slot %0d, which holds no running ray", leaf_slot);

  // One candidate per slot outstanding
  a_one_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) traversal && presented |-> !outstanding[cand_data.slot])
  else $error("second candidate of slot %0d presented", cand_data.slot);

  a_cand_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      traversal && cand_valid |-> cand_data.rsvd == '0 && (cand_data.kind == CAND_TRIANGLE ||
      (cand_data.t == '0 && cand_data.u == '0 && cand_data.v == '0 && !cand_data.front_face)))
  else $error("candidate badly formatted");

  a_verdict_closed_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) traversal && verdict_ready |-> $past(
      init_done == '1
  ))
  else $error("verdict_ready before initialization ended");

  // Result contents
  a_result_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid && hit_data.status != ST_HIT |-> hit_data.t == '0 && hit_data.u == '0 &&
      hit_data.v == '0 && hit_data.prim_id == '0 && !hit_data.front_face && hit_data.inst_id == INST_NONE)
  else $error("result of status %0d carries hit fields", hit_data.status);

  a_result_rsvd :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid |-> hit_data.rsvd == '0)
  else $error("result reserved bits set");

endmodule

bind bhr_hit bhr_hit_chk #(
    .TRAVERSAL(TRAVERSAL)
) u_hit_chk (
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
    .verdict_slot (verdict_data[39:32]),
    .init_done    (cfg.init_done),
    .retire_valid (evt.retire_valid),
    .retire_ctx   (evt.retire_ctx),
    .retire_epoch (evt.retire_epoch),
    .source_valid (source_valid),
    .source_ready (source_ready),
    .source_data  (source_data),
    .init_valid   (slot_init.valid),
    .init_slot    (slot_init.data.slot),
    .tri_valid    (tri_res.valid),
    .tri_slot     (tri_res.data.slot),
    .proc_valid   (proc_req.valid),
    .proc_slot    (proc_req.data.slot),
    .finish_valid (finish.valid),
    .finish_slot  (finish.data.slot),
    .leaf_valid   (leaf_done.valid),
    .leaf_slot    (leaf_done.data.slot),
    .free_valid   (slot_free.valid),
    .free_slot    (slot_free.data),
    .taken        (taken),
    .taken_source (taken_source),
    .taken_slot   (taken_slot)
);
`endif
