// Closest hit update checker
`ifndef SYNTHESIS
module bhr_hit_update_chk
  import bhr_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               init_valid,
    input logic  [SLOT_W-1:0] init_slot,
    input logic               tri_valid,
    input logic               tri_hit,
    input logic  [SLOT_W-1:0] tri_slot,
    input fp32_t              tri_t,
    input logic               verdict_valid,
    input logic               abort_valid,
    input logic               abort_ready,
    input logic               s0_valid,
    input logic  [SLOT_W-1:0] s0_slot,
    input fp32_t              s0_closest,
    input logic               s1_valid,
    input logic  [SLOT_W-1:0] s1_slot,
    input logic               s1_update,
    input fp32_t              s1_new_t,
    input fp32_t              s1_closest
);

  // One event a cycle, and never two in a row for one slot, which the read-modify-write relies on
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(tri_valid && verdict_valid))
  else $error("verdict let in beside a triangle result");

  a_no_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) s0_valid && s1_valid |-> s0_slot != s1_slot)
  else $error("slot %0d has two steps in consecutive cycles", s0_slot);

  a_admit_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid |-> !(s0_valid && init_slot == s0_slot) && !(s1_valid && init_slot == s1_slot))
  else $error("slot %0d admitted during its own update", init_slot);

  // Triangle hits lie within the interval the tester was given
  a_tri_within :
  assert property (@(posedge clk) disable iff (!rst_n) tri_valid && tri_hit |-> !fp_is_nan(
      tri_t
  ) && fp_le(
      tri_t, s0_closest
  ))
  else $error("triangle hit of slot %0d beyond its closest t", tri_slot);

  // The closest t only falls
  a_closest_falls :
  assert property (@(posedge clk) disable iff (!rst_n) s1_update |-> fp_le(s1_new_t, s1_closest))
  else $error("slot %0d closest t would rise", s1_slot);

  a_abort_slot :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> abort_ready)
  else $error("abort ended a ray in a cycle with a leaf step");

endmodule

bind bhr_hit_update bhr_hit_update_chk u_hit_update_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_valid   (init_valid),
    .init_slot    (init_data.slot),
    .tri_valid    (tri_valid),
    .tri_hit      (tri_data.hit),
    .tri_slot     (tri_data.slot),
    .tri_t        (tri_data.t),
    .verdict_valid(verdict_valid),
    .abort_valid  (abort_valid),
    .abort_ready  (abort_ready),
    .s0_valid     (s0_valid),
    .s0_slot      (s0_slot),
    .s0_closest   (s0_closest),
    .s1_valid     (s1_valid),
    .s1_slot      (s1_slot),
    .s1_update    (s1_update),
    .s1_new_t     (s1_entry.t),
    .s1_closest   (closest_t_q[s1_slot])
);
`endif
