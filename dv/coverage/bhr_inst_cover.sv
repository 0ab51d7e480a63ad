// Instance transformer cover points
module bhr_inst_cover
  import bhr_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      result_valid,
    input inst_res_t result
);

  inst_enter :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && result.enter);

  inst_mask_miss :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && !result.enter);

endmodule

bind bhr_inst bhr_inst_cover u_inst_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .result_valid(result.valid),
    .result      (result.data)
);
