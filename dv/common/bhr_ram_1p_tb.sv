// Single-port RAM testbench
module bhr_ram_1p_tb;

  localparam int NUM_BENCHES = 6;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk;
  int cycles;
  logic [NUM_BENCHES-1:0] done;
  int errors[NUM_BENCHES];

  bhr_bench_runner #(
      .NUM_BENCHES    (NUM_BENCHES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .NAME           ("bhr_ram_1p_tb")
  ) u_runner (
      .clk   (clk),
      .cycles(cycles),
      .done  (done),
      .errors(errors)
  );

  // Flop arrays
  bhr_ram_1p_bench #(
      .WIDTH(32),
      .DEPTH(16)
  ) u_flops (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[0]),
      .errors(errors[0])
  );

  bhr_ram_1p_bench #(
      .WIDTH(20),
      .DEPTH(100)
  ) u_odd_flops (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[1]),
      .errors(errors[1])
  );

  // Arrays that map to macros, with the tiling worked out by hand from the macros' LEF sizes
  bhr_ram_1p_bench #(
      .WIDTH(384),
      .DEPTH(512),
      .MACRO(2),
      .COLUMNS(3),
      .ROWS(2)
  ) u_store_bank (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[2]),
      .errors(errors[2])
  );

  bhr_ram_1p_bench #(
      .WIDTH(512),
      .DEPTH(256),
      .MACRO(0),
      .COLUMNS(2),
      .ROWS(1)
  ) u_line_bank (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[3]),
      .errors(errors[3])
  );

  bhr_ram_1p_bench #(
      .WIDTH(108),
      .DEPTH(64),
      .MACRO(10),
      .COLUMNS(4),
      .ROWS(1)
  ) u_tag_bank (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[4]),
      .errors(errors[4])
  );

  bhr_ram_1p_bench #(
      .WIDTH(40),
      .DEPTH(300),
      .MACRO(14),
      .COLUMNS(2),
      .ROWS(5)
  ) u_odd_rows (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[5]),
      .errors(errors[5])
  );

endmodule
