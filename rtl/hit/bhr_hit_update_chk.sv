// Closest hit update checker
`ifndef SYNTHESIS
module bhr_hit_update_chk
  import bhr_pkg::*;
  import bhr_hit_pkg::*;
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
    input logic  [SLOT_W-1:0] abort_slot,
    input logic               park_leaf,
    input logic  [NUM_SLOTS-1:0] parked,
    input logic               s0_valid,
    input logic  [SLOT_W-1:0] s0_slot,
    input fp32_t              tri_closest,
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
      tri_t, tri_closest
  ))
  else $error("triangle hit of slot %0d beyond its closest t", tri_slot);

  // The closest t only falls
  a_closest_falls :
  assert property (@(posedge clk) disable iff (!rst_n) s1_update |-> fp_le(s1_new_t, s1_closest))
  else $error("slot %0d closest t would rise", s1_slot);

  // A slot has one event parked at most, and a parked event leaves within one round of the picker
  a_park_abort_once :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> !parked[abort_slot])
  else $error("abort of slot %0d, which has an event parked", abort_slot);

  a_park_leaf_once :
  assert property (@(posedge clk) disable iff (!rst_n) park_leaf |-> !parked[s1_slot])
  else $error("leaf step of slot %0d parked twice", s1_slot);

  a_park_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_valid && park_leaf |-> abort_slot != s1_slot)
  else $error("abort and leaf step of slot %0d parked in one cycle", abort_slot);

  int unsigned parked_age[NUM_SLOTS];

  always @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!rst_n || !parked[slot]) begin
        parked_age[slot] <= 0;
      end else begin
        parked_age[slot] <= parked_age[slot] + 1;
        if (parked_age[slot] >= PARK_BOUND) begin
          $error("slot %0d parked for %0d cycles, bound %0d", slot, parked_age[slot] + 1, PARK_BOUND);
        end
      end
    end
  end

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
    .abort_slot   (abort_slot),
    .park_leaf    (park_leaf),
    .parked       (parked_q),
    .s0_valid     (s0_valid),
    .s0_slot      (s0_slot),
    .tri_closest  (tri_closest),
    .s1_valid     (s1_valid),
    .s1_slot      (s1_slot),
    .s1_update    (s1_update),
    .s1_new_t     (s1_entry.t),
    .s1_closest   (closest_t_q[s1_slot])
);
`endif
