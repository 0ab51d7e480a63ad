// Packet writer proof properties in simulation
`ifndef SYNTHESIS
module bhr_mem_writer_sva
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                        pkt_fire,
    input pkt_ray_t                                    pkt_data,
    input ring_cfg_t [    NUM_CTX-1:0]                 ring,
    input logic      [    NUM_CTX-1:0][RING_PTR_W-1:0] ring_rptr,
    input logic                                        aw_valid,
    input logic                                        aw_ready,
    input axi_id_t                                     aw_id,
    input logic      [  AXI_LEN_W-1:0]                 aw_len,
    input logic                                        w_valid,
    input logic                                        w_ready,
    input axi_data_t                                   w_data,
    input logic                                        b_valid,
    input logic      [      CTX_W-1:0]                 b_ctx,
    input axi_resp_e                                   b_resp,
    input logic                                        publish_valid,
    input logic      [      CTX_W-1:0]                 publish_ctx,
    input logic                                        publish_epoch,
    input logic      [PKT_COUNT_W-1:0]                 publish_count,
    input logic      [    NUM_CTX-1:0][RING_PTR_W-1:0] ring_wptr,
    input logic      [    NUM_CTX-1:0][RING_PTR_W-1:0] ring_iptr
);

  localparam int ENTRIES = 8;
  localparam int ENTRY_W = CTX_W + 1 + PKT_COUNT_W;
  localparam int HELD_W = $clog2(ENTRIES + 1);
  localparam int RING_FILL_W = RING_PTR_W + 1;

  logic start;
  logic [ENTRY_W-1:0] start_entry;
  logic [1:0] aw_held;
  logic [ENTRY_W-1:0] aw_head;
  logic [HELD_W-1:0] beat_held;
  logic [ENTRY_W-1:0] beat_head;
  logic first_beat;
  logic [NUM_CTX-1:0][HELD_W-1:0] open_held;
  logic [NUM_CTX-1:0][ENTRY_W-1:0] open_head;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] issued;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] published;
  ring_hdr_t header;

  assign start = pkt_fire && pkt_data.sop;
  assign start_entry = {pkt_data.ray.ctx, pkt_data.epoch, pkt_data.count};
  assign header = w_data;

  bhr_ref_writer #(
      .ENTRIES(ENTRIES)
  ) u_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_entry(start_entry),
      .aw_take    (aw_valid && aw_ready),
      .w_take     (w_valid && w_ready),
      .publish    (publish_valid),
      .publish_ctx(publish_ctx),
      .ring_iptr  (ring_iptr),
      .aw_held    (aw_held),
      .aw_head    (aw_head),
      .beat_held  (beat_held),
      .beat_head  (beat_head),
      .first_beat (first_beat),
      .open_held  (open_held),
      .open_head  (open_head),
      .issued     (issued),
      .published  (published)
  );

  logic b_seen;
  logic [CTX_W-1:0] b_seen_ctx;
  logic b_seen_okay;

  always_ff @(posedge clk) begin
    b_seen <= rst_n && b_valid;
    b_seen_ctx <= b_ctx;
    b_seen_okay <= (b_resp == AXI_OKAY);
  end

  // Entries of one context are published in the order they started
  a_publish_order :
  assert property (@(posedge clk) disable iff (!rst_n) publish_valid |->
      open_held[publish_ctx] != '0 &&
      {publish_epoch, publish_count} == open_head[publish_ctx][ENTRY_W-CTX_W-1:0])
  else
    $error(
        "context %0d published epoch %b count %0d out of order",
        publish_ctx,
        publish_epoch,
        publish_count
    );

  // RING_WPTR counts the publications of its context, and an entry starts only with room in its ring
  logic                               was_running;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] last_iptr;

  always_ff @(posedge clk) begin
    was_running <= rst_n;
    last_iptr   <= ring_iptr;
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ring
    // RING_IPTR counts the starts, moving by one in the cycle after each, and any other move is a
    // rewind to RING_WPTR
    a_iptr :
    assert property (@(posedge clk) disable iff (!rst_n) ring_iptr[c] == issued[c])
    else $error("RING_IPTR %0d of context %0d, expected %0d", ring_iptr[c], c, issued[c]);

    a_rewind :
    assert property (@(posedge clk) disable iff (!rst_n) was_running |->
        ring_iptr[c] == last_iptr[c] || ring_iptr[c] == last_iptr[c] + 1'b1 ||
        ring_iptr[c] == ring_wptr[c])
    else
      $error(
          "RING_IPTR of context %0d moved from %0d to %0d, not to RING_WPTR %0d",
          c,
          last_iptr[c],
          ring_iptr[c],
          ring_wptr[c]
      );

    a_wptr :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_wptr[c] == published[c] + RING_PTR_W'(publish_valid && publish_ctx == CTX_W'(c)))
    else
      $error("RING_WPTR %0d of context %0d after %0d publications", ring_wptr[c], c, published[c]);

    a_ring_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        start && pkt_data.ray.ctx == CTX_W'(c) |->
        RING_FILL_W'(issued[c] - ring_rptr[c]) < (RING_FILL_W'(1) << ring[c].log2_entries))
    else $error("entry of context %0d started with its ring full", c);
  end

  // Each entry's burst is its header and three beats per ray, in the order the entries started
  a_aw_valid :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid == (aw_held != '0))
  else $error("aw_valid %b with %0d entries started", aw_valid, aw_held);

  a_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |->
      aw_id == axi_id_t'(AXI_WID_PACKET_BASE) + axi_id_t'(aw_head[ENTRY_W-1-:CTX_W]) &&
      aw_len == AXI_LEN_W'(RAY_BEATS) * AXI_LEN_W'(aw_head[PKT_COUNT_W-1:0]))
  else $error("entry address with ID %0d and length %0d", aw_id, aw_len);

  a_beats :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> beat_held != '0)
  else $error("beat without an entry");

  a_header :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && first_beat |->
      header.ctx == beat_head[ENTRY_W-1-:CTX_W] && header.epoch == beat_head[PKT_COUNT_W] &&
      header.count == 8'(beat_head[PKT_COUNT_W-1:0]))
  else $error("header beat of context %0d count %0d out of order", header.ctx, header.count);

  // Every publication follows an OKAY response of its context
  a_publish_response :
  assert property (@(posedge clk) disable iff (!rst_n) publish_valid |->
      b_seen && b_seen_okay && publish_ctx == b_seen_ctx)
  else $error("publication of context %0d without its OKAY response", publish_ctx);

endmodule

bind bhr_mem_writer bhr_mem_writer_sva u_mem_writer_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .pkt_fire     (in_fire),
    .pkt_data     (pkt.data),
    .ring         (cfg.ring),
    .ring_rptr    (cfg.ring_rptr),
    .aw_valid     (aw_valid),
    .aw_ready     (aw_ready),
    .aw_id        (aw_id),
    .aw_len       (aw_len),
    .w_valid      (w_valid),
    .w_ready      (w_ready),
    .w_data       (w_data),
    .b_valid      (b_valid),
    .b_ctx        (b_ctx),
    .b_resp       (b_resp),
    .publish_valid(publish_valid),
    .publish_ctx  (publish_ctx),
    .publish_epoch(publish_epoch),
    .publish_count(publish_count),
    .ring_wptr    (ring_wptr),
    .ring_iptr    (ring_iptr)
);
`endif
