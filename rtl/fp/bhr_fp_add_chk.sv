// FP32 adder checker
`ifndef SYNTHESIS
module bhr_fp_add_chk
  import bhr_pkg::*;
(
    input logic        clk,
    input round_mode_e rm
);

  // Hold the rounding mode, which no stage of the adder copies
  a_rm_known :
  assert property (@(posedge clk) !$isunknown(rm))
  else $error("rounding mode %b unknown", rm);

  a_rm_fixed :
  assert property (@(posedge clk) !$isunknown(rm) |=> $stable(rm))
  else $error("rounding mode changed to %b", rm);

endmodule

bind bhr_fp_add bhr_fp_add_chk u_add_chk (
    .clk(clk),
    .rm (rm)
);
`endif
