// Packet admission into traversal slots
module bhr_sched_admit
  import bhr_pkg::*;
  import bhr_sched_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
           bhr_cfg_if.unit                          cfg,
           bhr_pkt_if.dst                           pkt,
           bhr_pipe_if.src                          world_ray_wr,
           bhr_pipe_if.src                          ray_wr,
           bhr_pipe_if.src                          slot_init,
    input  logic           [       1:0]             release_valid,
    input  logic           [       1:0][SLOT_W-1:0] release_slot,
    input  logic           [       1:0][ CTX_W-1:0] release_ctx,
    output logic                                    accepting,
    output logic                                    admit_valid,
    output logic           [SLOT_W-1:0]             admit_slot,
    output logic           [ CTX_W-1:0]             admit_ctx,
    output logic                                    admit_skip_proc,
    output step_t                                   admit_step,
    output push_t                                   push
);

  localparam int IN_USE_W = QUOTA_W + 1;
  localparam int ROOM_W = IN_USE_W + 1;
  localparam logic signed [ROOM_W-1:0] ROOM_MAX = ROOM_W'((1 << PKT_COUNT_W) - 1);
  localparam int FREE_COUNT_W = $clog2(NUM_SLOTS + 1);
  localparam int ORDER_DEPTH = 32;
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  // Fill the free-slot queue with every slot after reset, two a cycle, and admit nothing until then

  logic                                initializing;
  logic [      SLOT_W-1:0]             init_slot;
  logic [             1:0]             free_push_valid;
  logic [             1:0][SLOT_W-1:0] free_push_slot;
  logic                                slot_found;
  logic [      SLOT_W-1:0]             free_slot;
  logic [FREE_COUNT_W-1:0]             free_count;
  logic                                take_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      initializing <= 1'b1;
      init_slot    <= '0;
    end else if (initializing) begin
      init_slot <= init_slot + SLOT_W'(2);
      if (init_slot == SLOT_W'(NUM_SLOTS - 2)) initializing <= 1'b0;
    end
  end

  assign accepting = !initializing;

  always_comb begin
    if (initializing) begin
      free_push_valid = 2'b11;
      free_push_slot  = {init_slot + 1'b1, init_slot};
    end else begin
      free_push_valid = release_valid;
      free_push_slot  = release_slot;
    end
  end

  bhr_sched_queue #(
      .PORTS(2),
      .BANKS(2)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(free_push_valid),
      .push_slot (free_push_slot),
      .pop       (take_beat),
      .filled    (slot_found),
      .head      (free_slot),
      .count     (free_count)
  );

  // Count the slots each context holds until they are free again

  logic [    NUM_CTX-1:0][IN_USE_W-1:0] in_use;
  logic [    NUM_CTX-1:0][IN_USE_W-1:0] in_use_kept;
  logic [    NUM_CTX-1:0]               beat_of_ctx;
  logic [PKT_COUNT_W-1:0]               packet_left;
  logic [PKT_COUNT_W-1:0]               packet_left_next;
  logic [      CTX_W-1:0]               beat_ctx;

  assign beat_ctx  = pkt.data.ray.ctx;
  assign pkt.ready = rst_n && accepting && slot_found;
  assign take_beat = pkt.valid && pkt.ready;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      in_use_kept[c] = in_use[c];
      for (int r = 0; r < 2; r++) begin
        in_use_kept[c] = in_use_kept[c] - IN_USE_W'(release_valid[r] && release_ctx[r] == CTX_W'(c));
      end
      beat_of_ctx[c] = take_beat && beat_ctx == CTX_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        in_use[c] <= in_use_kept[c] + IN_USE_W'(beat_of_ctx[c]);
      end
    end
  end

  // Track the beats still to come of the packet being admitted
  always_comb begin
    packet_left_next = packet_left;
    if (take_beat) packet_left_next = pkt.data.sop ? pkt.data.count - 1'b1 : packet_left - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_left <= '0;
    end else begin
      packet_left <= packet_left_next;
    end
  end

  // Decide the offer of each context a cycle ahead, and keep it only while the offer is unchanged.
  // A packet larger than the quota is taken while its context holds no slot, or it would never fit.
  function automatic logic [PKT_COUNT_W-1:0] clamp_room(logic signed [ROOM_W-1:0] room);
    if (room < 0) return '0;
    if (room > ROOM_MAX) return PKT_COUNT_W'(ROOM_MAX);
    return PKT_COUNT_W'(room);
  endfunction

  logic [    NUM_CTX-1:0][    QUOTA_W-1:0] quota;
  logic [    NUM_CTX-1:0][PKT_COUNT_W-1:0] offered;
  logic [    NUM_CTX-1:0]                  fits;
  logic [PKT_COUNT_W-1:0]                  shared_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fits        <= '0;
      shared_room <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic signed [ROOM_W-1:0] left;
        logic                     holds_none;
        logic                     fits_now;
        logic                     fits_after_beat;
        left = ROOM_W'(quota[c]) - ROOM_W'(in_use_kept[c]);
        holds_none = in_use_kept[c] == '0 && quota[c] != '0;
        fits_now = pkt.head_count[c] != '0 &&
            (pkt.head_count[c] <= clamp_room(left) || holds_none) &&
            pkt.head_count[c] <= shared_room;
        fits_after_beat = pkt.head_count[c] != '0 && pkt.head_count[c] <= clamp_room(left - 1'b1) &&
            pkt.head_count[c] <= shared_room;
        // Pick between the outcomes of this cycle's beat, which arrives late
        fits[c] <= accepting && (beat_of_ctx[c] ? fits_after_beat : fits_now);
      end
      // The slots left free keep a spare for the beats of the next two cycles
      shared_room <= accepting ? clamp_room(
          ROOM_W'(free_count) - ROOM_W'(packet_left_next) - ROOM_W'(2)
      ) : '0;
    end
  end

  always_ff @(posedge clk) begin
    quota   <= cfg.global_cfg.quota;
    offered <= pkt.head_count;
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      pkt.take[c] = fits[c] && pkt.head_count[c] == offered[c];
    end
  end

  // Claim the slot, and write its state a cycle later from registers

  logic ray_skip_proc;

  assign ray_skip_proc = pkt.data.ray.flags[RAY_FLAG_SKIP_PROCEDURAL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_valid <= 1'b0;
    end else begin
      admit_valid <= take_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (take_beat) begin
      admit_slot <= free_slot;
      admit_ctx <= beat_ctx;
      admit_skip_proc <= ray_skip_proc;
      admit_step <= '{
          line: cfg.bank[beat_ctx][pkt.data.epoch].tlas_root,
          rest: '0,
          level: 1'b0,
          work: WORK_BOX,
          index: '0
      };
    end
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
      init_data.slot          <= free_slot;
      init_data.tag           <= pkt.data.ray.tag;
      init_data.ctx           <= beat_ctx;
      init_data.epoch         <= pkt.data.epoch;
      init_data.flags         <= pkt.data.ray.flags;
      init_data.tmin          <= pkt.data.ray.tmin;
      init_data.tmax          <= pkt.data.ray.tmax;
      world_data.slot         <= free_slot;
      world_data.ray.mask     <= pkt.data.ray.mask;
      world_data.ray.flags    <= pkt.data.ray.flags;
      world_data.ray.tmin     <= pkt.data.ray.tmin;
      world_data.ray.dir      <= pkt.data.ray.dir;
      world_data.ray.org      <= pkt.data.ray.org;
      world_data.ray.ray_time <= pkt.data.ray.ray_time;
      setup_slot              <= free_slot;
      setup_org               <= pkt.data.ray.org;
      setup_dir               <= pkt.data.ray.dir;
      setup_tmin              <= pkt.data.ray.tmin;
      setup_flags             <= pkt.data.ray.flags;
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
  logic                     root_bank;
  logic                     order_ready;
  logic                     order_valid;
  logic                     order_bank;

  // The queue is deeper than the setup pipeline, so its occupancy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ORDER_COUNT_W-1:0] order_count;
  logic [ORDER_COUNT_W-1:0] order_free;
  /* verilator lint_on UNUSEDSIGNAL */

  assign root_bank = cfg.bank[beat_ctx][pkt.data.epoch].tlas_root[0];

  bhr_fifo #(
      .T    (logic),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_beat),
      .in_ready (order_ready),
      .in_data  (root_bank),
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
    push.fault  = 1'b0;
  end

endmodule
