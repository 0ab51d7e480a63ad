// Tester queue and ray RAM checker
`ifndef SYNTHESIS
module bhr_tester_chk
  import bhr_pkg::*;
#(
    parameter int LATENCY = 1,
    parameter int QUEUE_DEPTH = 16,
    parameter string ITEM = "item",
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input logic                     queue_ready,
    input logic [QUEUE_COUNT_W-1:0] queue_count,
    input logic [QUEUE_COUNT_W-1:0] queue_free,
    input logic                     pop,
    input logic                     hold,
    input logic                     credit,
    input logic                     perf_event,
    input logic                     world_we,
    input logic [       SLOT_W-1:0] world_waddr,
    input logic                     inst_we,
    input logic [       SLOT_W-1:0] inst_waddr,
    input logic                     world_re,
    input logic                     inst_re,
    input logic [       SLOT_W-1:0] raddr,
    input logic                     result_valid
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
  else $error("%s sent to a full queue", ITEM);

  a_free_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_free == QUEUE_COUNT_W'(QUEUE_DEPTH) - queue_count)
  else $error("queue free space %0d does not match its count", queue_free);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding <= (QUEUE_COUNT_W + 1)'(QUEUE_DEPTH))
  else $error("%0d %ss outstanding against %0d credits", outstanding, ITEM, QUEUE_DEPTH);

  a_credit_per_pop :
  assert property (@(posedge clk) disable iff (!rst_n) credit == pop && perf_event == pop)
  else $error("credit or %s event without a pop", ITEM);

  a_pop_when_filled :
  assert property (@(posedge clk) disable iff (!rst_n) pop == (queue_count != '0 && !hold))
  else $error("queue held an entry without a pop or popped in a held cycle");

  // Ray RAMs: a slot is never read in the cycle it is written
  a_world_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(world_re && world_we && raddr == world_waddr))
  else $error("world ray of slot %0d read while written", raddr);

  a_inst_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(inst_re && inst_we && raddr == inst_waddr))
  else $error("instance ray of slot %0d read while written", raddr);

  // Results: one per entry, a fixed latency after its pop
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      age == RESET_AGE_W'(LATENCY) |-> result_valid == history[LATENCY-1])
  else $error("result valid does not follow the pop after %0d cycles", LATENCY);

  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      age != RESET_AGE_W'(LATENCY) |-> !result_valid)
  else $error("result before any %s could arrive", ITEM);

endmodule
`endif
