// Box tester checker
`ifndef SYNTHESIS
module bhr_box_chk
  import bhr_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     result_valid,
    input box_res_t result_data
);

  logic sorted;
  logic cleared;

  // Check the order of the hit children and the cleared places behind them
  always_comb begin
    sorted  = 1'b1;
    cleared = 1'b1;
    for (int c = 1; c < CHILDREN; c++) begin
      if (c < int'(result_data.num_hit) && fp_lt(
              result_data.entry[c], result_data.entry[c-1]
          )) begin
        sorted = 1'b0;
      end
    end
    for (int c = 0; c < CHILDREN; c++) begin
      if (c >= int'(result_data.num_hit) &&
          (result_data.entry[c] != '0 || result_data.child[c] != '0)) begin
        cleared = 1'b0;
      end
    end
  end

  // Results
  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !$isunknown(
      result_data
  ) && result_data.num_hit <= 3'(CHILDREN) && sorted && cleared)
  else $error("result children out of order or not cleared");

endmodule

bind bhr_box bhr_tester_chk #(
    .LATENCY    (LATENCY),
    .QUEUE_DEPTH(TESTER_QUEUE_DEPTH),
    .ITEM       ("node")
) u_tester_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .queue_ready (queue_ready),
    .queue_count (queue_count),
    .queue_free  (queue_free),
    .pop         (pop),
    .hold        (1'b0),
    .credit      (node_in.credit),
    .perf_event  (evt.perf_box_node),
    .world_we    (world_we),
    .world_waddr (world_waddr),
    .inst_we     (inst_we),
    .inst_waddr  (inst_waddr),
    .world_re    (world_re),
    .inst_re     (inst_re),
    .raddr       (queue_data.slot),
    .result_valid(result.valid)
);

bind bhr_box bhr_box_chk u_box_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .result_valid(result.valid),
    .result_data (result.data)
);
`endif
