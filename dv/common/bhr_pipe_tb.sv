// Delay line testbench
module bhr_pipe_tb;

  typedef struct packed {
    logic [7:0]  slot;
    logic [31:0] value;
    logic [2:0]  kind;
  } beat_t;

  localparam int NUM_BENCHES = 4;
  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk;
  int cycles;
  logic [NUM_BENCHES-1:0] done;
  int errors[NUM_BENCHES];

  bhr_bench_runner #(
      .NUM_BENCHES    (NUM_BENCHES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .NAME           ("bhr_pipe_tb")
  ) u_runner (
      .clk   (clk),
      .cycles(cycles),
      .done  (done),
      .errors(errors)
  );

  bhr_pipe_bench #(
      .T(beat_t),
      .STAGES(0)
  ) u_stages0 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[0]),
      .errors(errors[0])
  );

  bhr_pipe_bench #(
      .T(logic [0:0]),
      .STAGES(1)
  ) u_stages1 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[1]),
      .errors(errors[1])
  );

  bhr_pipe_bench #(
      .T(beat_t),
      .STAGES(3)
  ) u_stages3 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[2]),
      .errors(errors[2])
  );

  bhr_pipe_bench #(
      .T(logic [69:0]),
      .STAGES(14)
  ) u_stages14 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[3]),
      .errors(errors[3])
  );

endmodule
