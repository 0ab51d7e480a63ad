// Age matrix testbench
module bhr_age_matrix_tb;

  localparam int NUM_BENCHES = 4;
  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk;
  int cycles;
  logic [NUM_BENCHES-1:0] done;
  int errors[NUM_BENCHES];

  bhr_bench_runner #(
      .NUM_BENCHES    (NUM_BENCHES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .NAME           ("bhr_age_matrix_tb")
  ) u_runner (
      .clk   (clk),
      .cycles(cycles),
      .done  (done),
      .errors(errors)
  );

  bhr_age_matrix_bench #(
      .N(1)
  ) u_n1 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[0]),
      .errors(errors[0])
  );

  bhr_age_matrix_bench #(
      .N(5)
  ) u_n5 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[1]),
      .errors(errors[1])
  );

  bhr_age_matrix_bench #(
      .N(16)
  ) u_n16 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[2]),
      .errors(errors[2])
  );

  bhr_age_matrix_bench #(
      .N(64)
  ) u_n64 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[3]),
      .errors(errors[3])
  );

endmodule
