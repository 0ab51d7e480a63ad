// Skid buffer proof properties in simulation
`ifndef SYNTHESIS
module bhr_skid_sva #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  localparam int DEPTH = 2;

  logic [      1:0] held;
  logic [WIDTH-1:0] head;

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
  else $error("skid output %h, expected %h", out_data, head);

  // Occupancy and handshake
  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != '0))
  else $error("skid out_valid %b with %0d held", out_valid, held);

  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (held != 2'(DEPTH)))
  else $error("skid in_ready %b with %0d held", in_ready, held);

endmodule

bind bhr_skid bhr_skid_sva #(
    .WIDTH($bits(T))
) u_skid_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
`endif
