// Testbench cycle count, failures and verdict
module bhr_bench_log #(
    parameter string NAME = "bench"
) (
    input  logic clk,
    output int   cycles
);

  int errors;

  initial begin
    cycles = 0;
    errors = 0;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
  end

  function automatic void fail(string message);
    errors++;
    $error("%s: cycle %0d: %s", NAME, cycles, message);
  endfunction

  // Print a coverage count, which fails the test when nothing was counted
  function automatic void require(int count, string what);
    if (count == 0) begin
      fail($sformatf("no %s happened", what));
    end else begin
      $display("%s:   %s: %0d", NAME, what, count);
    end
  endfunction

  task automatic run_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic void verdict();
    if (errors == 0) begin
      $display("%s: PASS, %0d cycles", NAME, cycles);
    end else begin
      $display("%s: FAIL, %0d errors", NAME, errors);
    end
  endfunction

endmodule
