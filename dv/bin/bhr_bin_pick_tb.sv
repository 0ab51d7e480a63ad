// Release picker testbench
module bhr_bin_pick_tb;

  localparam int NUM_BENCHES = 9;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk;
  int cycles;
  logic [NUM_BENCHES-1:0] done;
  int errors[NUM_BENCHES];

  bhr_bench_runner #(
      .NUM_BENCHES    (NUM_BENCHES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .NAME           ("bhr_bin_pick_tb")
  ) u_runner (
      .clk   (clk),
      .cycles(cycles),
      .done  (done),
      .errors(errors)
  );

  // Sizes under test: small ones, the proved 256/3/8, and the full and sort-only builds
  localparam int WIDTH[NUM_BENCHES] = '{4, 8, 8, 16, 24, 64, 256, 896, 2048};
  localparam int PICKS[NUM_BENCHES] = '{3, 2, 1, 3, 3, 2, 3, 2, 3};
  localparam int SEGMENTS[NUM_BENCHES] = '{4, 1, 2, 4, 3, 8, 8, 7, 8};

  for (genvar i = 0; i < NUM_BENCHES; i++) begin : g_bench
    bhr_bin_pick_bench #(
        .WIDTH   (WIDTH[i]),
        .PICKS   (PICKS[i]),
        .SEGMENTS(SEGMENTS[i])
    ) u_bench (
        .clk   (clk),
        .cycles(cycles),
        .done  (done[i]),
        .errors(errors[i])
    );
  end

endmodule
