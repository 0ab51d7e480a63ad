// Lint harness of the bin manager
module bhr_bin_lint
  import bhr_pkg::*;
#(
    parameter int BUILD_SELECT = 0,
    parameter int DEPTH = store_depth(build_e'(BUILD_SELECT)),
    parameter int BINS = num_bins(build_e'(BUILD_SELECT)),
    parameter int RELEASES = releases_per_cycle(build_e'(BUILD_SELECT))
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       ray_valid,
    output logic                                       ray_ready,
    input  keyed_ray_t                                 ray_data,
    output logic                                       pkt_valid,
    input  logic                                       pkt_ready,
    output pkt_ray_t                                   pkt_data,
    output logic        [NUM_CTX-1:0][PKT_COUNT_W-1:0] head_count,
    input  logic        [NUM_CTX-1:0]                  take,
    output logic                                       aborted_valid,
    input  logic                                       aborted_ready,
    output hit_t                                       aborted_data,
    input  ctx_cfg_t    [NUM_CTX-1:0][            1:0] bank,
    input  global_cfg_t                                global_cfg,
    input  logic        [NUM_CTX-1:0]                  epoch,
    input  logic        [NUM_CTX-1:0]                  ctx_abort,
    input  logic        [NUM_CTX-1:0]                  flush,
    input  logic        [NUM_CTX-1:0]                  commit,
    output logic                                       store_valid,
    output logic        [  CTX_W-1:0]                  store_ctx,
    output logic        [NUM_CTX-1:0]                  flush_busy,
    output logic                                       store_init_done,
    output logic                                       perf_packet,
    output logic                                       perf_age_release
);

  bhr_vr_if #(.T(keyed_ray_t)) ray_in ();
  bhr_vr_if #(.T(hit_t)) aborted ();
  bhr_pkt_if pkt ();
  bhr_cfg_if cfg ();
  bhr_evt_if evt ();

  assign ray_in.valid     = ray_valid;
  assign ray_in.data      = ray_data;
  assign ray_ready        = ray_in.ready;
  assign pkt_valid        = pkt.valid;
  assign pkt.ready        = pkt_ready;
  assign pkt_data         = pkt.data;
  assign head_count       = pkt.head_count;
  assign pkt.take         = take;
  assign aborted_valid    = aborted.valid;
  assign aborted.ready    = aborted_ready;
  assign aborted_data     = aborted.data;
  assign cfg.bank         = bank;
  assign cfg.global_cfg   = global_cfg;
  assign cfg.epoch        = epoch;
  assign cfg.abort        = ctx_abort;
  assign cfg.flush        = flush;
  assign cfg.commit       = commit;
  assign cfg.ring         = '0;
  assign cfg.init_done    = '1;
  assign cfg.ring_rptr    = '0;
  assign store_valid      = evt.store_valid;
  assign store_ctx        = evt.store_ctx;
  assign flush_busy       = evt.flush_busy;
  assign store_init_done  = evt.store_init_done;
  assign perf_packet      = evt.perf_packet;
  assign perf_age_release = evt.perf_age_release;

  bhr_bin #(
      .BUILD   (build_e'(BUILD_SELECT)),
      .DEPTH   (DEPTH),
      .BINS    (BINS),
      .RELEASES(RELEASES)
  ) u_bin (
      .clk    (clk),
      .rst_n  (rst_n),
      .ray_in (ray_in),
      .pkt    (pkt),
      .aborted(aborted),
      .cfg    (cfg),
      .evt    (evt)
  );

endmodule
