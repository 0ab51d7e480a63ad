// Packet writer proof harness
module bhr_mem_writer_formal
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Packet source choices
    input logic                   offer,
    input logic                   offer_ctx,
    input logic                   offer_epoch,
    input logic [PKT_COUNT_W-1:0] offer_count,

    // Software reading the rings
    input logic [1:0] consume,

    // AXI side
    input logic aw_ready,
    input logic w_ready,
    input logic b_valid,
    input logic b_ctx,
    input logic fault_ready
);

  localparam int CTXS = 2;
  localparam int ENTRIES = 8;
  localparam logic [RING_LOG2_W-1:0] RING_LOG2 = RING_LOG2_W'(2);

  bhr_pkt_if pkt ();
  bhr_cfg_if cfg ();
  bhr_vr_if #(.T(hit_t)) fault_res ();

  logic aw_valid;
  axi_id_t aw_id;
  addr_t aw_addr;
  logic [AXI_LEN_W-1:0] aw_len;
  logic w_valid;
  axi_data_t w_data;
  logic publish_valid;
  logic [CTX_W-1:0] publish_ctx;
  logic publish_epoch;
  logic [PKT_COUNT_W-1:0] publish_count;
  logic fault_valid;
  fault_evt_t fault;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] ring_wptr;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] ring_iptr;
  logic enable;

  // Proofs start from the declared value, which Yosys honours
  // verilator lint_off PROCASSINIT
  logic started = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) begin
    started <= 1'b1;
    enable  <= rst_n;
  end

  bhr_mem_writer u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .pkt          (pkt),
      .cfg          (cfg),
      .aw_valid     (aw_valid),
      .aw_ready     (aw_ready),
      .aw_id        (aw_id),
      .aw_addr      (aw_addr),
      .aw_len       (aw_len),
      .w_valid      (w_valid),
      .w_ready      (w_ready),
      .w_data       (w_data),
      .b_valid      (b_valid),
      .b_ctx        (CTX_W'(b_ctx)),
      .b_resp       (AXI_OKAY),
      .fault_res    (fault_res),
      .publish_valid(publish_valid),
      .publish_ctx  (publish_ctx),
      .publish_epoch(publish_epoch),
      .publish_count(publish_count),
      .fault_valid  (fault_valid),
      .fault        (fault),
      .ring_wptr    (ring_wptr),
      .ring_iptr    (ring_iptr)
  );

  // Packet source: a packet of count rays, the first with sop, each held until taken
  logic held_valid;
  pkt_ray_t held_data;
  pkt_ray_t new_data;
  logic [PKT_COUNT_W-1:0] rays_left;
  logic pkt_fire;

  always_comb begin
    new_data = '0;
    new_data.sop = (rays_left == '0);
    new_data.ray.ctx = CTX_W'(offer_ctx);
    new_data.epoch = offer_epoch;
    new_data.count = offer_count;
    new_data.eop = (offer_count == PKT_COUNT_W'(1));
    if (rays_left != '0) begin
      new_data.ray.ctx = held_data.ray.ctx;
      new_data.epoch = held_data.epoch;
      new_data.count = held_data.count;
      new_data.eop = (rays_left == PKT_COUNT_W'(1));
    end
  end

  assign pkt.valid = held_valid || offer;
  assign pkt.data = held_valid ? held_data : new_data;
  assign pkt.head_count = '0;
  assign pkt_fire = pkt.valid && pkt.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      rays_left  <= '0;
    end else begin
      held_valid <= pkt.valid && !pkt.ready;
      if (pkt_fire) rays_left <= pkt.data.sop ? pkt.data.count - 1'b1 : rays_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pkt.valid) held_data <= pkt.data;
  end

  // Rings of four entries at address zero, read by software one entry at a time
  logic [CTXS-1:0][RING_PTR_W-1:0] rptr;

  always_comb begin
    cfg.bank = '0;
    cfg.ring = '0;
    cfg.global_cfg = '0;
    cfg.epoch = '0;
    cfg.init_done = '1;
    cfg.abort = '0;
    cfg.flush = '0;
    cfg.commit = '0;
    cfg.ring_rptr = '0;
    for (int c = 0; c < CTXS; c++) begin
      cfg.ring[c].log2_entries = RING_LOG2;
      cfg.ring_rptr[c] = rptr[c];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTXS; c++) begin
      if (!rst_n) rptr[c] <= '0;
      else if (consume[c] && rptr[c] != ring_wptr[c]) rptr[c] <= rptr[c] + 1'b1;
    end
  end

  assign fault_res.ready = fault_ready;

  // Reference order of the entries
  localparam int ENTRY_W = CTX_W + 1 + PKT_COUNT_W;
  localparam int HELD_W = $clog2(ENTRIES + 1);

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
  logic w_fire;

  assign start = pkt_fire && pkt.data.sop;
  assign start_entry = {pkt.data.ray.ctx, pkt.data.epoch, pkt.data.count};
  assign w_fire = w_valid && w_ready;
  assign header = w_data;

  bhr_ref_writer #(
      .ENTRIES(ENTRIES)
  ) u_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_entry(start_entry),
      .aw_take    (aw_valid && aw_ready),
      .w_take     (w_fire),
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

  // Bursts that the slave may answer: address and last beat taken, per context
  logic [CTXS-1:0][3:0] aw_owed;
  logic [CTXS-1:0][3:0] w_owed;
  logic burst_end;

  assign burst_end = w_fire && !first_beat &&
      u_ref.beat == 6'(RAY_BEATS) * 6'(beat_head[PKT_COUNT_W-1:0]);

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTXS; c++) begin
      if (!rst_n) begin
        aw_owed[c] <= '0;
        w_owed[c]  <= '0;
      end else begin
        aw_owed[c] <= aw_owed[c] +
            4'(aw_valid && aw_ready && aw_id == axi_id_t'(AXI_WID_PACKET_BASE + c)) -
            4'(b_valid && b_ctx == c[0]);
        w_owed[c] <= w_owed[c] + 4'(burst_end && beat_head[ENTRY_W-1-:CTX_W] == CTX_W'(c)) -
            4'(b_valid && b_ctx == c[0]);
      end
    end
  end

  // Start in reset; packets use two contexts and one or two rays, and the slave answers only
  // bursts whose address and data it has taken, with OKAY
  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n) begin
      assume (offer_count == PKT_COUNT_W'(1) || offer_count == PKT_COUNT_W'(2));
      if (b_valid) assume (aw_owed[b_ctx] != '0 && w_owed[b_ctx] != '0);
    end
  end

  // Entries of one context are published in the order they started
  a_publish_order :
  assert property (@(posedge clk) !rst_n || !publish_valid ||
                   (open_held[publish_ctx] != '0 &&
                    {publish_epoch, publish_count} == open_head[publish_ctx][ENTRY_W-CTX_W-1:0]));

  // RING_WPTR counts the publications of its context, and an entry starts only with room in its ring
  logic                               was_running;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] last_iptr;

  always_ff @(posedge clk) begin
    was_running <= rst_n;
    last_iptr   <= ring_iptr;
  end

  for (genvar c = 0; c < CTXS; c++) begin : g_ring
    a_wptr :
    assert property (@(posedge clk) !rst_n ||
                     ring_wptr[c] == published[c] + RING_PTR_W'(publish_valid && publish_ctx == CTX_W'(c)));

    // RING_IPTR counts the starts, moving by one in the cycle after each, and any other move is a
    // rewind to RING_WPTR
    a_iptr :
    assert property (@(posedge clk) !rst_n || ring_iptr[c] == issued[c]);

    a_rewind :
    assert property (@(posedge clk) !rst_n || !was_running || ring_iptr[c] == last_iptr[c] ||
                     ring_iptr[c] == last_iptr[c] + 1'b1 || ring_iptr[c] == ring_wptr[c]);

    a_ring_room :
    assert property (@(posedge clk) !rst_n || !(start && pkt.data.ray.ctx == CTX_W'(c)) ||
                     issued[c] - rptr[c] < (RING_PTR_W'(1) << RING_LOG2));
  end

  // Each entry's burst is its header and three beats per ray, in the order the entries started
  a_aw_valid :
  assert property (@(posedge clk) !rst_n || aw_valid == (aw_held != '0));

  a_aw :
  assert property (@(posedge clk) !rst_n || !aw_valid ||
                   (aw_id == axi_id_t'(AXI_WID_PACKET_BASE) + axi_id_t'(aw_head[ENTRY_W-1-:CTX_W]) &&
                    aw_len == AXI_LEN_W'(RAY_BEATS) * AXI_LEN_W'(aw_head[PKT_COUNT_W-1:0])));

  a_beats :
  assert property (@(posedge clk) !rst_n || !w_valid || beat_held != '0);

  a_header :
  assert property (@(posedge clk) !rst_n || !w_valid || !first_beat ||
                   (header.ctx == beat_head[ENTRY_W-1-:CTX_W] &&
                    header.epoch == beat_head[PKT_COUNT_W] &&
                    header.count == 8'(beat_head[PKT_COUNT_W-1:0])));

  // Every publication follows an OKAY response of its context
  logic b_seen;
  logic b_seen_ctx;

  always_ff @(posedge clk) begin
    b_seen <= rst_n && b_valid;
    b_seen_ctx <= b_ctx;
  end

  a_publish_response :
  assert property (@(posedge clk) !rst_n || !publish_valid ||
                   (b_seen && publish_ctx == CTX_W'(b_seen_ctx)));

  // Reach two entries of each context in flight with one published
  c_interleaved :
  cover property (@(posedge clk) rst_n && open_held[0] >= 2 && open_held[1] >= 2 && publish_valid);

endmodule
