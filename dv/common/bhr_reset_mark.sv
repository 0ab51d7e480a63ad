// End of the first reset
module bhr_reset_mark #(
    parameter string NAME = "bench"
) (
    input logic clk,
    input logic rst_n
);

  bit in_reset = 1'b0;
  bit marked = 1'b0;

  // Print the mark at the first edge after reset that the design sees with rst_n high. The test
  // runner counts unique and priority violations from this line on.
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      in_reset <= 1'b1;
    end else if (in_reset && !marked && rst_n === 1'b1) begin
      marked <= 1'b1;
      $display("%s: first reset ended at time %0t", NAME, $time);
    end
  end

endmodule
