// Bin manager proof harness
module bhr_bin_formal
  import bhr_pkg::*;
  import bhr_bin_pkg::*;
#(
    parameter  int DEPTH    = 4,
    parameter  int BINS     = 2,
    parameter  int RELEASES = 1,
    localparam int SEQ_W    = 5
) (
    input logic clk,
    input logic rst_n,

    // Ray source
    input logic                  in_valid,
    input logic                  in_ctx,
    input logic [$clog2(BINS):0] in_bin,

    // Drain
    input logic [NUM_CTX-1:0] take,
    input logic               pkt_ready,
    input logic               aborted_ready,

    // Context manager
    input logic [NUM_CTX-1:0] flush,
    input logic [NUM_CTX-1:0] commit,
    input logic [        1:0] threshold16,
    input logic [        2:0] age_limit,
    input logic [        3:0] store_hwm
);

  typedef logic [SEQ_W-1:0] seq_t;

  bhr_vr_if #(.T(keyed_ray_t)) ray_in ();
  bhr_pkt_if pkt ();
  bhr_vr_if #(.T(hit_t)) aborted ();
  bhr_cfg_if cfg ();
  bhr_evt_if evt ();

  // Proofs start from the declared value, which Yosys honours
  // verilator lint_off PROCASSINIT
  logic                     started = 1'b0;
  // verilator lint_on PROCASSINIT

  logic       [NUM_CTX-1:0] epoch;
  seq_t                     arrivals;
  keyed_ray_t               offered;
  logic                     accepted;
  logic                     packet_beat;
  logic                     aborted_beat;

  bhr_bin #(
      .DEPTH   (DEPTH),
      .BINS    (BINS),
      .RELEASES(RELEASES)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .ray_in (ray_in),
      .pkt    (pkt),
      .aborted(aborted),
      .cfg    (cfg),
      .evt    (evt)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Rays of contexts 0 and 1, tagged with their arrival number and stamped with their context's epoch
  always_comb begin
    offered         = '0;
    offered.ray.ctx = CTX_W'(in_ctx);
    offered.ray.tag = TAG_W'(arrivals);
    offered.bin     = BIN_W'(in_bin);
    offered.epoch   = epoch[in_ctx];
  end

  assign ray_in.valid = in_valid;
  assign ray_in.data  = offered;
  assign accepted     = ray_in.valid && ray_in.ready;
  assign packet_beat  = pkt.valid && pkt.ready;
  assign aborted_beat = aborted.valid && aborted.ready;

  always_comb if (rst_n) assume (in_bin < ($clog2(BINS) + 1)'(BINS));

  // One bank setting for every context and epoch, held from reset
  always_comb begin
    cfg.bank       = '0;
    cfg.global_cfg = '0;
    cfg.ring       = '0;
    cfg.init_done  = '1;
    cfg.ring_rptr  = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int e = 0; e < 2; e++) begin
        cfg.bank[c][e].threshold16 = threshold16;
        cfg.bank[c][e].age_limit   = AGE_W'(age_limit) + AGE_W'(1);
      end
    end
    cfg.global_cfg.store_hwm = (STORE_IDX_W + 1)'(store_hwm);
    cfg.epoch = epoch;
    cfg.abort = '0;
    cfg.flush = flush;
    cfg.commit = commit;
  end

  logic [1:0] threshold_q;
  logic [2:0] age_q;
  logic [3:0] hwm_q;
  always_ff @(posedge clk) begin
    threshold_q <= threshold16;
    age_q       <= age_limit;
    hwm_q       <= store_hwm;
  end
  always_comb
    if (started) assume (threshold16 == threshold_q && age_limit == age_q && store_hwm == hwm_q);
  always_comb assume (store_hwm <= 4'(DEPTH) && store_hwm != '0);

  // Hold an offered ray until it is taken
  logic offer_q;
  logic ctx_q;
  logic [$clog2(BINS):0] bin_q;
  always_ff @(posedge clk) begin
    offer_q <= rst_n && in_valid && !ray_in.ready;
    ctx_q   <= in_ctx;
    bin_q   <= in_bin;
  end
  always_comb if (rst_n && offer_q) assume (in_valid && in_ctx == ctx_q && in_bin == bin_q);

  // Rays in flight per context and epoch, to gate the commits
  logic [1:0][1:0][SEQ_W-1:0] held;
  logic [1:0][1:0] arrive;
  logic [1:0][1:0] leave;
  always_comb begin
    arrive = '0;
    leave  = '0;
    if (accepted) arrive[in_ctx][epoch[in_ctx]] = 1'b1;
    if (packet_beat) leave[pkt.data.ray.ctx[0]][pkt.data.epoch] = 1'b1;
    if (aborted_beat) leave[aborted.data.ctx[0]][aborted.data.epoch] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrivals <= '0;
      epoch    <= '0;
      held     <= '0;
    end else begin
      arrivals <= arrivals + SEQ_W'(accepted);
      for (int c = 0; c < 2; c++) begin
        if (commit[c]) epoch[c] <= !epoch[c];
        for (int e = 0; e < 2; e++) begin
          held[c][e] <= held[c][e] + SEQ_W'(arrive[c][e]) - SEQ_W'(leave[c][e]);
        end
      end
    end
  end

  // A commit fires with the old epoch, only for contexts 0 and 1, and only when the bank it
  // reopens holds no ray. No ray of the context is offered in that cycle.
  always_comb begin
    assume (flush[NUM_CTX-1:2] == '0 && commit[NUM_CTX-1:2] == '0);
    for (int c = 0; c < 2; c++) begin
      if (commit[c]) assume (held[c][!epoch[c]] == '0 && !(in_valid && in_ctx == 1'(c)));
    end
  end

  // Keep the run within the arrival numbers
  always_comb if (rst_n) assume (arrivals != '1 || !in_valid);

  bhr_bin_formal_check #(
      .SEQ_W(SEQ_W)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .accepted     (accepted),
      .arrival      (arrivals),
      .arrival_ctx  (offered.ray.ctx),
      .arrival_epoch(offered.epoch),
      .arrival_bin  (offered.bin),
      .packet_beat  (packet_beat),
      .pkt          (pkt.data),
      .aborted_beat (aborted_beat),
      .aborted      (aborted.data)
  );

  // Reach a ray taken, a packet, a packet of two rays and a packet of the second epoch
  c_accepted :
  cover property (@(posedge clk) rst_n && accepted);

  c_packet :
  cover property (@(posedge clk) rst_n && packet_beat);

  c_long_packet :
  cover property (@(posedge clk) rst_n && packet_beat && pkt.data.eop && !pkt.data.sop);

  c_second_epoch :
  cover property (@(posedge clk) rst_n && packet_beat && pkt.data.epoch);

endmodule
