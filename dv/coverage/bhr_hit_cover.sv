// Hit unit cover points
module bhr_hit_cover
  import bhr_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     hit_valid,
    input logic     hit_ready,
    input hit_t     hit,
    input logic     cand_valid,
    input logic     cand_ready,
    input cand_t    cand,
    input logic     verdict_valid,
    input logic     verdict_ready,
    input verdict_t verdict,
    input logic     invalid_valid,
    input logic     aborted_valid,
    input logic     fault_valid,
    input logic     finish_valid
);

  logic returned;
  logic judged;

  assign returned = hit_valid && hit_ready;
  assign judged   = verdict_valid && verdict_ready;

  hit_verdict_accept :
  cover property (@(posedge clk) disable iff (!rst_n) judged && verdict.kind == VERDICT_ACCEPT);

  hit_verdict_ignore :
  cover property (@(posedge clk) disable iff (!rst_n) judged && verdict.kind == VERDICT_IGNORE);

  hit_verdict_terminate :
  cover property (@(posedge clk) disable iff (!rst_n) judged && verdict.kind == VERDICT_TERMINATE);

  hit_cand_procedural :
  cover property (@(posedge clk) disable iff (!rst_n)
      cand_valid && cand_ready && cand.kind == CAND_PROCEDURAL);

  hit_result_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) returned && hit.status == ST_INVALID);

  hit_result_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) returned && hit.status == ST_ABORTED);

  hit_result_fault :
  cover property (@(posedge clk) disable iff (!rst_n) returned && hit.status == ST_FAULT);

  hit_return_contention :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(
      {invalid_valid, aborted_valid, fault_valid, finish_valid}
  ) >= 2);

endmodule

bind bhr_hit bhr_hit_cover u_hit_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .hit_valid    (hit_valid),
    .hit_ready    (hit_ready),
    .hit          (hit_data),
    .cand_valid   (cand_valid),
    .cand_ready   (cand_ready),
    .cand         (cand_data),
    .verdict_valid(verdict_valid),
    .verdict_ready(verdict_ready),
    .verdict      (verdict_data),
    .invalid_valid(invalid_res.valid),
    .aborted_valid(aborted_res.valid),
    .fault_valid  (fault_res.valid),
    .finish_valid (finish.valid)
);
