// Triangle decode equivalence miter
module bhr_tri_decode_miter
  import bhr_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    in_valid,
    input tri_in_t in_data
);

  // Cycles unrolled by the proof. The outputs are five registers from the inputs (pick, scale and the
  // adders' three stages, with the metadata pipe beside them), so the valid bit, and the data while
  // it is set, depend only on the inputs of the last six cycles, whatever state the two designs start
  // from.
  localparam int PROOF_WINDOW = 8;

  logic                     gold_valid;
  logic        [SLOT_W-1:0] gold_slot;
  logic                     gold_level;
  logic                     gold_opaque;
  logic        [      31:0] gold_prim_id;
  vec3_t       [       2:0] gold_vertex;
  logic                     gate_valid;
  logic        [SLOT_W-1:0] gate_slot;
  logic                     gate_level;
  logic                     gate_opaque;
  logic        [      31:0] gate_prim_id;
  vec3_t       [       2:0] gate_vertex;
  logic                     reset_n;

  bhr_tri_decode_gold u_gold (
      .clk        (clk),
      .rst_n      (reset_n),
      .in_valid   (in_valid),
      .in_data    (in_data),
      .out_valid  (gold_valid),
      .out_slot   (gold_slot),
      .out_level  (gold_level),
      .out_opaque (gold_opaque),
      .out_prim_id(gold_prim_id),
      .out_vertex (gold_vertex)
  );

  bhr_tri_decode_gate u_gate (
      .clk        (clk),
      .rst_n      (reset_n),
      .in_valid   (in_valid),
      .in_data    (in_data),
      .out_valid  (gate_valid),
      .out_slot   (gate_slot),
      .out_level  (gate_level),
      .out_opaque (gate_opaque),
      .out_prim_id(gate_prim_id),
      .out_vertex (gate_vertex)
  );

  // Reset both in the first cycle, then as the input asks
  // verilator lint_off PROCASSINIT
  logic started = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) started <= 1'b1;
  assign reset_n = rst_n && started;

  // Compare every output, the data where the valid bit is set
  a_out :
  assert property (@(posedge clk) !reset_n || (gold_valid == gate_valid && (!gold_valid ||
                   (gold_slot == gate_slot && gold_level == gate_level && gold_opaque == gate_opaque &&
                    gold_prim_id == gate_prim_id && gold_vertex == gate_vertex))));

endmodule
