// Triangle tester checker
`ifndef SYNTHESIS
module bhr_tri_chk
  import bhr_pkg::*;
#(
    parameter int LATENCY = 1,
    parameter int QUEUE_DEPTH = 16,
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         in_valid,
    input logic                         queue_ready,
    input logic     [QUEUE_COUNT_W-1:0] queue_count,
    input logic     [QUEUE_COUNT_W-1:0] queue_free,
    input logic                         pop,
    input logic                         hold,
    input logic                         credit,
    input logic                         perf_tri_test,
    input logic                         world_we,
    input logic     [       SLOT_W-1:0] world_waddr,
    input logic                         inst_we,
    input logic     [       SLOT_W-1:0] inst_waddr,
    input logic                         world_re,
    input logic                         inst_re,
    input logic     [       SLOT_W-1:0] raddr,
    input logic                         result_valid,
    input tri_res_t                     result_data
);

  localparam int RESET_AGE_W = $clog2(LATENCY + 1);

  logic [RESET_AGE_W-1:0] age;
  logic [    LATENCY-1:0] history;
  logic [QUEUE_COUNT_W:0] outstanding;

  // Count cycles since reset and delay the pops by the latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (age != RESET_AGE_W'(LATENCY)) begin
      age <= age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    history <= {history[LATENCY-2:0], pop};
  end

  // Track the sender's view: entries sent and not yet credited back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + (QUEUE_COUNT_W + 1)'(in_valid) - (QUEUE_COUNT_W + 1)'(credit);
    end
  end

  // Credits and the input queue
  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, pop, credit, result_valid, world_we, inst_we}
  ))
  else $error("unknown control signal");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> queue_ready)
  else $error("triangle sent to a full queue");

  a_free_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_free == QUEUE_COUNT_W'(QUEUE_DEPTH) - queue_count)
  else $error("queue free space %0d does not match its count", queue_free);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding <= (QUEUE_COUNT_W + 1)'(QUEUE_DEPTH))
  else $error("%0d triangles outstanding against %0d credits", outstanding, QUEUE_DEPTH);

  a_credit_per_pop :
  assert property (@(posedge clk) disable iff (!rst_n) credit == pop && perf_tri_test == pop)
  else $error("credit or test event without a pop");

  a_pop_when_filled :
  assert property (@(posedge clk) disable iff (!rst_n) pop == (queue_count != '0 && !hold))
  else $error("queue held an entry without a pop");

  // Ray RAMs: a slot is never read in the cycle it is written
  a_world_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(world_re && world_we && raddr == world_waddr))
  else $error("world ray of slot %0d read while written", raddr);

  a_inst_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(inst_re && inst_we && raddr == inst_waddr))
  else $error("instance ray of slot %0d read while written", raddr);

  // Results: one per triangle, a fixed latency after its pop
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      age == RESET_AGE_W'(LATENCY) |-> result_valid == history[LATENCY-1])
  else $error("result valid does not follow the pop after %0d cycles", LATENCY);

  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      age != RESET_AGE_W'(LATENCY) |-> !result_valid)
  else $error("result before any triangle could arrive");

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

bind bhr_tri bhr_tri_chk #(
    .LATENCY    (LATENCY),
    .QUEUE_DEPTH(TESTER_QUEUE_DEPTH)
) u_tri_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .queue_ready  (queue_ready),
    .queue_count  (queue_count),
    .queue_free   (queue_free),
    .pop          (pop),
    .hold         (hold),
    .credit       (tri_in.credit),
    .perf_tri_test(evt.perf_tri_test),
    .world_we     (world_we),
    .world_waddr  (world_waddr),
    .inst_we      (inst_we),
    .inst_waddr   (inst_waddr),
    .world_re     (world_re),
    .inst_re      (inst_re),
    .raddr        (queue_data.slot),
    .result_valid (result.valid),
    .result_data  (result.data)
);
`endif
