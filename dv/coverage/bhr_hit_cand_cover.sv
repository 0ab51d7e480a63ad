// Candidate and verdict cover points
module bhr_hit_cand_cover
  import bhr_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     verdict_valid,
    input logic                     verdict_ready,
    input verdict_t                 verdict,
    input logic                     cand_valid,
    input cand_t                    cand,
    input logic     [NUM_SLOTS-1:0] aborted
);

  // A verdict owed to a ray that the abort has already returned, and a candidate on the port of an
  // aborted ray
  hit_abort_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_ready && aborted[verdict.slot]);

  hit_abort_presented :
  cover property (@(posedge clk) disable iff (!rst_n) cand_valid && aborted[cand.slot]);

endmodule

bind bhr_hit_cand bhr_hit_cand_cover u_cand_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .verdict_valid(verdict_valid),
    .verdict_ready(verdict_ready),
    .verdict      (verdict_data),
    .cand_valid   (cand_valid),
    .cand         (cand_data),
    .aborted      (aborted)
);
