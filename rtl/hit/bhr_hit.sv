// Hit unit
module bhr_hit
  import bhr_pkg::*;
  import bhr_hit_pkg::*;
#(
    parameter build_e BUILD = BUILD_FULL,
    parameter int TRI_LATENCY = TRI_LAT
) (
    input logic clk,
    input logic rst_n,

    // Hit return
    output logic             hit_valid,
    input  logic             hit_ready,
    output logic [HIT_W-1:0] hit_data,

    // Candidates and verdicts
    output logic                 cand_valid,
    input  logic                 cand_ready,
    output logic [   CAND_W-1:0] cand_data,
    input  logic                 verdict_valid,
    output logic                 verdict_ready,
    input  logic [VERDICT_W-1:0] verdict_data,

    // Results of the intake, the drain and the packet writer
    bhr_vr_if.dst invalid_res,
    bhr_vr_if.dst aborted_res,
    bhr_vr_if.dst fault_res,

    // Traversal
    bhr_pipe_if.dst slot_init,
    bhr_pipe_if.dst tri_res,
    output logic    tri_hold,
    bhr_pipe_if.dst proc_req,
    bhr_pipe_if.dst finish,
    bhr_pipe_if.src leaf_done,
    bhr_pipe_if.src slot_free,
    output fp32_t closest_t[NUM_SLOTS],

    bhr_cfg_if.unit cfg,
    bhr_evt_if.hit  evt
);

  localparam bit TRAVERSAL = (BUILD == BUILD_FULL);

  logic [NUM_SOURCES-1:0]             source_valid;
  logic [NUM_SOURCES-1:0]             source_ready;
  hit_t [NUM_SOURCES-1:0]             source_data;
  logic [NUM_SOURCES-1:0][SLOT_W-1:0] source_slot;
  logic                               port_valid;
  hit_t                               port_result;
  logic                               taken;
  logic [   SOURCE_W-1:0]             taken_source;
  logic [     SLOT_W-1:0]             taken_slot;
  logic                               trav_valid;
  logic                               trav_ready;
  hit_t                               trav_data;
  logic [     SLOT_W-1:0]             trav_slot;

  // Return arbiter
  assign source_valid[SOURCE_INVALID] = invalid_res.valid;
  assign source_data[SOURCE_INVALID] = invalid_res.data;
  assign source_slot[SOURCE_INVALID] = '0;
  assign invalid_res.ready = source_ready[SOURCE_INVALID];

  assign source_valid[SOURCE_ABORTED] = aborted_res.valid;
  assign source_data[SOURCE_ABORTED] = aborted_res.data;
  assign source_slot[SOURCE_ABORTED] = '0;
  assign aborted_res.ready = source_ready[SOURCE_ABORTED];

  assign source_valid[SOURCE_FAULT] = fault_res.valid;
  assign source_data[SOURCE_FAULT] = fault_res.data;
  assign source_slot[SOURCE_FAULT] = '0;
  assign fault_res.ready = source_ready[SOURCE_FAULT];

  assign source_valid[SOURCE_TRAVERSAL] = trav_valid;
  assign source_data[SOURCE_TRAVERSAL] = trav_data;
  assign source_slot[SOURCE_TRAVERSAL] = trav_slot;
  assign trav_ready = source_ready[SOURCE_TRAVERSAL];

  bhr_hit_arb #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .source_valid(source_valid),
      .source_ready(source_ready),
      .source_data (source_data),
      .source_slot (source_slot),
      .hit_valid   (port_valid),
      .hit_ready   (hit_ready),
      .hit_data    (port_result),
      .taken       (taken),
      .taken_source(taken_source),
      .taken_slot  (taken_slot)
  );

  // Keep the port closed while in reset
  assign hit_valid = rst_n && port_valid;
  assign hit_data = port_result;

  // Count the ray out a cycle after the handshake, which keeps hit_ready off the counters
  logic retire_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_q <= 1'b0;
    end else begin
      retire_q <= taken;
    end
  end

  assign evt.retire_valid = rst_n && retire_q;

  always_ff @(posedge clk) begin
    if (taken) begin
      evt.retire_ctx   <= port_result.ctx;
      evt.retire_epoch <= port_result.epoch;
    end
  end

  // Report every INVALID result taken from the key generator a cycle late, off the arbiter's paths
  logic invalid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      invalid_q <= 1'b0;
    end else begin
      invalid_q <= invalid_res.valid && invalid_res.ready;
    end
  end

  assign evt.invalid_valid = rst_n && invalid_q;

  always_ff @(posedge clk) begin
    if (invalid_res.valid && invalid_res.ready) begin
      evt.invalid_ctx <= invalid_res.data.ctx;
    end
  end

  if (TRAVERSAL) begin : g_traversal
    logic                          open;
    cand_t                         cand_out;
    logic                          update_valid;
    logic          [   SLOT_W-1:0] update_slot;
    verdict_kind_e                 update_kind;
    fp32_t                         update_t;
    logic                          update_proc;
    hit_entry_t                    cand_tri;
    proc_entry_t                   cand_proc;
    fp32_t                         cand_tmin;
    logic                          queue_valid;
    logic          [   SLOT_W-1:0] queue_slot;
    logic                          abort_valid;
    logic          [   SLOT_W-1:0] abort_slot;
    logic                          read_valid;
    logic          [   SLOT_W-1:0] read_slot;
    logic                          init_q_valid;
    slot_init_t                    init_q_data;
    logic                          tri_q_valid;
    tri_res_t                      tri_q_data;
    logic                          proc_q_valid;
    proc_req_t                     proc_q_data;
    logic                          finish_q_valid;
    finish_t                       finish_q_data;
    hit_entry_t                    read_entry;
    logic          [NUM_SLOTS-1:0] has_hit;
    logic          [NUM_SLOTS-1:0] aborted;
    logic                          free_valid;
    logic          [   SLOT_W-1:0] free_slot;
    logic                          trav_taken;
    logic                          release_wait;

    // Open the verdict port once every context has finished its initialization
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open <= 1'b0;
      end else begin
        open <= (cfg.init_done == '1);
      end
    end

    // Register the traversal inputs, which keeps the slot decodes and the closest-t select off the
    // other units' output paths
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        init_q_valid   <= 1'b0;
        tri_q_valid    <= 1'b0;
        proc_q_valid   <= 1'b0;
        finish_q_valid <= 1'b0;
      end else begin
        init_q_valid   <= slot_init.valid;
        tri_q_valid    <= tri_res.valid;
        proc_q_valid   <= proc_req.valid;
        finish_q_valid <= finish.valid;
      end
    end

    always_ff @(posedge clk) begin
      init_q_data   <= slot_init.data;
      tri_q_data    <= tri_res.data;
      proc_q_data   <= proc_req.data;
      finish_q_data <= finish.data;
    end

    assign cand_data  = cand_out;
    assign trav_taken = taken && (taken_source == SOURCE_W'(SOURCE_TRAVERSAL));

    bhr_hit_update u_update (
        .clk             (clk),
        .rst_n           (rst_n),
        .init_valid      (init_q_valid),
        .init_data       (init_q_data),
        .tri_valid       (tri_q_valid),
        .tri_data        (tri_q_data),
        .verdict_valid   (update_valid),
        .verdict_slot    (update_slot),
        .verdict_kind    (update_kind),
        .verdict_distance(update_t),
        .verdict_proc    (update_proc),
        .cand_tri        (cand_tri),
        .cand_proc       (cand_proc),
        .cand_tmin       (cand_tmin),
        .queue_valid     (queue_valid),
        .queue_slot      (queue_slot),
        .abort_valid     (abort_valid),
        .abort_slot      (abort_slot),
        .result_read     (read_valid),
        .result_slot     (read_slot),
        .result_entry    (read_entry),
        .leaf_valid      (leaf_done.valid),
        .leaf_data       (leaf_done.data),
        .has_hit         (has_hit),
        .closest_t       (closest_t)
    );

    bhr_hit_cand #(
        .TRI_LATENCY(TRI_LATENCY)
    ) u_cand (
        .clk          (clk),
        .rst_n        (rst_n),
        .init_valid   (init_q_valid),
        .init_data    (init_q_data),
        .tri_valid    (tri_q_valid),
        .tri_data     (tri_q_data),
        .tri_hold     (tri_hold),
        .queue_valid  (queue_valid),
        .queue_slot   (queue_slot),
        .proc_valid   (proc_q_valid),
        .proc_data    (proc_q_data),
        .open         (rst_n && open),
        .ctx_abort    (cfg.abort),
        .cand_valid   (cand_valid),
        .cand_ready   (cand_ready),
        .cand_data    (cand_out),
        .verdict_valid(verdict_valid),
        .verdict_ready(verdict_ready),
        .verdict_data (verdict_t'(verdict_data)),
        .update_valid (update_valid),
        .update_slot  (update_slot),
        .update_kind  (update_kind),
        .update_t     (update_t),
        .update_proc  (update_proc),
        .cand_tri     (cand_tri),
        .cand_proc    (cand_proc),
        .cand_tmin    (cand_tmin),
        .abort_valid  (abort_valid),
        .abort_slot   (abort_slot),
        .taken_valid  (trav_taken),
        .taken_slot   (taken_slot),
        .aborted      (aborted),
        .free_valid   (free_valid),
        .free_slot    (free_slot),
        .release_wait (release_wait)
    );

    assign slot_free.valid = free_valid;
    assign slot_free.data  = free_slot;

    bhr_hit_result u_result (
        .clk         (clk),
        .rst_n       (rst_n),
        .init_valid  (init_q_valid),
        .init_data   (init_q_data),
        .finish_valid(finish_q_valid),
        .finish_data (finish_q_data),
        .has_hit     (has_hit),
        .aborted     (aborted),
        .read_stall  (release_wait),
        .read_valid  (read_valid),
        .read_slot   (read_slot),
        .read_entry  (read_entry),
        .result_valid(trav_valid),
        .result_ready(trav_ready),
        .result_data (trav_data),
        .result_slot (trav_slot)
    );
  end else begin : g_sort_only
    logic unused_traversal;

    // The traversal side is absent, and its ports stay idle
    assign trav_valid = 1'b0;
    assign trav_data = '0;
    assign trav_slot = '0;
    assign cand_valid = 1'b0;
    assign cand_data = '0;
    assign verdict_ready = 1'b0;
    assign tri_hold = 1'b0;
    assign leaf_done.valid = 1'b0;
    assign leaf_done.data = '0;
    assign slot_free.valid = 1'b0;
    assign slot_free.data = '0;

    for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_closest
      assign closest_t[slot] = FP_POS_ZERO;
    end

    assign unused_traversal = ^{
            trav_ready,
            taken_source,
            taken_slot,
            cand_ready,
            verdict_valid,
            verdict_data,
            slot_init.valid,
            slot_init.data,
            tri_res.valid,
            tri_res.data,
            proc_req.valid,
            proc_req.data,
            finish.valid,
            finish.data,
            cfg.init_done,
            cfg.abort
          };
  end

endmodule
