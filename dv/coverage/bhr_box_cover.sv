// Box tester cover points
module bhr_box_cover
  import bhr_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     result_valid,
    input box_res_t result
);

  // Two hit children at one entry distance, which the sort keeps in child order
  logic tie;

  always_comb begin
    tie = 1'b0;
    for (int c = 0; c < CHILDREN - 1; c++) begin
      if (3'(c + 1) < result.num_hit && result.entry[c] == result.entry[c+1]) tie = 1'b1;
    end
  end

  box_four_hits :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && result.num_hit == 3'd4);

  box_tie :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && tie);

endmodule

bind bhr_box bhr_box_cover u_box_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .result_valid(result.valid),
    .result      (result.data)
);
