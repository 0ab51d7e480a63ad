// RAM wrapper testbench
module bhr_ram_tb #(
    parameter int PORTS = 1
);

  localparam int NUM_BENCHES = 6;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk;
  int cycles;
  logic [NUM_BENCHES-1:0] done;
  int errors[NUM_BENCHES];

  bhr_bench_runner #(
      .NUM_BENCHES    (NUM_BENCHES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .NAME           (PORTS == 1 ? "bhr_ram_1p_tb" : "bhr_ram_1r1w_tb")
  ) u_runner (
      .clk   (clk),
      .cycles(cycles),
      .done  (done),
      .errors(errors)
  );

  // Flop arrays, then arrays that map to macros, with the tiling worked out by hand from the
  // macros' LEF sizes. The single-port shapes are a store bank, a line bank, a tag bank and a
  // shape of five rows, and the one-read one-write shapes a stack, a fill buffer, a free list and
  // a ray store.
  localparam int WIDTH[NUM_BENCHES] = (PORTS == 1) ?
  '{32, 20, 384, 512, 108, 40}
  : '{16, 40, 512, 512, 9, 200};
  localparam int DEPTH[NUM_BENCHES] = (PORTS == 1) ?
  '{16, 100, 512, 256, 64, 300}
  : '{12, 64, 256, 32, 512, 256};
  localparam int MACRO[NUM_BENCHES] = (PORTS == 1) ?
  '{-1, -1, 2, 0, 10, 14}
  : '{-1, -1, 0, 2, 0, 0};
  localparam int COLUMNS[NUM_BENCHES] = (PORTS == 1) ? '{0, 0, 3, 2, 4, 2} : '{0, 0, 8, 12, 1, 4};
  localparam int ROWS[NUM_BENCHES] = (PORTS == 1) ? '{0, 0, 2, 1, 1, 5} : '{0, 0, 2, 1, 4, 2};

  for (genvar i = 0; i < NUM_BENCHES; i++) begin : g_bench
    if (PORTS == 1) begin : g_1p
      bhr_ram_1p_bench #(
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
    end else begin : g_1r1w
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
  end

endmodule
