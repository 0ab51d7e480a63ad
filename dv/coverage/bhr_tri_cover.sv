// Triangle tester cover points
module bhr_tri_cover
  import bhr_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      line_valid,
    input tri_pick_t pick,
    input logic      forced_miss,
    input logic      scale_valid,
    input logic      scale_quant,
    input logic      scale_overflow,
    input logic      scale_denormal,
    input logic     face_valid,
    input logic     edge_miss,
    input fp32_t    det,
    input logic     front,
    input logic     cull_back,
    input logic     result_valid,
    input tri_res_t result
);

  // Quantized and FP32 records back to back, both ways
  tri_quant_after_fp32 :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_valid && !pick.quant ##1 line_valid && pick.quant);

  tri_fp32_after_quant :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_valid && pick.quant ##1 line_valid && !pick.quant);

  // Every triangle of a quantized line
  tri_quant_index0 :
  cover property (@(posedge clk) disable iff (!rst_n) line_valid && pick.quant && pick.index == 2'd0);

  tri_quant_index1 :
  cover property (@(posedge clk) disable iff (!rst_n) line_valid && pick.quant && pick.index == 2'd1);

  tri_quant_index2 :
  cover property (@(posedge clk) disable iff (!rst_n) line_valid && pick.quant && pick.index == 2'd2);

  tri_quant_index3 :
  cover property (@(posedge clk) disable iff (!rst_n) line_valid && pick.quant && pick.index == 2'd3);

  // A triangle naming vertex 6 or 7, and products out of the normal range
  tri_quant_forced_miss :
  cover property (@(posedge clk) disable iff (!rst_n) line_valid && pick.quant && forced_miss);

  tri_quant_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) scale_valid && scale_quant && scale_overflow);

  tri_quant_denormal :
  cover property (@(posedge clk) disable iff (!rst_n) scale_valid && scale_quant && scale_denormal);

  // A triangle that the edge test hits and the cull flags reject by its facing
  logic facing_hit;

  assign facing_hit = face_valid && !edge_miss && !fp_is_zero(det);

  tri_cull_back :
  cover property (@(posedge clk) disable iff (!rst_n) facing_hit && !front && cull_back);

  tri_back_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_valid && result.hit && !result.front_face);

endmodule

bind bhr_tri bhr_tri_cover u_tri_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .line_valid    (tri_in.valid),
    .pick          (tri_in.data.pick),
    .forced_miss   (u_decode.forced_miss),
    .scale_valid   (u_decode.pick_valid),
    .scale_quant   (u_decode.pick_quant),
    .scale_overflow(|u_decode.scale_overflow),
    .scale_denormal(|u_decode.scale_denormal),
    .face_valid  (face_valid),
    .edge_miss   (face_fwd.det.mixed),
    .det         (det),
    .front       (front),
    .cull_back   (face_meta.cull_back),
    .result_valid(result.valid),
    .result      (result.data)
);
