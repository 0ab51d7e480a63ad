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

  // Flop arrays
  bhr_ram_1r1w_bench #(
      .WIDTH(16),
      .DEPTH(12)
  ) u_flops (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[0]),
      .errors(errors[0])
  );

  bhr_ram_1r1w_bench #(
      .WIDTH(40),
      .DEPTH(64)
  ) u_wide_flops (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[1]),
      .errors(errors[1])
  );

  // Arrays that map to macros, with the tiling worked out by hand from the macros' LEF sizes
  bhr_ram_1r1w_bench #(
      .WIDTH(512),
      .DEPTH(256),
      .MACRO(0),
      .COLUMNS(8),
      .ROWS(2)
  ) u_stack (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[2]),
      .errors(errors[2])
  );

  bhr_ram_1r1w_bench #(
      .WIDTH(512),
      .DEPTH(32),
      .MACRO(2),
      .COLUMNS(12),
      .ROWS(1)
  ) u_fill (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[3]),
      .errors(errors[3])
  );

  bhr_ram_1r1w_bench #(
      .WIDTH(9),
      .DEPTH(512),
      .MACRO(0),
      .COLUMNS(1),
      .ROWS(4)
  ) u_free_list (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[4]),
      .errors(errors[4])
  );

  bhr_ram_1r1w_bench #(
      .WIDTH(200),
      .DEPTH(256),
      .MACRO(0),
      .COLUMNS(4),
      .ROWS(2)
  ) u_ray (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[5]),
      .errors(errors[5])
  );

endmodule
