// Bin manager cover points
module bhr_bin_cover
  import bhr_pkg::*;
  import bhr_bin_pkg::*;
#(
    parameter  int DEPTH   = STORE_DEPTH_FULL,
    parameter  int SLOTS   = 3,
    localparam int INDEX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic     [SLOTS-1:0]                  release_valid,
    input logic     [SLOTS-1:0][PKT_COUNT_W-1:0] release_count,
    input reason_e  [SLOTS-1:0]                  release_reason,
    input logic     [INDEX_W:0]                  used,
    input logic                                  pkt_valid,
    input logic                                  pkt_ready,
    input pkt_ray_t                              pkt_data,
    input logic                                  aborted_valid,
    input logic                                  aborted_ready
);

  // Release causes of the cycle, one bit per reason, and the threshold releases by size
  logic [6:0] reason_seen;
  logic       threshold_8;
  logic       threshold_16;
  int         releases;

  always_comb begin
    reason_seen  = '0;
    threshold_8  = 1'b0;
    threshold_16 = 1'b0;
    releases     = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (release_valid[s]) begin
        reason_seen[release_reason[s]] = 1'b1;
        releases++;
        if (release_reason[s] == REASON_THRESHOLD && release_count[s] == PKT_COUNT_W'(8)) begin
          threshold_8 = 1'b1;
        end
        if (release_reason[s] == REASON_THRESHOLD && release_count[s] == PKT_COUNT_W'(16)) begin
          threshold_16 = 1'b1;
        end
      end
    end
  end

  bin_threshold_8 :
  cover property (@(posedge clk) disable iff (!rst_n) threshold_8);

  bin_threshold_16 :
  cover property (@(posedge clk) disable iff (!rst_n) threshold_16);

  bin_age :
  cover property (@(posedge clk) disable iff (!rst_n) reason_seen[REASON_AGE]);

  bin_watermark :
  cover property (@(posedge clk) disable iff (!rst_n) reason_seen[REASON_HWM]);

  bin_flush :
  cover property (@(posedge clk) disable iff (!rst_n) reason_seen[REASON_FLUSH]);

  bin_abort :
  cover property (@(posedge clk) disable iff (!rst_n) reason_seen[REASON_ABORT]);

  bin_commit :
  cover property (@(posedge clk) disable iff (!rst_n) reason_seen[REASON_COMMIT]);

  bin_conflict :
  cover property (@(posedge clk) disable iff (!rst_n) reason_seen[REASON_CONFLICT]);

  bin_two_releases :
  cover property (@(posedge clk) disable iff (!rst_n) releases >= 2);

  bin_store_full :
  cover property (@(posedge clk) disable iff (!rst_n) used == (INDEX_W + 1)'(DEPTH));

  bin_packet_16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && pkt_ready && pkt_data.sop && pkt_data.count == PKT_COUNT_W'(16));

  bin_packet_stall :
  cover property (@(posedge clk) disable iff (!rst_n) pkt_valid && !pkt_ready);

  bin_aborted_stall :
  cover property (@(posedge clk) disable iff (!rst_n) aborted_valid && !aborted_ready);

endmodule

bind bhr_bin bhr_bin_cover #(
    .DEPTH(DEPTH),
    .SLOTS(SLOTS)
) u_bin_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .release_valid (release_valid),
    .release_count (release_count),
    .release_reason(release_reason),
    .used          (used),
    .pkt_valid     (pkt.valid),
    .pkt_ready     (pkt.ready),
    .pkt_data      (pkt.data),
    .aborted_valid (aborted.valid),
    .aborted_ready (aborted.ready)
);
