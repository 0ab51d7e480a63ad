// Bench clock, watchdog and verdict
module bhr_bench_runner #(
    parameter int    NUM_BENCHES     = 1,
    parameter int    WATCHDOG_CYCLES = 100_000,
    parameter string NAME            = "bench"
) (
    output logic                   clk,
    output int                     cycles,
    input  logic [NUM_BENCHES-1:0] done,
    input  int                     errors[NUM_BENCHES]
);

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20_000;
    end
  end

  // Wait for every bench, or stop at the watchdog
  initial begin
    int total;
    fork
      wait (&done);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $error("watchdog expired after %0d cycles", WATCHDOG_CYCLES);
      end
    join_any
    total = 0;
    foreach (errors[bench]) total += errors[bench];
    if (&done && total == 0) begin
      $display("PASS %s", NAME);
    end else begin
      $display("FAIL %s: %0d errors, done %b", NAME, total, done);
    end
    $finish;
  end

endmodule
