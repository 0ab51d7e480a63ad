// FIFO proof harness
module bhr_fifo_formal #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 4,
    parameter  bit RAM     = 1'b0,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] free;
  logic [COUNT_W-1:0] held;
  logic [  WIDTH-1:0] head;

  // Proofs start from the declared value, which Yosys honours
  // verilator lint_off PROCASSINIT
  logic               started = 1'b0;
  // verilator lint_on PROCASSINIT

  // The RAM-backed variant, which the FIFO takes above 4,096 bits, is proved on its own at small sizes
  if (RAM) begin : g_ram
    bhr_fifo_ram #(
        .T    (logic [WIDTH-1:0]),
        .DEPTH(DEPTH)
    ) u_dut (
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
  end else begin : g_flops
    bhr_fifo #(
        .T    (logic [WIDTH-1:0]),
        .DEPTH(DEPTH)
    ) u_dut (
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
  end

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
  a_count :
  assert property (@(posedge clk) !rst_n || count == held);

  a_free :
  assert property (@(posedge clk) !rst_n || free == COUNT_W'(DEPTH) - held);

  a_out_valid :
  assert property (@(posedge clk) !rst_n || out_valid == (held != '0));

  a_in_ready :
  assert property (@(posedge clk) !rst_n || in_ready == (held != COUNT_W'(DEPTH) || out_ready));

  // Reach a full FIFO that takes and gives in one cycle
  c_full_pass :
  cover property (@(posedge clk) rst_n && held == COUNT_W'(DEPTH) && in_valid && out_ready);

endmodule
