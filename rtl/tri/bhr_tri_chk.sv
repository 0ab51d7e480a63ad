// Triangle tester checker
`ifndef SYNTHESIS
module bhr_tri_chk
  import bhr_pkg::*;
#(
    parameter int DECODE_LAT = 5,
    parameter int QUEUE_DEPTH = 16,
    localparam int OWED_W = $clog2(QUEUE_DEPTH + 1) + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tri_valid,
    // Only the pick and the vertex indices are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input tri_in_t                tri_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   credit,
    input logic                   entry_valid,
    input vec3_t      [2:0]       entry_vertex,
    input logic                   result_valid,
    input tri_res_t               result_data
);

  localparam int RESET_AGE_W = $clog2(DECODE_LAT + 1);

  logic [RESET_AGE_W-1:0] age;
  logic [ DECODE_LAT-1:0] sent;
  logic [ DECODE_LAT-1:0] sent_miss;
  logic [     OWED_W-1:0] owed;
  /* verilator lint_off UNUSEDSIGNAL */
  qtri_line_t             line;
  /* verilator lint_on UNUSEDSIGNAL */
  qtri_index_t            index;
  logic                   absent_vertex;
  logic                   all_nan;

  assign line = qtri_line_t'(tri_data.rec);
  assign index = line.index[tri_data.pick.index];
  assign absent_vertex = tri_data.pick.quant && (index.v0 >= 3'd6 || index.v1 >= 3'd6 ||
      index.v2 >= 3'd6);

  always_comb begin
    all_nan = 1'b1;
    for (int c = 0; c < 3; c++) begin
      all_nan &= fp_is_nan(entry_vertex[c].x) && fp_is_nan(entry_vertex[c].y) &&
          fp_is_nan(entry_vertex[c].z);
    end
  end

  // Count cycles since reset, delay the inputs by the decode latency, and count the lines sent
  // and not yet credited back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (age != RESET_AGE_W'(DECODE_LAT)) begin
      age <= age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    sent      <= {sent[DECODE_LAT-2:0], tri_valid};
    sent_miss <= {sent_miss[DECODE_LAT-2:0], tri_valid && absent_vertex};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + OWED_W'(tri_valid) - OWED_W'(credit);
    end
  end

  // Decode stages
  a_pick_known :
  assert property (@(posedge clk) disable iff (!rst_n) tri_valid |-> !$isunknown(tri_data.pick))
  else $error("triangle line with an unknown pick");

  a_decode_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      age == RESET_AGE_W'(DECODE_LAT) |-> entry_valid == sent[DECODE_LAT-1])
  else $error("queue entry does not follow its line after %0d cycles", DECODE_LAT);

  a_decode_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      age != RESET_AGE_W'(DECODE_LAT) |-> !entry_valid)
  else $error("queue entry before any line could arrive");

  a_entry_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid |-> !$isunknown(entry_vertex))
  else $error("queue entry with an unknown vertex");

  a_forced_miss_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
      age == RESET_AGE_W'(DECODE_LAT) && sent_miss[DECODE_LAT-1] |-> all_nan)
  else $error("triangle naming vertex 6 or 7 reached the queue with a vertex that is not a NaN");

  a_lines_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= OWED_W'(QUEUE_DEPTH))
  else $error("%0d triangle lines in the decode stages and the queue against %0d credits", owed,
              QUEUE_DEPTH);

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

bind bhr_tri bhr_tri_chk #(
    .DECODE_LAT (DECODE_LAT),
    .QUEUE_DEPTH(TESTER_QUEUE_DEPTH)
) u_tri_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tri_valid   (tri_in.valid),
    .tri_data    (tri_in.data),
    .credit      (tri_in.credit),
    .entry_valid (in_valid),
    .entry_vertex(decoded_vertex),
    .result_valid(result.valid),
    .result_data (result.data)
);
`endif
