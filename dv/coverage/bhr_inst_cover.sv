// Instance transformer cover points
module bhr_inst_cover
  import bhr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       result_valid,
    input inst_res_t  result,
    input logic       pop,
    input inst_line_e pop_line,
    input logic       load_valid,
    input inst_line_e load_line,
    input fp32_t      load_time
);

  logic line1_load;
  logic row_pop;

  assign line1_load = load_valid && load_line == INST_LINE_MOTION1;
  assign row_pop    = pop && pop_line != INST_LINE_MOTION0;

  // Answers

  inst_enter :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && result.enter);

  inst_mask_miss :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && !result.enter && !result.more);

  inst_line0_more :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && result.more);

  // Times of line 1 records

  inst_time_negative :
  cover property (@(posedge clk) disable iff (!rst_n) line1_load && load_time[FP_W-1]);

  inst_time_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      line1_load && (load_time == FP_POS_ZERO || load_time == FP_ONE));

  inst_time_above :
  cover property (@(posedge clk) disable iff (!rst_n)
      line1_load && !load_time[FP_W-1] && load_time[FP_W-2:0] > FP_ONE[FP_W-2:0]);

  inst_time_inside :
  cover property (@(posedge clk) disable iff (!rst_n)
      line1_load && !load_time[FP_W-1] && load_time != FP_POS_ZERO &&
      load_time[FP_W-2:0] < FP_ONE[FP_W-2:0]);

  // Closest spacing of the queue

  inst_line1_after_line0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      pop && pop_line == INST_LINE_MOTION0 ##1 pop && pop_line == INST_LINE_MOTION1);

  inst_line0_after_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      row_pop ##3 pop && pop_line == INST_LINE_MOTION0);

  inst_row_after_row :
  cover property (@(posedge clk) disable iff (!rst_n) row_pop ##3 row_pop);

  inst_line0_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      pop && pop_line == INST_LINE_MOTION0 ##1 pop && pop_line == INST_LINE_MOTION0);

endmodule

bind bhr_inst bhr_inst_cover u_inst_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .result_valid(result.valid),
    .result      (result.data),
    .pop         (pop),
    .pop_line    (queue_data.line),
    .load_valid  (track_valid[AT_LOAD]),
    .load_line   (load.line),
    .load_time   (gate_rdata.ray_time)
);
