// Instance transformer checker
`ifndef SYNTHESIS
module bhr_inst_chk
  import bhr_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 16,
    parameter  int STAGES = 2,
    parameter  int LATENCY = 4,
    localparam int COUNT_QUEUE_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input logic [       SLOT_W-1:0] in_slot,
    input inst_line_e               in_line,
    input logic                     queue_ready,
    input logic [COUNT_QUEUE_W-1:0] queue_count,
    input logic [COUNT_QUEUE_W-1:0] queue_free,
    input logic                     pop,
    input inst_line_e               pop_line,
    input logic [       SLOT_W-1:0] pop_slot,
    input logic                     world_we,
    input logic [       SLOT_W-1:0] world_slot,
    input logic                     load_valid,
    input inst_line_e               load_line,
    input fp32_t                    load_time,
    input logic                     mask_pass,
    input logic                     stash_we,
    input logic [       SLOT_W-1:0] stash_waddr,
    input logic                     stash_re,
    input logic [       SLOT_W-1:0] stash_raddr,
    input inst_line_e               stash_reader_line,
    input logic [       STAGES:1]   track_row,
    input logic                     setup_valid,
    input logic                     setup_row,
    input logic                     late_valid,
    input logic                     rest_valid,
    input logic                     setup_out_valid,
    input logic                     tail_valid,
    input logic                     result_valid,
    input logic [       SLOT_W-1:0] result_slot,
    input logic                     result_enter,
    input logic                     result_more,
    input logic                     ray_wr_valid
);

  localparam int WARM_W = $clog2(LATENCY + 1);

  // Credits keep the input queue from overflowing
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> queue_ready)
  else $error("instance arrived without a credit");

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count) + int'(queue_free) == QUEUE_DEPTH)
  else $error("queue count %0d and free %0d disagree", queue_count, queue_free);

  a_line_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_line inside {INST_LINE_STATIC, INST_LINE_MOTION0, INST_LINE_MOTION1})
  else $error("record of unknown line kind %0d", in_line);

  // Slots: one record in flight per slot, and no world ray written under it

  logic [NUM_SLOTS-1:0] busy;
  logic [NUM_SLOTS-1:0] armed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      if (result_valid) busy[result_slot] <= 1'b0;
      if (in_valid) busy[in_slot] <= 1'b1;
    end
  end

  a_one_record_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !busy[in_slot])
  else $error("slot %0d sent a record while its previous one is in flight", in_slot);

  a_world_ray_idle :
  assert property (@(posedge clk) disable iff (!rst_n) world_we |-> !busy[world_slot])
  else $error("world ray of slot %0d written while its record is in flight", world_slot);

  // Rows: a row record holds three cycles of the row stages alone

  a_row_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && pop_line != INST_LINE_MOTION0 |=> !pop ##1 !pop)
  else $error("record popped within three cycles of a static record or a line 1");

  a_row_slot_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (track_row & (track_row >> 1)) == '0 && (track_row & (track_row >> 2)) == '0)
  else $error("two records share a row slot, rows %b", track_row);

  // Stash: written by a passing line 0, read by a line 1 of a slot whose line 0 passed

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= '0;
    end else begin
      if (pop && pop_line == INST_LINE_MOTION1) armed[pop_slot] <= 1'b0;
      if (world_we) armed[world_slot] <= 1'b0;
      if (stash_we) armed[stash_waddr] <= 1'b1;
    end
  end

  a_line1_after_line0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && pop_line == INST_LINE_MOTION1 |-> armed[pop_slot])
  else $error("line 1 of slot %0d without a passing line 0 of the same ray", pop_slot);

  a_stash_write_line0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_we |-> load_valid && load_line == INST_LINE_MOTION0 && mask_pass)
  else $error("stash written by a record other than a passing line 0");

  a_stash_read_line1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_re |-> stash_reader_line == INST_LINE_MOTION1)
  else $error("stash read by a record other than a line 1");

  a_stash_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stash_we && stash_re && stash_waddr == stash_raddr))
  else $error("stash entry %0d read and written in one cycle", stash_raddr);

  a_time_not_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && load_line == INST_LINE_MOTION1 |-> !fp_is_nan(load_time))
  else $error("line 1 of a ray whose time is a NaN");

  // Fixed latency: every popped record answers exactly LATENCY cycles later, in its own slot

  logic [  WARM_W-1:0]             warm;
  logic [LATENCY-1:0]             pop_history;
  logic [LATENCY-1:0][SLOT_W-1:0] slot_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm <= '0;
    end else if (warm != WARM_W'(LATENCY)) begin
      warm <= warm + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    pop_history  <= {pop_history[LATENCY-2:0], pop};
    slot_history <= {slot_history[LATENCY-2:0], pop_slot};
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm == WARM_W'(LATENCY) |-> result_valid == pop_history[LATENCY-1])
  else $error("result valid %0d, but a pop %0d cycles ago was %0d", result_valid, LATENCY,
              pop_history[LATENCY-1]);

  a_result_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result_slot == slot_history[LATENCY-1])
  else $error("result of slot %0d, popped as slot %0d", result_slot, slot_history[LATENCY-1]);

  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) warm != WARM_W'(LATENCY) |-> !result_valid)
  else $error("result before any record could have been popped");

  // Side pipes stay in step with the track and the setup

  a_answer_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) late_valid == setup_valid)
  else $error("answer fields out of step with the setup input");

  a_rest_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) rest_valid == setup_row)
  else $error("tmin and ray flags out of step with the rows");

  a_tail_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid == setup_out_valid)
  else $error("answer tail out of step with the setup output");

  // Answers

  a_more_without_enter :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && result_more |-> !result_enter)
  else $error("answer asks for line 1 and enters the instance");

  a_write_on_enter :
  assert property (@(posedge clk) disable iff (!rst_n) ray_wr_valid == (result_valid && result_enter))
  else $error("instance ray written for an instance the ray does not enter");

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pop, result_valid, ray_wr_valid, stash_we, stash_re}
  ))
  else $error("unknown control output");

endmodule

bind bhr_inst bhr_inst_chk #(
    .QUEUE_DEPTH(TESTER_QUEUE_DEPTH),
    .STAGES     (AT_SETUP),
    .LATENCY    (LATENCY)
) u_inst_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (inst_in.valid),
    .in_slot          (inst_in.data.slot),
    .in_line          (inst_in.data.line),
    .queue_ready      (queue_ready),
    .queue_count      (queue_count),
    .queue_free       (queue_free),
    .pop              (pop),
    .pop_line         (queue_data.line),
    .pop_slot         (queue_data.slot),
    .world_we         (world_we),
    .world_slot       (world_ray.data.slot),
    .load_valid       (track_valid[AT_LOAD]),
    .load_line        (load.line),
    .load_time        (gate_rdata.ray_time),
    .mask_pass        (mask_pass),
    .stash_we         (stash_we),
    .stash_waddr      (load.slot),
    .stash_re         (stash_re),
    .stash_raddr      (track[AT_STASH_READ].slot),
    .stash_reader_line(track[AT_STASH_READ].line),
    .track_row        (track_row),
    .setup_valid      (setup_valid),
    .setup_row        (track_row[AT_SETUP]),
    .late_valid       (late_valid),
    .rest_valid       (rest_valid),
    .setup_out_valid  (setup_out_valid),
    .tail_valid       (tail_valid),
    .result_valid     (result.valid),
    .result_slot      (result.data.slot),
    .result_enter     (result.data.enter),
    .result_more      (result.data.more),
    .ray_wr_valid     (inst_ray_wr.valid)
);
`endif
