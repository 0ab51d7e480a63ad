// Packet writer checker
`ifndef SYNTHESIS
module bhr_mem_writer_chk
  import bhr_pkg::*;
#(
    parameter int TABLE_DEPTH = 8
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    pkt_valid,
    input logic                                    pkt_ready,
    input pkt_ray_t                                pkt_data,
    input logic      [NUM_CTX-1:0]                 pkt_take,
    input ring_cfg_t [NUM_CTX-1:0]                 ring,
    input logic      [NUM_CTX-1:0][RING_PTR_W-1:0] ring_rptr,
    input logic      [NUM_CTX-1:0][RING_PTR_W-1:0] issue_ptr,
    input logic      [NUM_CTX-1:0][RING_PTR_W-1:0] done_ptr,
    input logic      [NUM_CTX-1:0][RING_PTR_W-1:0] resp_ptr,
    input logic      [NUM_CTX-1:0]                 stopped,
    input logic      [NUM_CTX-1:0]                 room_now,
    input logic                                    b_valid,
    input logic      [  CTX_W-1:0]                 b_ctx,
    input logic                                    publish_valid,
    input logic      [  CTX_W-1:0]                 publish_ctx,
    input logic                                    return_active_q,
    input logic      [  CTX_W-1:0]                 return_ctx_q,
    input logic                                    return_done,
    input logic                                    fault_valid,
    input logic                                    fault_ready,
    input hit_t                                    fault_data
);

  typedef logic [RING_PTR_W-1:0] ring_ptr_t;

  // Open packet as seen on the intake
  logic open_q;
  logic [CTX_W-1:0] open_ctx_q;
  logic open_epoch_q;
  logic [BIN_W-1:0] open_bin_q;
  logic [PKT_COUNT_W-1:0] open_count_q;
  logic [PKT_COUNT_W-1:0] open_seen_q;
  logic in_fire;

  assign in_fire = pkt_valid && pkt_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_ctx_q <= '0;
      open_epoch_q <= 1'b0;
      open_bin_q <= '0;
      open_count_q <= '0;
      open_seen_q <= '0;
    end else if (in_fire) begin
      if (pkt_data.sop) begin
        open_ctx_q   <= pkt_data.ray.ctx;
        open_epoch_q <= pkt_data.epoch;
        open_bin_q   <= pkt_data.bin;
        open_count_q <= pkt_data.count;
        open_seen_q  <= PKT_COUNT_W'(1);
      end else begin
        open_seen_q <= open_seen_q + 1'b1;
      end
      open_q <= !pkt_data.eop;
    end
  end

  // Packet framing on the intake
  a_sop_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid |-> pkt_data.sop == !open_q)
  else
    $error("packet start flag %0b while a packet is %s", pkt_data.sop, open_q ? "open" : "closed");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && pkt_data.sop |-> pkt_data.count >= PKT_COUNT_W'(1) &&
      pkt_data.count <= PKT_COUNT_W'(PACKET_MAX))
  else $error("packet of %0d rays", pkt_data.count);

  a_eop_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid |-> pkt_data.eop == (pkt_data.sop ? pkt_data.count == PKT_COUNT_W'(1) :
                                     open_seen_q + 1'b1 == open_count_q))
  else $error("packet end flag %0b does not match the ray count", pkt_data.eop);

  a_same_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && !pkt_data.sop |-> pkt_data.ray.ctx == open_ctx_q &&
      pkt_data.epoch == open_epoch_q && pkt_data.bin == open_bin_q)
  else $error("ray of another list inside a packet");

  a_pkt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && !pkt_ready |=> pkt_valid && $stable(
      pkt_data
  ))
  else $error("packet beat changed while waiting");

  // The bin manager offers a packet only after take, which leaves room for it; a context
  // stopped by a fault in between holds the packet back
  a_offer_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && pkt_data.sop |-> room_now[pkt_data.ray.ctx])
  else $error("packet of context %0d offered without room", pkt_data.ray.ctx);

  // The registered room is exact at a start, and starts are two cycles apart at least
  logic [RING_PTR_W-1:0] start_fill;
  logic [RING_PTR_W-1:0] start_table;
  logic [RING_PTR_W:0] start_size;

  assign start_fill  = issue_ptr[pkt_data.ray.ctx] - ring_rptr[pkt_data.ray.ctx];
  assign start_table = issue_ptr[pkt_data.ray.ctx] - done_ptr[pkt_data.ray.ctx];
  assign start_size  = (RING_PTR_W + 1)'(1) << ring[pkt_data.ray.ctx].log2_entries;

  a_start_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && pkt_ready && pkt_data.sop |->
      ({1'b0, start_fill} < start_size) && (start_table < RING_PTR_W'(8)))
  else $error("entry of context %0d started without room in the ring or the table", pkt_data.ray.ctx);

  a_starts_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && pkt_ready && pkt_data.sop |=> !(pkt_valid && pkt_ready && pkt_data.sop))
  else $error("two entries started in consecutive cycles");

  a_start_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && pkt_data.sop |-> !stopped[pkt_data.ray.ctx])
  else $error("packet of stopped context %0d accepted", pkt_data.ray.ctx);

  a_fault_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid && !fault_ready |=> fault_valid && $stable(
      fault_data
  ))
  else $error("FAULT result changed while waiting");

  a_fault_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> fault_data.status == ST_FAULT && fault_data.inst_id == INST_NONE &&
      fault_data.t == '0 && fault_data.u == '0 && fault_data.v == '0 &&
      fault_data.prim_id == '0 && !fault_data.front_face && fault_data.rsvd == '0)
  else $error("FAULT result badly formatted");

  a_return_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_active_q |-> stopped[return_ctx_q] && resp_ptr[return_ctx_q] == issue_ptr[return_ctx_q])
  else $error("returning rays of a running context");

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid |-> resp_ptr[b_ctx] != issue_ptr[b_ctx])
  else $error("write response of context %0d with no entry in flight", b_ctx);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    ring_ptr_t ring_fill;
    ring_ptr_t table_fill;
    ring_ptr_t answered;

    assign ring_fill  = issue_ptr[c] - ring_rptr[c];
    assign table_fill = issue_ptr[c] - done_ptr[c];
    assign answered   = resp_ptr[c] - done_ptr[c];

    // Pointer order: read, completion, response, issue
    a_ring_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, ring_fill} <= (33'd1 << ring[c].log2_entries))
    else $error("context %0d ring holds %0d entries", c, ring_fill);

    a_table_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_fill <= ring_ptr_t'(TABLE_DEPTH) && answered <= table_fill)
    else $error("context %0d table holds %0d entries, %0d answered", c, table_fill, answered);

    a_running_answers_complete :
    assert property (@(posedge clk) disable iff (!rst_n) !stopped[c] |-> resp_ptr[c] == done_ptr[c])
    else $error("context %0d running with unpublished answers", c);

    // Completion moves by one, in order, with a publish event in the same cycle
    a_done_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 done_ptr[c] != $past(
        done_ptr[c]
    ) |-> done_ptr[c] == $past(
        done_ptr[c]
    ) + 1'b1 && publish_valid && publish_ctx == CTX_W'(c))
    else $error("context %0d completion pointer jumped", c);

    a_publish_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
        ##1 publish_valid && publish_ctx == CTX_W'(c) |-> done_ptr[c] != $past(
        done_ptr[c]
    ))
    else $error("context %0d published without completing", c);

    // Issue moves by one per packet, or back to completion after a failure
    a_issue_moves :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 issue_ptr[c] != $past(
        issue_ptr[c]
    ) |-> issue_ptr[c] == $past(
        issue_ptr[c]
    ) + 1'b1 || ($past(
        return_done && return_ctx_q == CTX_W'(c)
    ) && issue_ptr[c] == done_ptr[c]))
    else $error("context %0d issue pointer moved unexpectedly", c);

    a_no_take_stopped :
    assert property (@(posedge clk) disable iff (!rst_n) stopped[c] |-> !pkt_take[c])
    else $error("context %0d offered packets while stopped", c);
  end

endmodule

bind bhr_mem_writer bhr_mem_writer_chk #(
    .TABLE_DEPTH(TABLE_DEPTH)
) u_writer_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pkt_valid      (pkt.valid),
    .pkt_ready      (pkt.ready),
    .pkt_data       (pkt.data),
    .pkt_take       (pkt.take),
    .ring           (cfg.ring),
    .ring_rptr      (cfg.ring_rptr),
    .issue_ptr      (issue_ptr),
    .done_ptr       (done_ptr),
    .resp_ptr       (resp_ptr),
    .stopped        (stopped),
    .room_now       (room_now),
    .b_valid        (b_valid),
    .b_ctx          (b_ctx),
    .publish_valid  (publish_valid),
    .publish_ctx    (publish_ctx),
    .return_active_q(return_active_q),
    .return_ctx_q   (return_ctx_q),
    .return_done    (return_done),
    .fault_valid    (fault_res.valid),
    .fault_ready    (fault_res.ready),
    .fault_data     (fault_res.data)
);
`endif
