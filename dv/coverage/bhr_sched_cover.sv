// Traversal scheduler cover points
module bhr_sched_cover
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                       pkt_valid,
    input logic        [NUM_CTX-1:0][PKT_COUNT_W-1:0] head_count,
    input logic        [NUM_CTX-1:0]                  take,
    input logic        [NUM_CTX-1:0][      QUOTA_W:0] in_use,
    input logic        [NUM_CTX-1:0][    QUOTA_W-1:0] quota,
    input logic        [   SLOT_W:0]                  free_slots,
    input logic        [        1:0]                  lookup_valid,
    input logic        [        1:0]                  lookup_ready,
    input lookup_req_t                                lookup_0,
    input lookup_req_t                                lookup_1,
    input logic                                       slot_init_valid,
    input slot_init_t                                 slot_init,
    input logic                                       proc_valid,
    input logic                                       leaf_done_valid,
    input leaf_done_t                                 leaf_done,
    input logic                                       refill_ar_valid,
    input logic                                       refill_ar_ready,
    input logic                                       refill_r_valid,
    input axi_resp_e                                  refill_r_resp,
    input logic                                       spill_aw_valid,
    input logic                                       spill_aw_ready,
    input logic                                       spill_b_valid,
    input axi_resp_e                                  spill_b_resp,
    input logic                                       fault_valid,
    input fault_evt_t                                 fault,
    input logic                                       inst_valid,
    input inst_res_t                                  inst,
    input logic                                       inst_line0,
    input logic                                       box_valid,
    input box_res_t                                   box,
    input logic                                       finish_valid,
    input finish_t                                    finish,
    input logic        [        1:0][    COUNT_W-1:0] lookup_rest,
    input logic                                       qtri_next_line
);

  // Quota and pass-over conditions of the waiting packets
  logic quota_held;
  logic passed_over;
  logic quota_over;
  logic quota_zero;

  always_comb begin
    quota_held  = 1'b0;
    passed_over = 1'b0;
    quota_over  = 1'b0;
    quota_zero  = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (head_count[c] != '0 && int'(in_use[c]) >= int'(quota[c])) quota_held = 1'b1;
      if (head_count[c] != '0 && !take[c] && take != '0) passed_over = 1'b1;
      if (take[c] && in_use[c] == '0 && int'(head_count[c]) > int'(quota[c])) quota_over = 1'b1;
      if (head_count[c] != '0 && !take[c] && quota[c] == '0) quota_zero = 1'b1;
    end
  end

  // Follow the level of every slot's lookups to see a ray leave its BLAS
  lookup_req_t                 lookup  [2];
  logic        [NUM_SLOTS-1:0] in_blas;
  logic                        leaves;

  assign lookup[0] = lookup_0;
  assign lookup[1] = lookup_1;

  always_comb begin
    leaves = 1'b0;
    for (int b = 0; b < 2; b++) begin
      if (lookup_valid[b] && lookup_ready[b] && !lookup[b].level && in_blas[lookup[b].slot]) begin
        leaves = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_blas <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (lookup_valid[b] && lookup_ready[b]) in_blas[lookup[b].slot] <= lookup[b].level;
      end
      if (slot_init_valid) in_blas[slot_init.slot] <= 1'b0;
    end
  end

  // Follow the motion records of every slot: line 1 wanted, and a line 0 lookup that continues a leaf
  logic [NUM_SLOTS-1:0] line1_wanted;
  logic [NUM_SLOTS-1:0] after_line0;
  logic                 line1_lookup;
  logic                 next_record;
  logic                 blas_motion;

  always_comb begin
    line1_lookup = 1'b0;
    next_record  = 1'b0;
    for (int b = 0; b < 2; b++) begin
      if (lookup_valid[b] && lookup_ready[b]) begin
        if (lookup[b].inst_line == INST_LINE_MOTION1) line1_lookup = 1'b1;
        if (lookup[b].inst_line == INST_LINE_MOTION0 &&
            (after_line0[lookup[b].slot] || in_blas[lookup[b].slot])) begin
          next_record = 1'b1;
        end
      end
    end
    blas_motion = 1'b0;
    for (int c = 0; c < CHILDREN; c++) begin
      if (3'(c) < box.num_hit && box.level && box.child[c].kind == CHILD_MINST) blas_motion = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line1_wanted <= '0;
      after_line0  <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (lookup_valid[b] && lookup_ready[b]) begin
          line1_wanted[lookup[b].slot] <= 1'b0;
          after_line0[lookup[b].slot]  <= lookup[b].inst_line == INST_LINE_MOTION0;
        end
      end
      if (inst_valid && inst.more) line1_wanted[inst.slot] <= 1'b1;
      if (slot_init_valid) after_line0[slot_init.slot] <= 1'b0;
    end
  end

  // Quantized steps by index, at level 1, and the first step of a leaf of eight
  logic [QTRI_PER_LINE-1:0] qtri_index;
  logic                     qtri_blas;
  logic                     qtri_eight;

  always_comb begin
    qtri_index = '0;
    qtri_blas  = 1'b0;
    qtri_eight = 1'b0;
    for (int b = 0; b < 2; b++) begin
      if (lookup_valid[b] && lookup_ready[b] && lookup[b].kind == STEP_TRI &&
          lookup[b].tri_pick.quant) begin
        qtri_index[lookup[b].tri_pick.index] = 1'b1;
        if (lookup[b].level) qtri_blas = 1'b1;
        if (lookup[b].tri_pick.index == '0 && lookup_rest[b] == COUNT_W'(7)) qtri_eight = 1'b1;
      end
    end
  end

  sched_qtri_index0 :
  cover property (@(posedge clk) disable iff (!rst_n) qtri_index[0]);

  sched_qtri_index1 :
  cover property (@(posedge clk) disable iff (!rst_n) qtri_index[1]);

  sched_qtri_index2 :
  cover property (@(posedge clk) disable iff (!rst_n) qtri_index[2]);

  sched_qtri_index3 :
  cover property (@(posedge clk) disable iff (!rst_n) qtri_index[3]);

  sched_qtri_next_line :
  cover property (@(posedge clk) disable iff (!rst_n) qtri_next_line);

  sched_qtri_leaf8 :
  cover property (@(posedge clk) disable iff (!rst_n) qtri_eight);

  sched_qtri_blas :
  cover property (@(posedge clk) disable iff (!rst_n) qtri_blas);

  sched_motion_line1 :
  cover property (@(posedge clk) disable iff (!rst_n) line1_lookup);

  sched_motion_mask_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      inst_valid && inst_line0 && !inst.more && !inst.enter);

  sched_motion_next_record :
  cover property (@(posedge clk) disable iff (!rst_n) next_record);

  sched_motion_blas_empty :
  cover property (@(posedge clk) disable iff (!rst_n) box_valid && blas_motion);

  sched_motion_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      finish_valid && finish.status == ST_ABORTED && line1_wanted[finish.slot]);

  sched_all_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) free_slots == '0);

  sched_quota_full :
  cover property (@(posedge clk) disable iff (!rst_n) quota_held);

  sched_quota_over :
  cover property (@(posedge clk) disable iff (!rst_n) quota_over);

  sched_quota_zero :
  cover property (@(posedge clk) disable iff (!rst_n) quota_zero);

  sched_packet_passed :
  cover property (@(posedge clk) disable iff (!rst_n) pkt_valid && passed_over);

  sched_dual_issue :
  cover property (@(posedge clk) disable iff (!rst_n) &(lookup_valid & lookup_ready));

  sched_spill :
  cover property (@(posedge clk) disable iff (!rst_n) spill_aw_valid && spill_aw_ready);

  sched_refill :
  cover property (@(posedge clk) disable iff (!rst_n) refill_ar_valid && refill_ar_ready);

  sched_spill_error :
  cover property (@(posedge clk) disable iff (!rst_n) spill_b_valid && spill_b_resp[1]);

  sched_refill_error :
  cover property (@(posedge clk) disable iff (!rst_n) refill_r_valid && refill_r_resp[1]);

  sched_stack_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) fault_valid && fault.kind == FAULT_OVERFLOW);

  sched_inst_leave :
  cover property (@(posedge clk) disable iff (!rst_n) leaves);

  sched_procedural :
  cover property (@(posedge clk) disable iff (!rst_n) proc_valid);

  sched_terminate_first :
  cover property (@(posedge clk) disable iff (!rst_n) leaf_done_valid && leaf_done.terminate);

endmodule

bind bhr_sched bhr_sched_cover u_sched_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .pkt_valid      (pkt.valid),
    .head_count     (pkt.head_count),
    .take           (pkt.take),
    .in_use         (u_admit.in_use),
    .quota          (u_admit.quota),
    .free_slots     (u_admit.free_count),
    .lookup_valid   ({lookup[1].valid, lookup[0].valid}),
    .lookup_ready   ({lookup[1].ready, lookup[0].ready}),
    .lookup_0       (lookup[0].data),
    .lookup_1       (lookup[1].data),
    .slot_init_valid(slot_init.valid),
    .slot_init      (slot_init.data),
    .proc_valid     (proc_req.valid),
    .leaf_done_valid(leaf_done.valid),
    .leaf_done      (leaf_done.data),
    .refill_ar_valid(refill_rd.ar_valid),
    .refill_ar_ready(refill_rd.ar_ready),
    .refill_r_valid (refill_rd.r_valid),
    .refill_r_resp  (refill_rd.r_resp),
    .spill_aw_valid (spill_wr.aw_valid),
    .spill_aw_ready (spill_wr.aw_ready),
    .spill_b_valid  (spill_wr.b_valid),
    .spill_b_resp   (spill_wr.b_resp),
    .fault_valid    (evt.trav_fault_valid),
    .fault          (evt.trav_fault),
    .inst_valid     (inst_res.valid),
    .inst           (inst_res.data),
    .inst_line0     (state[inst_res.data.slot].step.work == WORK_MOTION0),
    .box_valid      (box_res.valid),
    .box            (box_res.data),
    .finish_valid   (finish.valid),
    .finish         (finish.data),
    .lookup_rest    ({state[lookup[1].data.slot].step.rest, state[lookup[0].data.slot].step.rest}),
    .qtri_next_line (leaf_write.valid && leaf_write.set_step && !leaf_write.set_depth &&
                     leaf_write.step.work == WORK_QTRI && leaf_write.step.index == '0)
);
