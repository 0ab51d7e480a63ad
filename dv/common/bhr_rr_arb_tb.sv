// Round-robin arbiter testbench
module bhr_rr_arb_tb;

  localparam int NUM_BENCHES = 4;
  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk;
  int cycles;
  logic [NUM_BENCHES-1:0] done;
  int errors[NUM_BENCHES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20_000;
    end
  end

  bhr_rr_arb_bench #(
      .N(1)
  ) u_n1 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[0]),
      .errors(errors[0])
  );

  bhr_rr_arb_bench #(
      .N(4)
  ) u_n4 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[1]),
      .errors(errors[1])
  );

  bhr_rr_arb_bench #(
      .N(5)
  ) u_n5 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[2]),
      .errors(errors[2])
  );

  bhr_rr_arb_bench #(
      .N(32)
  ) u_n32 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[3]),
      .errors(errors[3])
  );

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
      $display("PASS bhr_rr_arb_tb");
    end else begin
      $display("FAIL bhr_rr_arb_tb: %0d errors, done %b", total, done);
    end
    $finish;
  end

endmodule
