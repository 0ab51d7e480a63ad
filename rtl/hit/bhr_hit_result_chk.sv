// Result path checker
`ifndef SYNTHESIS
module bhr_hit_result_chk
  import bhr_pkg::*;
  import bhr_hit_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             finish_valid,
    input logic                             finish_pending,
    input logic                             read_valid,
    input logic [$clog2(OUT_DEPTH + 1)-1:0] out_free
);

  a_finish_once :
  assert property (@(posedge clk) disable iff (!rst_n) finish_valid |-> !finish_pending)
  else $error("ending of a slot whose result is still pending");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> out_free != '0)
  else $error("result read without room in the output buffer");

endmodule

bind bhr_hit_result bhr_hit_result_chk u_hit_result_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .finish_valid  (finish_valid),
    .finish_pending(finished_q[finish_data.slot]),
    .read_valid    (read_q_valid),
    .out_free      (out_free)
);
`endif
