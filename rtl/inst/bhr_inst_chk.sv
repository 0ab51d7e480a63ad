// Instance transformer checker
`ifndef SYNTHESIS
module bhr_inst_chk #(
    parameter int QUEUE_DEPTH = 16,
    parameter int META_DEPTH = 16,
    localparam int COUNT_QUEUE_W = $clog2(QUEUE_DEPTH + 1),
    localparam int COUNT_META_W = $clog2(META_DEPTH + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input logic                     queue_ready,
    input logic [COUNT_QUEUE_W-1:0] queue_count,
    input logic [COUNT_QUEUE_W-1:0] queue_free,
    input logic                     pop,
    input logic                     load_valid,
    input logic [              1:0] issue_state,
    input logic                     meta_valid,
    input logic                     out_row_valid,
    input logic [              1:0] out_row_index,
    input logic                     result_ready,
    input logic                     result_valid,
    input logic [ COUNT_META_W-1:0] result_count,
    input logic [ COUNT_META_W-1:0] result_free,
    input logic                     setup_out_valid,
    input logic                     ray_wr_valid,
    input logic                     enter
);

  // Credits keep the input queue from overflowing
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> queue_ready)
  else $error("instance arrived without a credit");

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count) + int'(queue_free) == QUEUE_DEPTH)
  else $error("queue count %0d and free %0d disagree", queue_count, queue_free);

  // Sequencing
  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pop |=> !pop ##1 !pop)
  else $error("instances popped closer than three cycles apart");

  a_load_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop |=> load_valid)
  else $error("popped instance not loaded");

  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_state == 2'd1 |=> issue_state == 2'd2 ##1 issue_state == 2'd3)
  else $error("rows not issued in order");

  a_last_row_meets_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_valid |-> out_row_valid && out_row_index == 2'd2)
  else $error("instance fields out of step with the last row");

  // Result fields wait beside the setup pipeline
  a_meta_room :
  assert property (@(posedge clk) disable iff (!rst_n) meta_valid |-> result_ready)
  else $error("result field queue full");

  a_meta_present :
  assert property (@(posedge clk) disable iff (!rst_n) setup_out_valid |-> result_valid)
  else $error("setup output without result fields");

  a_meta_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(result_count) + int'(result_free) == META_DEPTH)
  else $error("result field count %0d and free %0d disagree", result_count, result_free);

  a_write_on_enter :
  assert property (@(posedge clk) disable iff (!rst_n) ray_wr_valid == (setup_out_valid && enter))
  else $error("instance ray written for an instance the ray does not enter");

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pop, setup_out_valid, ray_wr_valid}
  ))
  else $error("unknown control output");

endmodule

bind bhr_inst bhr_inst_chk #(
    .QUEUE_DEPTH(TESTER_QUEUE_DEPTH),
    .META_DEPTH (META_DEPTH)
) u_inst_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (inst_in.valid),
    .queue_ready    (queue_ready),
    .queue_count    (queue_count),
    .queue_free     (queue_free),
    .pop            (pop),
    .load_valid     (load_valid),
    .issue_state    (issue_state),
    .meta_valid     (meta_valid),
    .out_row_valid  (out_row_valid),
    .out_row_index  (out_row_index),
    .result_ready   (result_ready),
    .result_valid   (result_valid),
    .result_count   (result_count),
    .result_free    (result_free),
    .setup_out_valid(setup_out_valid),
    .ray_wr_valid   (inst_ray_wr.valid),
    .enter          (result_meta.enter)
);
`endif
