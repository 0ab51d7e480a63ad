// Testbench clock
interface bhr_tb_clock_if;
  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

endinterface
