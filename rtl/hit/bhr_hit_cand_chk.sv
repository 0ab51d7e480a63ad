// Candidate path checker
`ifndef SYNTHESIS
module bhr_hit_cand_chk
  import bhr_pkg::*;
  import bhr_hit_pkg::*;
#(
    parameter int TRI_LATENCY = TRI_LAT
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    queue_valid,
    input cand_state_e                             queue_state,
    input logic                                    proc_valid,
    input cand_state_e                             proc_state,
    input logic                                    presented,
    input cand_state_e                             presented_state,
    input logic                                    verdict_claim,
    input cand_state_e                             claim_state,
    input logic        [               SLOT_W-1:0] verdict_slot,
    input logic                                    present_read,
    input logic                                    present_aborting,
    input logic                                    read_valid,
    input logic        [$clog2(OUT_DEPTH + 1)-1:0] out_free,
    input logic                                    abort_valid,
    input logic        [               SLOT_W-1:0] abort_slot,
    input logic                                    free_valid,
    input logic                                    hold_valid,
    input logic        [            NUM_SLOTS-1:0] waiting,
    input logic        [            NUM_SLOTS-1:0] aborted,
    input logic        [            NUM_SLOTS-1:0] under_abort,
    input logic                                    verdict_update,
    input logic        [               SLOT_W-1:0] update_slot,
    input logic                                    open,
    input logic                                    verdict_valid,
    input logic                                    verdict_ready
);

  // A verdict held off by the register waits for the tester's free cycle after one hold: the hold
  // register, the tester's latency and the input register. A slot release that waits for its port
  // is gone before that free cycle, as long as the tester is deeper than the release's wait.
  localparam int VERDICT_WAIT_BOUND = TRI_LATENCY + 2;

  int verdict_wait;
  int release_hold;

  initial begin
    if (TRI_LATENCY + 1 < RELEASE_HOLD_BOUND) begin
      $error("tester latency %0d is below the slot release wait of %0d cycles", TRI_LATENCY,
             RELEASE_HOLD_BOUND);
    end
  end

  // A slot has one candidate at a time
  a_single_triangle :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid |-> queue_state == CAND_IDLE)
  else $error("triangle candidate for a slot that already waits");

  a_single_procedural :
  assert property (@(posedge clk) disable iff (!rst_n) proc_valid |-> proc_state == CAND_IDLE)
  else $error("procedural candidate for a slot that already waits");

  // States move in order
  a_presented_sent :
  assert property (@(posedge clk) disable iff (!rst_n) presented |-> presented_state == CAND_SENT)
  else $error("candidate presented from state %s", presented_state.name());

  a_claim_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_claim |-> claim_state == CAND_OUTSTANDING)
  else $error("verdict claimed a slot in state %s", claim_state.name());

  // Aborts and verdicts never act on one slot in one cycle
  a_abort_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_valid && verdict_claim |-> abort_slot != verdict_slot)
  else $error("abort and verdict on slot %0d in one cycle", abort_slot);

  a_present_not_aborting :
  assert property (@(posedge clk) disable iff (!rst_n) present_read |-> !present_aborting)
  else $error("candidate of a context under abort sent to the port");

  // Reads are made only with room in the output buffer
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> out_free != '0)
  else $error("candidate read without room in the output buffer");

  // A slot release waiting for its port leaves within a fixed number of cycles
  always_ff @(posedge clk) begin
    if (!rst_n || !hold_valid) begin
      release_hold <= 0;
    end else begin
      release_hold <= release_hold + 1;
    end
  end

  a_hold_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid |-> release_hold < RELEASE_HOLD_BOUND)
  else $error("slot release waited beyond the bound of %0d cycles", RELEASE_HOLD_BOUND);

  a_hold_sent :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid ##1 !hold_valid |-> free_valid)
  else $error("waiting slot release left without a beat on slot_free");

  // Late verdicts of aborted rays are dropped
  a_update_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_update |-> !aborted[update_slot])
  else $error("verdict of aborted slot %0d reached the update path", update_slot);

  // A waiting ray of a context under abort is ended within a fixed number of cycles, whatever the
  // leaf traffic
  int unsigned abort_age[NUM_SLOTS];

  always @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!rst_n || !(waiting[slot] && under_abort[slot] && !aborted[slot])) begin
        abort_age[slot] <= 0;
      end else begin
        abort_age[slot] <= abort_age[slot] + 1;
        if (abort_age[slot] >= ABORT_PICK_BOUND) begin
          $error("waiting slot %0d not ended %0d cycles into its abort, bound %0d", slot,
                 abort_age[slot] + 1, ABORT_PICK_BOUND);
        end
      end
    end
  end

  // Count the cycles a verdict waits at the port
  always_ff @(posedge clk) begin
    if (!rst_n || !open || !verdict_valid || verdict_ready) begin
      verdict_wait <= 0;
    end else begin
      verdict_wait <= verdict_wait + 1;
    end
  end

  a_verdict_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_wait >= VERDICT_WAIT_BOUND |-> !open || !verdict_valid || verdict_ready)
  else $error("verdict waited at the port beyond the bound of %0d cycles", VERDICT_WAIT_BOUND);

endmodule

bind bhr_hit_cand bhr_hit_cand_chk #(
    .TRI_LATENCY(TRI_LATENCY)
) u_hit_cand_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .queue_valid     (queue_valid),
    .queue_state     (state_q[queue_slot]),
    .proc_valid      (proc_valid),
    .proc_state      (state_q[proc_data.slot]),
    .presented       (presented),
    .presented_state (state_q[cand_data.slot]),
    .verdict_claim   (verdict_claim),
    .claim_state     (state_q[verdict_q_slot]),
    .verdict_slot    (verdict_q_slot),
    .present_read    (present_read),
    .present_aborting(under_abort[present_q_slot]),
    .read_valid      (read_q_valid),
    .out_free        (out_free),
    .abort_valid     (abort_valid),
    .abort_slot      (abort_q_slot),
    .free_valid      (free_valid),
    .hold_valid      (hold_valid),
    .waiting         (waiting),
    .aborted         (aborted_q),
    .under_abort     (under_abort),
    .verdict_update  (update_valid),
    .update_slot     (update_slot),
    .open            (open),
    .verdict_valid   (verdict_valid),
    .verdict_ready   (verdict_ready)
);
`endif
