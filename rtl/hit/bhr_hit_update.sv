// Closest hit update
module bhr_hit_update
  import bhr_pkg::*;
  import bhr_hit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot admission
    input logic       init_valid,
    input slot_init_t init_data,

    // Triangle results
    input logic     tri_valid,
    input tri_res_t tri_data,

    // Verdicts in their first stage, with their candidate read one cycle later
    input logic                       verdict_valid,
    input logic          [SLOT_W-1:0] verdict_slot,
    input verdict_kind_e              verdict_kind,
    input fp32_t                      verdict_distance,
    input logic                       verdict_proc,
    input hit_entry_t                 cand_tri,
    input proc_entry_t                cand_proc,
    input fp32_t                      cand_tmin,

    // Triangle candidates to queue
    output logic              queue_valid,
    output logic [SLOT_W-1:0] queue_slot,

    // Rays ended by an abort
    input  logic              abort_valid,
    input  logic [SLOT_W-1:0] abort_slot,

    // Hit RAM reads of the result path
    input  logic                    result_read,
    input  logic       [SLOT_W-1:0] result_slot,
    output hit_entry_t              result_entry,

    // Leaf steps done
    output logic       leaf_valid,
    output leaf_done_t leaf_data,

    output logic  [NUM_SLOTS-1:0] has_hit,
    output fp32_t                 closest_t[NUM_SLOTS]
);

  localparam int ENTRY_W = $bits(hit_entry_t);
  localparam int TIE_W = $bits(proc_entry_t);

  // Per-slot state
  fp32_t                         closest_t_q     [NUM_SLOTS];
  logic          [NUM_SLOTS-1:0] has_hit_q;
  logic          [NUM_SLOTS-1:0] term_first_q;
  logic          [NUM_SLOTS-1:0] cand_closer_q;

  // First stage
  logic                          s0_valid;
  logic          [   SLOT_W-1:0] s0_slot;
  fp32_t                         s0_t;
  logic                          s0_has_hit;
  logic                          s0_accepts;
  logic                          s0_below;
  logic                          s0_within;
  logic                          s0_tie_read;
  fp32_t                         tri_closest;
  logic                          tri_below;
  logic                          tri_within;
  logic                          tri_tie;
  fp32_t                         verdict_closest;
  logic                          verdict_below;
  logic                          verdict_within;
  logic                          verdict_tie;

  // Second stage
  logic                          s1_valid;
  logic                          s1_verdict;
  logic          [   SLOT_W-1:0] s1_slot;
  tri_res_t                      s1_tri;
  verdict_kind_e                 s1_kind;
  logic                          s1_proc;
  fp32_t                         s1_t;
  logic                          s1_has_hit;
  logic                          s1_below;
  logic                          s1_tie;
  logic                          s1_within;
  logic                          s1_term_first;
  logic                          s1_cand_closer;
  logic                          s1_accepting;
  logic                          s1_accepted;
  logic                          s1_closer;
  logic                          s1_update;
  logic                          s1_leaf;
  logic                          s1_terminate;
  hit_entry_t                    s1_entry;
  logic                          s1_is_cand;
  logic          [         31:0] s1_prim_id;
  logic          [         31:0] s1_inst_id;
  proc_entry_t                   tie_rdata;
  logic                          unused_fields;

  // Select the event: triangle results have priority, and the candidate path holds verdicts back
  assign s0_valid = tri_valid || verdict_valid;
  assign s0_slot = tri_valid ? tri_data.slot : verdict_slot;
  assign s0_t = tri_valid ? tri_data.t : verdict_distance;
  assign s0_has_hit = has_hit_q[s0_slot];
  assign s0_accepts = (verdict_kind == VERDICT_ACCEPT) || (verdict_kind == VERDICT_TERMINATE);

  // Compare the triangle result and the verdict each with the closest t of its own slot, and select
  // by tri_valid only after the compares. This keeps tri_valid, which fans out widely, off the front
  // of the closest-t read and the compares.
  assign tri_closest = closest_t_q[tri_data.slot];
  assign tri_below = fp_lt(tri_data.t, tri_closest);
  assign tri_within = !fp_is_nan(tri_data.t) && fp_le(tri_data.t, tri_closest);
  assign tri_tie = tri_data.hit && fp_eq(tri_data.t, tri_closest);

  assign verdict_closest = closest_t_q[verdict_slot];
  assign verdict_below = fp_lt(verdict_distance, verdict_closest);
  assign verdict_within = !fp_is_nan(verdict_distance) && fp_le(verdict_distance, verdict_closest);
  assign verdict_tie = verdict_proc && s0_accepts && fp_eq(verdict_distance, verdict_closest);

  assign s0_below = tri_valid ? tri_below : verdict_below;
  assign s0_within = tri_valid ? tri_within : verdict_within;

  // Read primitive and instance of the closest hit on an equal t, where they decide. They have a RAM
  // of their own, so that the result path keeps the read port of the hit RAM.
  assign s0_tie_read = s0_valid && s0_has_hit && (tri_valid ? tri_tie : verdict_tie);

  // Keep the RAMs idle in reset, where the pipeline flops are not yet known
  bhr_ram_1r1w #(
      .WIDTH(TIE_W),
      .DEPTH(NUM_SLOTS)
  ) u_tie_ram (
      .clk  (clk),
      .re   (rst_n && s0_tie_read),
      .raddr(s0_slot),
      .rdata(tie_rdata),
      .we   (rst_n && s1_update),
      .waddr(s1_slot),
      .wdata({s1_entry.inst_id, s1_entry.prim_id})
  );

  bhr_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(NUM_SLOTS)
  ) u_hit_ram (
      .clk  (clk),
      .re   (rst_n && result_read),
      .raddr(result_slot),
      .rdata(result_entry),
      .we   (rst_n && s1_update),
      .waddr(s1_slot),
      .wdata(s1_entry)
  );

  // Register the first stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_verdict     <= !tri_valid;
      s1_slot        <= s0_slot;
      s1_tri         <= tri_data;
      s1_kind        <= verdict_kind;
      s1_proc        <= verdict_proc;
      s1_t           <= s0_t;
      s1_has_hit     <= s0_has_hit;
      s1_below       <= s0_below;
      s1_tie         <= s0_tie_read;
      s1_within      <= s0_within;
      s1_term_first  <= term_first_q[s0_slot];
      s1_cand_closer <= cand_closer_q[s0_slot];
    end
  end

  // Decide acceptance and the closest-hit order
  assign s1_accepting = (s1_kind == VERDICT_ACCEPT) || (s1_kind == VERDICT_TERMINATE);
  assign s1_is_cand   = !s1_verdict && s1_tri.hit && !s1_tri.opaque;
  assign s1_prim_id   = (s1_verdict && s1_proc) ? cand_proc.prim_id : s1_tri.prim_id;
  assign s1_inst_id   = (s1_verdict && s1_proc) ? cand_proc.inst_id : s1_tri.inst_id;

  always_comb begin
    if (!s1_verdict) begin
      s1_accepted = s1_tri.hit && s1_tri.opaque;
    end else if (s1_proc) begin
      s1_accepted = s1_accepting && s1_within && fp_le(cand_tmin, s1_t);
    end else begin
      s1_accepted = s1_accepting;
    end
  end

  always_comb begin
    if (s1_verdict && !s1_proc) begin
      s1_closer = s1_cand_closer;
    end else begin
      s1_closer = !s1_has_hit || s1_below ||
          (s1_tie && closer_on_tie(s1_prim_id, s1_inst_id, tie_rdata.prim_id, tie_rdata.inst_id));
    end
  end

  assign s1_update = s1_valid && s1_accepted && s1_closer;

  // Build the new closest hit
  always_comb begin
    if (!s1_verdict) begin
      s1_entry = '{
          front_face: s1_tri.front_face,
          inst_id: s1_tri.inst_id,
          prim_id: s1_tri.prim_id,
          v: s1_tri.v,
          u: s1_tri.u,
          t: s1_tri.t
      };
    end else if (s1_proc) begin
      s1_entry = '{
          front_face: 1'b0,
          inst_id: cand_proc.inst_id,
          prim_id: cand_proc.prim_id,
          v: FP_POS_ZERO,
          u: FP_POS_ZERO,
          t: s1_t
      };
    end else begin
      s1_entry = cand_tri;
    end
  end

  // Hand non-opaque hits to the candidate queue
  assign queue_valid = s1_valid && s1_is_cand;
  assign queue_slot = s1_slot;

  // Finish the leaf step
  assign s1_leaf = s1_valid && !s1_is_cand;
  // A procedural TERMINATE whose distance is refused acts as IGNORE
  assign s1_terminate = s1_accepted && ((s1_verdict && (s1_kind == VERDICT_TERMINATE)) || s1_term_first);

  // Park abort endings, and the leaf steps they displace, in per-slot bits. A parked event goes out
  // ahead of a new leaf step, which is parked in turn, so every parked event leaves within one
  // round of the picker whatever the leaf traffic. A slot has at most one event in flight, so the
  // bits never overflow.
  logic [NUM_SLOTS-1:0] parked_q;
  logic [NUM_SLOTS-1:0] parked_term_q;
  logic                 park_pick_valid;
  logic [   SLOT_W-1:0] park_pick_slot;
  logic                 next_q_valid;
  logic [   SLOT_W-1:0] next_q_slot;
  logic                 next_q_term;
  logic                 park_leaf;

  bhr_hit_pick #(
      .N(NUM_SLOTS)
  ) u_park_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(parked_q),
      .advance(park_pick_valid),
      .valid  (park_pick_valid),
      .index  (park_pick_slot)
  );

  assign park_leaf = s1_leaf && next_q_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked_q     <= '0;
      next_q_valid <= 1'b0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (park_pick_valid && (park_pick_slot == SLOT_W'(slot))) begin
          parked_q[slot] <= 1'b0;
        end else if ((park_leaf && (s1_slot == SLOT_W'(slot))) ||
                     (abort_valid && (abort_slot == SLOT_W'(slot)))) begin
          parked_q[slot] <= 1'b1;
        end
      end
      next_q_valid <= park_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (park_leaf && (s1_slot == SLOT_W'(slot))) begin
        parked_term_q[slot] <= s1_terminate;
      end else if (abort_valid && (abort_slot == SLOT_W'(slot))) begin
        parked_term_q[slot] <= 1'b1;
      end
    end
    if (park_pick_valid) begin
      next_q_slot <= park_pick_slot;
      next_q_term <= parked_term_q[park_pick_slot];
    end
  end

  // Send the parked event first, else the new leaf step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaf_valid <= 1'b0;
    end else begin
      leaf_valid <= next_q_valid || s1_leaf;
    end
  end

  always_ff @(posedge clk) begin
    if (next_q_valid) begin
      leaf_data <= '{slot: next_q_slot, terminate: next_q_term};
    end else if (s1_leaf) begin
      leaf_data <= '{slot: s1_slot, terminate: s1_terminate};
    end
  end

  // Update the per-slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      has_hit_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (init_valid && (init_data.slot == SLOT_W'(slot))) begin
          has_hit_q[slot] <= 1'b0;
        end else if (s1_update && (s1_slot == SLOT_W'(slot))) begin
          has_hit_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (init_valid && (init_data.slot == SLOT_W'(slot))) begin
        closest_t_q[slot]  <= init_data.tmax;
        term_first_q[slot] <= init_data.flags[RAY_FLAG_TERMINATE_FIRST];
      end else if (s1_update && (s1_slot == SLOT_W'(slot))) begin
        closest_t_q[slot] <= s1_entry.t;
      end
      if (queue_valid && (s1_slot == SLOT_W'(slot))) begin
        cand_closer_q[slot] <= s1_closer;
      end
    end
  end

  assign unused_fields = ^{
          init_data.tag,
          init_data.ctx,
          init_data.epoch,
          init_data.flags,
          init_data.tmin,
          s1_tri.slot
        };

  assign has_hit = has_hit_q;
  assign closest_t = closest_t_q;

endmodule
