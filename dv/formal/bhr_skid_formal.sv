// Skid buffer proof harness
module bhr_skid_formal #(
    parameter int WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  localparam int DEPTH = 2;

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic [      1:0] held;
  logic [WIDTH-1:0] head;

  // Proofs start from the declared value, which Yosys honours
  // verilator lint_off PROCASSINIT
  logic             started = 1'b0;
  // verilator lint_on PROCASSINIT

  bhr_skid #(
      .T(logic [WIDTH-1:0])
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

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

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Order, with nothing lost or duplicated
  a_order :
  assert property (@(posedge clk) !rst_n || !out_valid || out_data == head);

  // Occupancy and handshake
  a_out_valid :
  assert property (@(posedge clk) !rst_n || out_valid == (held != '0));

  a_in_ready :
  assert property (@(posedge clk) !rst_n || in_ready == (held != 2'(DEPTH)));

  // Reach a full buffer that drains and refills
  c_full_drain :
  cover property (@(posedge clk) rst_n && held == 2'(DEPTH) && out_ready);

endmodule
