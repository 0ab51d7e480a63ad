// Release chain proof harness
module bhr_bin_chain_proof
  import bhr_pkg::*;
  import bhr_bin_pkg::*;
#(
    parameter  int DEPTH    = 4,
    parameter  int BINS     = 2,
    parameter  int RELEASES = 1,
    localparam int INDEX_W  = $clog2(DEPTH),
    localparam int LIST_W   = $clog2(2 * BINS),
    localparam int SLOTS    = RELEASES + 1
) (
    input logic clk,
    input logic rst_n,

    input logic               append_valid,
    input logic [INDEX_W-1:0] append_entry,
    input logic [INDEX_W-1:0] append_next,

    input logic [SLOTS-1:0]                  release_valid,
    input logic [SLOTS-1:0][      CTX_W-1:0] release_ctx,
    input logic [SLOTS-1:0][    INDEX_W-1:0] release_head,
    input logic [SLOTS-1:0][    INDEX_W-1:0] release_tail,
    input logic [SLOTS-1:0][PKT_COUNT_W-1:0] release_count,
    input logic [SLOTS-1:0][     LIST_W-1:0] release_list,

    input logic [NUM_CTX-1:0] abort,
    input logic               intake_wait,

    output logic                read_valid,
    output logic  [INDEX_W-1:0] read_entry,
    input  word_t               read_word,

    output logic     [NUM_CTX-1:0][PKT_COUNT_W-1:0] head_count,
    input  logic     [NUM_CTX-1:0]                  take,
    output logic                                    pkt_valid,
    input  logic                                    pkt_ready,
    output pkt_ray_t                                pkt_data,

    output logic aborted_valid,
    input  logic aborted_ready,
    output hit_t aborted_data,

    output logic               decide,
    output logic [  CTX_W-1:0] decide_ctx,
    output logic [INDEX_W-1:0] decide_entry,
    output logic               decide_sop,

    output logic [SLOTS-1:0] link_release,
    output logic [SLOTS-1:0] link_join,

    output logic perf_packet
);

  // Small sizes keep the link arrays of the proof short
  bhr_bin_chain #(
      .DEPTH   (DEPTH),
      .BINS    (BINS),
      .RELEASES(RELEASES)
  ) u_chain (
      .clk          (clk),
      .rst_n        (rst_n),
      .append_valid (append_valid),
      .append_entry (append_entry),
      .append_next  (append_next),
      .release_valid(release_valid),
      .release_ctx  (release_ctx),
      .release_head (release_head),
      .release_tail (release_tail),
      .release_count(release_count),
      .release_list (release_list),
      .abort        (abort),
      .intake_wait  (intake_wait),
      .read_valid   (read_valid),
      .read_entry   (read_entry),
      .read_word    (read_word),
      .head_count   (head_count),
      .take         (take),
      .pkt_valid    (pkt_valid),
      .pkt_ready    (pkt_ready),
      .pkt_data     (pkt_data),
      .aborted_valid(aborted_valid),
      .aborted_ready(aborted_ready),
      .aborted_data (aborted_data),
      .decide       (decide),
      .decide_ctx   (decide_ctx),
      .decide_entry (decide_entry),
      .decide_sop   (decide_sop),
      .link_release (link_release),
      .link_join    (link_join),
      .perf_packet  (perf_packet)
  );

endmodule
