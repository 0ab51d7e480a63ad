// FIFO checker
`ifndef SYNTHESIS
module bhr_fifo_chk #(
    parameter  int WIDTH   = 1,
    parameter  int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic [COUNT_W-1:0] free
);

  logic               push;
  logic               pop;
  logic               stalled;
  logic [COUNT_W-1:0] next_count;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign stalled = out_valid && !out_ready;
  assign next_count = count + COUNT_W'(push) - COUNT_W'(pop);

  // Occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("count %0d above depth %0d", count, DEPTH);

  a_free :
  assert property (@(posedge clk) disable iff (!rst_n) free == COUNT_W'(DEPTH) - count)
  else $error("free %0d does not match count %0d", free, count);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> count == $past(next_count))
  else $error("count moved by other than push minus pop");

  // Overflow and underflow
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && count == COUNT_W'(DEPTH) |-> pop)
  else $error("push into a full FIFO without a pop");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != '0)
  else $error("output valid while empty");

  a_valid_when_filled :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> out_valid)
  else $error("entries held but output not valid");

  // Output handshake
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && stalled |=> !rst_n || out_valid)
  else $error("output valid dropped while stalled");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && stalled |=> !rst_n || $stable(out_data))
  else $error("output data changed while stalled");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid, count}))
  else $error("unknown control output");

endmodule

bind bhr_fifo bhr_fifo_chk #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .free     (free)
);
`endif
