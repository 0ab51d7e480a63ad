// FIFO proof properties in simulation
`ifndef SYNTHESIS
module bhr_fifo_sva #(
    parameter  int WIDTH   = 1,
    parameter  int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic [COUNT_W-1:0] free
);

  logic [COUNT_W-1:0] held;
  logic [  WIDTH-1:0] head;

  bhr_ref_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ref (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (in_valid && in_ready),
      .push_data(in_data),
      .pop      (out_valid && out_ready),
      .held     (held),
      .head     (head)
  );

  // Order, with nothing lost or duplicated
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == head)
  else $error("FIFO output %h, expected %h", out_data, head);

  // Occupancy and handshake
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == held)
  else $error("FIFO count %0d, expected %0d", count, held);

  a_free :
  assert property (@(posedge clk) disable iff (!rst_n) free == COUNT_W'(DEPTH) - held)
  else $error("FIFO free %0d with %0d held", free, held);

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != '0))
  else $error("FIFO out_valid %b with %0d held", out_valid, held);

  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_ready == (held != COUNT_W'(DEPTH) || out_ready))
  else $error("FIFO in_ready %b with %0d held", in_ready, held);

endmodule

bind bhr_fifo bhr_fifo_sva #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH)
) u_fifo_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .free     (free)
);
`endif
