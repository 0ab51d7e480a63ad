// Triangle tester checker
`ifndef SYNTHESIS
module bhr_tri_chk
  import bhr_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     result_valid,
    input tri_res_t result_data
);

  // Results
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !$isunknown(result_data))
  else $error("unknown result field");

  a_miss_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_data.hit |->
      {result_data.opaque, result_data.front_face, result_data.t, result_data.u,
       result_data.v} == '0)
  else $error("miss result carries hit fields");

  a_hit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_data.hit |-> !fp_is_nan(
      result_data.t
  ))
  else $error("hit with an undefined distance");

endmodule

bind bhr_tri bhr_tester_chk #(
    .LATENCY    (LATENCY),
    .QUEUE_DEPTH(TESTER_QUEUE_DEPTH),
    .ITEM       ("triangle")
) u_tester_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .queue_ready (queue_ready),
    .queue_count (queue_count),
    .queue_free  (queue_free),
    .pop         (pop),
    .hold        (hold),
    .credit      (tri_in.credit),
    .perf_event  (evt.perf_tri_test),
    .world_we    (world_we),
    .world_waddr (world_waddr),
    .inst_we     (inst_we),
    .inst_waddr  (inst_waddr),
    .world_re    (world_re),
    .inst_re     (inst_re),
    .raddr       (queue_data.slot),
    .result_valid(result.valid)
);

bind bhr_tri bhr_tri_chk u_tri_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .result_valid(result.valid),
    .result_data (result.data)
);
`endif
