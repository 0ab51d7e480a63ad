// Bin manager ray and packet checks for proofs
module bhr_bin_formal_check
  import bhr_pkg::*;
#(
    parameter int SEQ_W = 6
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 accepted,
    input logic     [SEQ_W-1:0] arrival,
    input logic     [CTX_W-1:0] arrival_ctx,
    input logic                 arrival_epoch,
    input logic     [BIN_W-1:0] arrival_bin,
    input logic                 packet_beat,
    input pkt_ray_t             pkt,
    input logic                 aborted_beat,
    input hit_t                 aborted
);

  localparam int RAYS = 2 ** SEQ_W;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic             epoch;
    logic [BIN_W-1:0] bin;
  } list_t;

  list_t             list_of       [RAYS];
  logic  [ RAYS-1:0] arrived;
  logic  [ RAYS-1:0] left;
  logic              in_packet;
  list_t             packet_list;

  logic  [SEQ_W-1:0] pkt_seq;
  logic  [SEQ_W-1:0] aborted_seq;
  list_t             pkt_list;
  logic              pkt_known;
  logic              pkt_first;
  logic              aborted_known;
  logic              aborted_first;

  assign pkt_seq     = pkt.ray.tag[SEQ_W-1:0];
  assign aborted_seq = aborted.tag[SEQ_W-1:0];
  assign pkt_list    = '{ctx: pkt.ray.ctx, epoch: pkt.epoch, bin: pkt.bin};

  // A leaving ray arrived, has not left, and every earlier ray of its list has left
  always_comb begin
    pkt_known     = arrived[pkt_seq] && !left[pkt_seq] && list_of[pkt_seq] == pkt_list &&
        pkt.ray.tag[TAG_W-1:SEQ_W] == '0;
    pkt_first = 1'b1;
    aborted_known = arrived[aborted_seq] && !left[aborted_seq] &&
        list_of[aborted_seq].ctx == aborted.ctx && list_of[aborted_seq].epoch == aborted.epoch &&
        aborted.tag[TAG_W-1:SEQ_W] == '0;
    aborted_first = 1'b1;
    for (int seq = 0; seq < RAYS; seq++) begin
      if (SEQ_W'(seq) < pkt_seq && arrived[seq] && !left[seq] && list_of[seq] == pkt_list) begin
        pkt_first = 1'b0;
      end
      if (SEQ_W'(seq) < aborted_seq && arrived[seq] && !left[seq] &&
          list_of[seq] == list_of[aborted_seq]) begin
        aborted_first = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived   <= '0;
      left      <= '0;
      in_packet <= 1'b0;
    end else begin
      if (accepted) arrived[arrival] <= 1'b1;
      if (packet_beat) begin
        left[pkt_seq] <= 1'b1;
        in_packet     <= !pkt.eop;
        if (pkt.sop) packet_list <= pkt_list;
      end
      if (aborted_beat) left[aborted_seq] <= 1'b1;
    end
  end

  // Record each ray's list at its arrival
  always_ff @(posedge clk) begin
    if (accepted)
      list_of[arrival] <= '{ctx: arrival_ctx, epoch: arrival_epoch, bin: arrival_bin};
  end

  // Every ray leaves once, in arrival order within its list
  a_packet_ray :
  assert property (@(posedge clk) !rst_n || !packet_beat || pkt_known);

  a_packet_order :
  assert property (@(posedge clk) !rst_n || !packet_beat || pkt_first);

  a_aborted_ray :
  assert property (@(posedge clk) !rst_n || !aborted_beat || aborted_known);

  a_aborted_order :
  assert property (@(posedge clk) !rst_n || !aborted_beat || aborted_first);

  // A packet starts with sop, ends with eop, and keeps one context, epoch and bin
  a_packet_frame :
  assert property (@(posedge clk) !rst_n || !packet_beat || pkt.sop == !in_packet);

  a_packet_list :
  assert property (@(posedge clk) !rst_n || !packet_beat || pkt.sop || pkt_list == packet_list);

endmodule
