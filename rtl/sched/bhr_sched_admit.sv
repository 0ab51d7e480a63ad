// Packet admission into traversal slots
module bhr_sched_admit
  import bhr_pkg::*;
  import bhr_sched_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
           bhr_cfg_if.unit                 cfg,
           bhr_pkt_if.dst                  pkt,
           bhr_pipe_if.src                 world_ray_wr,
           bhr_pipe_if.src                 ray_wr,
           bhr_pipe_if.src                 slot_init,
    input  logic           [NUM_SLOTS-1:0] free_slots,
    input  logic           [  NUM_CTX-1:0] release_ctx_a,
    input  logic           [  NUM_CTX-1:0] release_ctx_b,
    output logic                           admit_valid,
    output logic           [   SLOT_W-1:0] admit_slot,
    output logic           [    CTX_W-1:0] admit_ctx,
    output logic                           admit_skip_proc,
    output step_t                          admit_step,
    output push_t                          push
);

  localparam int IN_USE_W = QUOTA_W + 1;
  localparam int ORDER_DEPTH = 32;
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  // Pick the lowest free slot

  logic              slot_found;
  logic [SLOT_W-1:0] free_slot;

  always_comb begin
    slot_found = 1'b0;
    free_slot  = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (free_slots[s]) begin
        slot_found = 1'b1;
        free_slot  = SLOT_W'(s);
      end
    end
  end

  // Count the slots each context holds until they are free again

  logic [    NUM_CTX-1:0][IN_USE_W-1:0] in_use;
  logic [     IN_USE_W:0]               in_use_total;
  logic [PKT_COUNT_W-1:0]               packet_left;
  logic                                 take_beat;
  logic [      CTX_W-1:0]               beat_ctx;

  assign beat_ctx  = pkt.data.ray.ctx;
  assign pkt.ready = rst_n && slot_found;
  assign take_beat = pkt.valid && pkt.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        in_use[c] <= in_use[c] + IN_USE_W'(take_beat && beat_ctx == CTX_W'(c)) -
            IN_USE_W'(release_ctx_a[c]) - IN_USE_W'(release_ctx_b[c]);
      end
    end
  end

  always_comb begin
    in_use_total = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      in_use_total = in_use_total + (IN_USE_W + 1)'(in_use[c]);
    end
  end

  // Track the beats still to come of the packet being admitted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_left <= '0;
    end else if (take_beat) begin
      packet_left <= pkt.data.sop ? pkt.data.count - 1'b1 : packet_left - 1'b1;
    end
  end

  // Offer room for a whole packet within the context's quota and the free slots
  logic [IN_USE_W:0] free_total;

  always_comb begin
    logic [IN_USE_W:0] promised;
    promised   = (IN_USE_W + 1)'(packet_left) + (IN_USE_W + 1)'(take_beat);
    free_total = (IN_USE_W + 1)'(NUM_SLOTS) - in_use_total;
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [IN_USE_W:0] held;
      held = (IN_USE_W + 1)'(in_use[c]) + (IN_USE_W + 1)'(take_beat && beat_ctx == CTX_W'(c));
      pkt.take[c] = pkt.head_count[c] != '0 &&
          held + (IN_USE_W + 1)'(pkt.head_count[c]) <=
          (IN_USE_W + 1)'(cfg.global_cfg.quota[c]) &&
          free_total >= promised + (IN_USE_W + 1)'(pkt.head_count[c]);
    end
  end

  // Claim the slot and start from the TLAS root of the ray's bank

  assign admit_valid     = take_beat;
  assign admit_slot      = free_slot;
  assign admit_ctx       = beat_ctx;
  assign admit_skip_proc = pkt.data.ray.flags[RAY_FLAG_SKIP_PROCEDURAL];

  always_comb begin
    admit_step       = '0;
    admit_step.line  = cfg.bank[beat_ctx][pkt.data.epoch].tlas_root;
    admit_step.level = 1'b0;
    admit_step.work  = WORK_BOX;
  end

  // Hand the ray to the hit unit, the instance transformer and the ray setup

  logic                       init_valid;
  slot_init_t                 init_data;
  logic                       world_valid;
  world_ray_wr_t              world_data;
  logic                       setup_valid;
  logic          [SLOT_W-1:0] setup_slot;
  vec3_t                      setup_org;
  vec3_t                      setup_dir;
  fp32_t                      setup_tmin;
  logic          [       7:0] setup_flags;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_valid  <= 1'b0;
      world_valid <= 1'b0;
      setup_valid <= 1'b0;
    end else begin
      init_valid  <= take_beat;
      world_valid <= take_beat;
      setup_valid <= take_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (take_beat) begin
      init_data.slot       <= free_slot;
      init_data.tag        <= pkt.data.ray.tag;
      init_data.ctx        <= beat_ctx;
      init_data.epoch      <= pkt.data.epoch;
      init_data.flags      <= pkt.data.ray.flags;
      init_data.tmin       <= pkt.data.ray.tmin;
      init_data.tmax       <= pkt.data.ray.tmax;
      world_data.slot      <= free_slot;
      world_data.ray.mask  <= pkt.data.ray.mask;
      world_data.ray.flags <= pkt.data.ray.flags;
      world_data.ray.tmin  <= pkt.data.ray.tmin;
      world_data.ray.dir   <= pkt.data.ray.dir;
      world_data.ray.org   <= pkt.data.ray.org;
      setup_slot           <= free_slot;
      setup_org            <= pkt.data.ray.org;
      setup_dir            <= pkt.data.ray.dir;
      setup_tmin           <= pkt.data.ray.tmin;
      setup_flags          <= pkt.data.ray.flags;
    end
  end

  assign slot_init.valid    = init_valid;
  assign slot_init.data     = init_data;
  assign world_ray_wr.valid = world_valid;
  assign world_ray_wr.data  = world_data;

  logic          setup_out_valid;
  ray_setup_wr_t setup_out;

  bhr_ray_setup u_setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (setup_valid),
      .in_slot      (setup_slot),
      .in_org       (setup_org),
      .in_dir       (setup_dir),
      .in_tmin      (setup_tmin),
      .in_ray_flags (setup_flags),
      .in_inst_id   (INST_NONE),
      .in_inst_flags(8'h00),
      .out_valid    (setup_out_valid),
      .out_data     (setup_out)
  );

  assign ray_wr.valid = setup_out_valid;
  assign ray_wr.data  = setup_out;

  // Keep the root bank of each ray in step with the setup, which never reorders
  logic                     order_ready;
  logic                     order_valid;
  logic                     order_bank;

  // The queue is deeper than the setup pipeline, so its occupancy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ORDER_COUNT_W-1:0] order_count;
  logic [ORDER_COUNT_W-1:0] order_free;
  /* verilator lint_on UNUSEDSIGNAL */

  bhr_fifo #(
      .T    (logic),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_beat),
      .in_ready (order_ready),
      .in_data  (admit_step.line[0]),
      .out_valid(order_valid),
      .out_ready(setup_out_valid),
      .out_data (order_bank),
      .count    (order_count),
      .free     (order_free)
  );

  // Enter the box queue of the root's bank once the world ray RAMs hold the ray
  always_comb begin
    push        = '0;
    push.valid  = setup_out_valid;
    push.target = order_bank ? QUEUE_BOX1 : QUEUE_BOX0;
    push.slot   = setup_out.slot;
  end

endmodule
