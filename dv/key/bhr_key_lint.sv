// Lint harness of the intake and key generator, both builds
module bhr_key_lint
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ray intake
    input  logic [1:0] ray_valid,
    output logic [1:0] ray_ready,
    input  ray_t       ray_data,

    // Keyed rays and invalid results
    output logic       [1:0] keyed_valid,
    input  logic       [1:0] keyed_ready,
    output keyed_ray_t [1:0] keyed_data,
    output logic       [1:0] invalid_valid,
    input  logic       [1:0] invalid_ready,
    output hit_t       [1:0] invalid_data,

    // Configuration
    input ctx_cfg_t [NUM_CTX-1:0][1:0] bank,
    input logic     [NUM_CTX-1:0]      epoch,
    input logic     [NUM_CTX-1:0]      init_done,

    // Events
    output logic [1:0]            accept_valid,
    output logic [1:0][CTX_W-1:0] accept_ctx,
    output logic [1:0]            accept_epoch,
    output logic [1:0]            perf_intake_stall
);

  for (genvar b = 0; b < 2; b++) begin : g_build
    bhr_vr_if #(.T(ray_t)) ray_in ();
    bhr_vr_if #(.T(keyed_ray_t)) keyed_out ();
    bhr_vr_if #(.T(hit_t)) invalid_out ();
    bhr_cfg_if cfg ();
    bhr_evt_if evt ();

    assign ray_in.valid = ray_valid[b];
    assign ray_in.data = ray_data;
    assign ray_ready[b] = ray_in.ready;
    assign keyed_valid[b] = keyed_out.valid;
    assign keyed_out.ready = keyed_ready[b];
    assign keyed_data[b] = keyed_out.data;
    assign invalid_valid[b] = invalid_out.valid;
    assign invalid_out.ready = invalid_ready[b];
    assign invalid_data[b] = invalid_out.data;

    assign cfg.bank = bank;
    assign cfg.epoch = epoch;
    assign cfg.init_done = init_done;
    assign cfg.ring = '0;
    assign cfg.global_cfg = '0;
    assign cfg.abort = '0;
    assign cfg.flush = '0;
    assign cfg.commit = '0;
    assign cfg.ring_rptr = '0;

    assign accept_valid[b] = evt.accept_valid;
    assign accept_ctx[b] = evt.accept_ctx;
    assign accept_epoch[b] = evt.accept_epoch;
    assign perf_intake_stall[b] = evt.perf_intake_stall;

    bhr_key #(
        .BUILD(build_e'(b))
    ) u_key (
        .clk(clk),
        .rst_n(rst_n),
        .ray_in(ray_in.dst),
        .keyed_out(keyed_out.src),
        .invalid_out(invalid_out.src),
        .cfg(cfg.unit),
        .evt(evt.key)
    );
  end

endmodule
