// Reference order of the memory port writes
module bhr_ref_mem_write
  import bhr_pkg::*;
#(
    parameter  int LEN_W      = AXI_LEN_W,
    parameter  int BEATS      = 3,
    parameter  int BURSTS     = 7,
    localparam int HELD_W     = $clog2(BURSTS + 1),
    localparam int BEATS_W    = $clog2(BEATS + 1),
    localparam int ADDR_REQ_W = AXI_ID_W + ADDR_W + AXI_LEN_W,
    localparam int BEAT_W     = AXI_DATA_W + AXI_STRB_W
) (
    input logic clk,
    input logic rst_n,

    // Requester side
    input logic                  aw_take,
    input logic                  aw_packet,
    input logic [ADDR_REQ_W-1:0] aw_request,
    input logic                  w_take,
    input logic [    BEAT_W-1:0] w_beat,

    // Bus side
    input logic m_aw_take,
    input logic m_w_take,

    // Expected heads and occupancy
    output logic [   BEATS_W-1:0] aw_held,
    output logic [ADDR_REQ_W-1:0] aw_head,
    output logic [   BEATS_W-1:0] beat_held,
    output logic [    BEAT_W-1:0] beat_head,
    output logic                  beat_last,
    output logic [    HELD_W-1:0] in_bursts,
    output logic                  in_packet,
    output logic [     LEN_W-1:0] in_len,
    output logic [     LEN_W-1:0] in_beat
);

  logic in_last;

  // Addresses between the requester and the bus
  bhr_ref_queue #(
      .WIDTH(ADDR_REQ_W),
      .DEPTH(BEATS)
  ) u_addresses (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (aw_take),
      .push_data(aw_request),
      .pop      (m_aw_take),
      .held     (aw_held),
      .head     (aw_head)
  );

  // Bursts still owing requester beats, in address order
  bhr_ref_queue #(
      .WIDTH(1 + LEN_W),
      .DEPTH(BURSTS)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (aw_take),
      .push_data({aw_packet, aw_request[LEN_W-1:0]}),
      .pop      (w_take && in_last),
      .held     (in_bursts),
      .head     ({in_packet, in_len})
  );

  // Count the beats of the oldest burst, which mark the last beat of each
  assign in_last = (in_beat == in_len);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat <= '0;
    end else if (w_take) begin
      in_beat <= in_last ? '0 : in_beat + 1'b1;
    end
  end

  // Beats between the requester and the bus, each with its last flag
  bhr_ref_queue #(
      .WIDTH(BEAT_W + 1),
      .DEPTH(BEATS)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (w_take),
      .push_data({w_beat, in_last}),
      .pop      (m_w_take),
      .held     (beat_held),
      .head     ({beat_head, beat_last})
  );

endmodule
