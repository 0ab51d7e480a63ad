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

  // Sizes under test
  localparam int N[NUM_BENCHES] = '{1, 5, 16, 64};

  for (genvar i = 0; i < NUM_BENCHES; i++) begin : g_bench
    bhr_age_matrix_bench #(
        .N(N[i])
    ) u_bench (
        .clk   (clk),
        .cycles(cycles),
        .done  (done[i]),
        .errors(errors[i])
    );
  end

endmodule
