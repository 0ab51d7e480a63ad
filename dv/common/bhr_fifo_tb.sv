// FIFO testbench
module bhr_fifo_tb;

  typedef struct packed {
    logic [3:0]  kind;
    logic [15:0] tag;
    logic [43:0] payload;
  } item_t;

  localparam int NUM_BENCHES = 8;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk;
  int cycles;
  logic [NUM_BENCHES-1:0] done;
  int errors[NUM_BENCHES];

  bhr_bench_runner #(
      .NUM_BENCHES    (NUM_BENCHES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .NAME           ("bhr_fifo_tb")
  ) u_runner (
      .clk   (clk),
      .cycles(cycles),
      .done  (done),
      .errors(errors)
  );

  bhr_fifo_bench #(
      .T(item_t),
      .DEPTH(4),
      .NAME("fifo depth 4")
  ) u_depth4 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[0]),
      .errors(errors[0])
  );

  bhr_fifo_bench #(
      .T(logic [7:0]),
      .DEPTH(1),
      .NAME("fifo depth 1")
  ) u_depth1 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[1]),
      .errors(errors[1])
  );

  bhr_fifo_bench #(
      .T(logic [31:0]),
      .DEPTH(3),
      .NAME("fifo depth 3")
  ) u_depth3 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[2]),
      .errors(errors[2])
  );

  bhr_fifo_bench #(
      .T(logic [9:0]),
      .DEPTH(16),
      .NAME("fifo depth 16")
  ) u_depth16 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[3]),
      .errors(errors[3])
  );

  // Sizes over 4,096 bits, which keep their entries in a RAM

  bhr_fifo_bench #(
      .T(logic [299:0]),
      .DEPTH(16),
      .NAME("ram fifo depth 16")
  ) u_ram_depth16 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[4]),
      .errors(errors[4])
  );

  bhr_fifo_bench #(
      .T(logic [1100:0]),
      .DEPTH(4),
      .NAME("ram fifo depth 4")
  ) u_ram_depth4 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[5]),
      .errors(errors[5])
  );

  bhr_fifo_bench #(
      .T(logic [400:0]),
      .DEPTH(13),
      .NAME("ram fifo depth 13")
  ) u_ram_depth13 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[6]),
      .errors(errors[6])
  );

  bhr_fifo_bench #(
      .T(logic [69:0]),
      .DEPTH(130),
      .NAME("ram fifo depth 130")
  ) u_ram_depth130 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[7]),
      .errors(errors[7])
  );

endmodule
