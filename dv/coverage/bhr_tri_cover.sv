// Triangle tester cover points
module bhr_tri_cover
  import bhr_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     face_valid,
    input logic     edge_miss,
    input fp32_t    det,
    input logic     front,
    input logic     cull_back,
    input logic     result_valid,
    input tri_res_t result
);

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
    .clk         (clk),
    .rst_n       (rst_n),
    .face_valid  (face_valid),
    .edge_miss   (face_fwd.det.mixed),
    .det         (det),
    .front       (front),
    .cull_back   (face_meta.cull_back),
    .result_valid(result.valid),
    .result      (result.data)
);
