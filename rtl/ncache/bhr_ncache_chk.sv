// Node cache checker
`ifndef SYNTHESIS
module bhr_ncache_chk
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
#(
    parameter int ANSWER_LIMIT = 200000
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic        [  NUM_BANKS-1:0]               lookup_valid,
    input logic        [  NUM_BANKS-1:0]               lookup_ready,
    input lookup_req_t                                 lookup_data    [NUM_BANKS],
    input logic        [NUM_TESTERS-1:0][CREDIT_W-1:0] credits,
    input logic        [NUM_TESTERS-1:0]               credit_return,
    input logic        [NUM_TESTERS-1:0]               out_valid,
    input logic        [     SLOT_W-1:0]               box_slot,
    input logic        [     SLOT_W-1:0]               tri_slot,
    input logic        [     SLOT_W-1:0]               inst_slot,
    input logic        [  BOX_QUEUE_W:0]               box_count,
    input logic        [  NUM_BANKS-1:0]               to_tri,
    input logic        [  NUM_BANKS-1:0]               to_inst,
    input logic                                        fault_valid,
    input logic        [     SLOT_W-1:0]               fault_slot,
    input logic                                        ar_valid,
    input logic                                        ar_ready,
    input axi_id_t                                     ar_id,
    input addr_t                                       ar_addr,
    input logic        [  AXI_LEN_W-1:0]               ar_len,
    input logic                                        r_valid,
    input axi_id_t                                     r_id,
    input logic                                        r_last,
    input logic                                        perf_cache_hit,
    input logic                                        perf_cache_miss
);

  localparam int SENT_W = CREDIT_W + 1;

  logic  [  NUM_SLOTS-1:0]             pending;
  int                                  age     [  NUM_SLOTS];
  logic                                twice;
  logic                                unasked;
  logic                                overdue;
  logic  [NUM_TESTERS-1:0][SENT_W-1:0] sent;
  logic  [   NUM_MSHR-1:0]             reading;
  string                               problem;
  logic  [     SLOT_W-1:0]             out_slot[NUM_TESTERS];

  assign out_slot[TESTER_BOX]  = box_slot;
  assign out_slot[TESTER_TRI]  = tri_slot;
  assign out_slot[TESTER_INST] = inst_slot;

  // Every accepted lookup is answered exactly once, by a line or by a fault, within a bound.
  // Answers come before the lookups of the same cycle, which takes blocking updates.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    twice   <= 1'b0;
    unasked <= 1'b0;
    overdue <= 1'b0;
    if (!rst_n) begin
      pending = '0;
    end else begin
      for (int tester = 0; tester < NUM_TESTERS; tester++) begin
        if (out_valid[tester]) begin
          if (!pending[out_slot[tester]]) begin
            unasked <= 1'b1;
            problem = $sformatf("answer for slot %0d, which has no lookup", out_slot[tester]);
          end
          pending[out_slot[tester]] = 1'b0;
        end
      end
      if (fault_valid) begin
        if (!pending[fault_slot]) begin
          unasked <= 1'b1;
          problem = $sformatf("fault for slot %0d, which has no lookup", fault_slot);
        end
        pending[fault_slot] = 1'b0;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (lookup_valid[bank] && lookup_ready[bank]) begin
          if (pending[lookup_data[bank].slot]) begin
            twice <= 1'b1;
            problem =
                $sformatf("slot %0d looked up again before its answer", lookup_data[bank].slot);
          end
          pending[lookup_data[bank].slot] = 1'b1;
          age[lookup_data[bank].slot] = 0;
        end
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (pending[slot]) begin
          age[slot]++;
          if (age[slot] > ANSWER_LIMIT) overdue <= 1'b1;
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Entries sent to each tester and not yet credited back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else begin
      for (int tester = 0; tester < NUM_TESTERS; tester++) begin
        sent[tester] <= sent[tester] + SENT_W'(out_valid[tester]) - SENT_W'(credit_return[tester]);
      end
    end
  end

  // Read IDs in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= '0;
    end else begin
      if (ar_valid && ar_ready) reading[ar_id[MSHR_W-1:0]] <= 1'b1;
      if (r_valid && r_last) reading[r_id[MSHR_W-1:0]] <= 1'b0;
    end
  end

  a_answered_once :
  assert property (@(posedge clk) disable iff (!rst_n) !twice && !unasked)
  else $error("%s", problem);

  a_answered_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue)
  else $error("a lookup waited more than %0d cycles", ANSWER_LIMIT);

  // Lookup ports
  a_lookup_bank0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid[0] |-> lookup_data[0].line[0] == 1'b0)
  else $error("bank 0 lookup of an odd line");

  a_lookup_bank1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid[1] |-> lookup_data[1].line[0] == 1'b1)
  else $error("bank 1 lookup of an even line");

  a_lookup_kind0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid[0] |-> lookup_data[0].kind inside {STEP_BOX, STEP_TRI, STEP_INST})
  else $error("bank 0 lookup of an unknown kind");

  a_lookup_kind1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid[1] |-> lookup_data[1].kind inside {STEP_BOX, STEP_TRI, STEP_INST})
  else $error("bank 1 lookup of an unknown kind");

  // Credits and tester queues
  for (genvar tester = 0; tester < NUM_TESTERS; tester++) begin : g_tester
    a_credits_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(credits[tester]) <= TESTER_CREDITS)
    else $error("tester %0d credits %0d above %0d", tester, credits[tester], TESTER_CREDITS);

    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) int'(sent[tester]) <= TESTER_CREDITS)
    else $error("tester %0d sent %0d entries past its queue", tester, sent[tester]);

    a_credit_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_return[tester] |-> sent[tester] != '0 || out_valid[tester])
    else $error("tester %0d returned a credit it was not owed", tester);
  end

  a_one_bank_per_leaf_tester :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(to_tri) && $onehot0(to_inst))
  else $error("both banks hit for the triangle or the instance tester in one cycle");

  // Box queue entries hold credits that the tester has not returned
  a_box_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) int'(box_count) <= BOX_QUEUE_DEPTH)
  else $error("box queue holds %0d entries", box_count);

  a_box_queue_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(box_count) + int'(sent[TESTER_BOX]) + int'(credits[TESTER_BOX]) <= TESTER_CREDITS)
  else
    $error(
        "box queue %0d, tester %0d and credits %0d exceed %0d",
        box_count,
        sent[TESTER_BOX],
        credits[TESTER_BOX],
        TESTER_CREDITS
    );

  // Line reads
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_id
  ) && $stable(
      ar_addr
  ))
  else $error("read address changed while waiting");

  a_ar_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid |-> int'(ar_id) < NUM_MSHR && ar_len == AXI_LEN_W'(BEATS_PER_LINE - 1) &&
      ar_addr[LINE_OFFSET_W-1:0] == '0)
  else $error("read address %h ID %0d length %0d", ar_addr, ar_id, ar_len);

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && ar_ready |-> !reading[ar_id[MSHR_W-1:0]])
  else $error("read ID %0d reused while in flight", ar_id);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid && int'(r_id) < NUM_MSHR |-> reading[r_id[MSHR_W-1:0]])
  else $error("read data for ID %0d, which has no read in flight", r_id);

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {lookup_ready, out_valid, fault_valid, ar_valid, perf_cache_hit, perf_cache_miss}
  ))
  else $error("unknown output control");

endmodule

bind bhr_ncache bhr_ncache_chk u_ncache_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lookup_valid   (port_valid),
    .lookup_ready   (port_ready),
    .lookup_data    (port_data),
    .credits        (credits),
    .credit_return  (credit_return),
    .out_valid      ({inst_out.valid, tri_out.valid, box_out.valid}),
    .box_slot       (box_out.data.slot),
    .tri_slot       (tri_out.data.slot),
    .inst_slot      (inst_out.data.slot),
    .box_count      (box_count),
    .to_tri         (to_tri),
    .to_inst        (to_inst),
    .fault_valid    (fill_fault.valid),
    .fault_slot     (fill_fault.data.slot),
    .ar_valid       (fill_rd.ar_valid),
    .ar_ready       (fill_rd.ar_ready),
    .ar_id          (fill_rd.ar_id),
    .ar_addr        (fill_rd.ar_addr),
    .ar_len         (fill_rd.ar_len),
    .r_valid        (fill_rd.r_valid),
    .r_id           (fill_rd.r_id),
    .r_last         (fill_rd.r_last),
    .perf_cache_hit (evt.perf_cache_hit),
    .perf_cache_miss(evt.perf_cache_miss)
);
`endif
