// One-read one-write RAM testbench
module bhr_ram_1r1w_tb;

  localparam int NUM_BENCHES = 6;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk;
  int cycles;
  logic [NUM_BENCHES-1:0] done;
  int errors[NUM_BENCHES];

  bhr_bench_runner #(
      .NUM_BENCHES    (NUM_BENCHES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .NAME           ("bhr_ram_1r1w_tb")
  ) u_runner (
      .clk   (clk),
      .cycles(cycles),
      .done  (done),
      .errors(errors)
  );

  // Flop arrays, then arrays that map to macros, with the tiling worked out by hand from the
  // macros' LEF sizes: a stack, a fill buffer, a free list and a ray store
  localparam int WIDTH[NUM_BENCHES] = '{16, 40, 512, 512, 9, 200};
  localparam int DEPTH[NUM_BENCHES] = '{12, 64, 256, 32, 512, 256};
  localparam int MACRO[NUM_BENCHES] = '{-1, -1, 0, 2, 0, 0};
  localparam int COLUMNS[NUM_BENCHES] = '{0, 0, 8, 12, 1, 4};
  localparam int ROWS[NUM_BENCHES] = '{0, 0, 2, 1, 4, 2};

  for (genvar i = 0; i < NUM_BENCHES; i++) begin : g_bench
    bhr_ram_1r1w_bench #(
        .WIDTH  (WIDTH[i]),
        .DEPTH  (DEPTH[i]),
        .MACRO  (MACRO[i]),
        .COLUMNS(COLUMNS[i]),
        .ROWS   (ROWS[i])
    ) u_bench (
        .clk   (clk),
        .cycles(cycles),
        .done  (done[i]),
        .errors(errors[i])
    );
  end

endmodule
