// Reference order of the packet writer's entries
module bhr_ref_writer
  import bhr_pkg::*;
#(
    parameter  int ENTRIES = 8,
    localparam int ENTRY_W = CTX_W + 1 + PKT_COUNT_W,
    localparam int HELD_W  = $clog2(ENTRIES + 1),
    localparam int BEAT_W  = 6
) (
    input logic clk,
    input logic rst_n,

    // Entries started, addressed, written and published
    input logic                               start,
    input logic [ENTRY_W-1:0]                 start_entry,
    input logic                               aw_take,
    input logic                               w_take,
    input logic                               publish,
    input logic [  CTX_W-1:0]                 publish_ctx,
    input logic [NUM_CTX-1:0][RING_PTR_W-1:0] ring_iptr,

    // Expected state
    output logic [        1:0]                 aw_held,
    output logic [ENTRY_W-1:0]                 aw_head,
    output logic [ HELD_W-1:0]                 beat_held,
    output logic [ENTRY_W-1:0]                 beat_head,
    output logic                               first_beat,
    output logic [NUM_CTX-1:0][    HELD_W-1:0] open_held,
    output logic [NUM_CTX-1:0][   ENTRY_W-1:0] open_head,
    output logic [NUM_CTX-1:0][RING_PTR_W-1:0] issued,
    output logic [NUM_CTX-1:0][RING_PTR_W-1:0] published
);

  logic [BEAT_W-1:0] beat;
  logic beat_last;

  // Addresses, one entry at a time
  bhr_ref_queue #(
      .WIDTH(ENTRY_W),
      .DEPTH(2)
  ) u_addresses (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (start),
      .push_data(start_entry),
      .pop      (aw_take),
      .held     (aw_held),
      .head     (aw_head)
  );

  // Bursts in start order: a header beat and three beats per ray
  bhr_ref_queue #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (start),
      .push_data(start_entry),
      .pop      (w_take && beat_last),
      .held     (beat_held),
      .head     (beat_head)
  );

  assign first_beat = (beat == '0);
  assign beat_last  = (beat == BEAT_W'(RAY_BEATS) * BEAT_W'(beat_head[PKT_COUNT_W-1:0]));

  always_ff @(posedge clk) begin
    if (!rst_n) beat <= '0;
    else if (w_take) beat <= beat_last ? '0 : beat + 1'b1;
  end

  // Entries open per context, dropped when the writer rewinds its issue pointer after a fault
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] last_iptr;
  logic tracking;

  always_ff @(posedge clk) begin
    tracking  <= rst_n;
    last_iptr <= ring_iptr;
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    logic own_start;
    logic own_publish;
    logic rewind;

    assign own_start = start && start_entry[ENTRY_W-1-:CTX_W] == CTX_W'(c);
    assign own_publish = publish && publish_ctx == CTX_W'(c);
    assign rewind = tracking && ring_iptr[c] != last_iptr[c] && ring_iptr[c] != last_iptr[c] + 1'b1;

    bhr_ref_queue #(
        .WIDTH(ENTRY_W),
        .DEPTH(ENTRIES)
    ) u_open (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (rewind),
        .push     (own_start),
        .push_data(start_entry),
        .pop      (own_publish),
        .held     (open_held[c]),
        .head     (open_head[c])
    );

    // Count entries started and published; a rewind restarts from the last one published
    logic [RING_PTR_W-1:0] started_count;

    assign issued[c] = rewind ? published[c] : started_count;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        started_count <= '0;
        published[c]  <= '0;
      end else begin
        started_count <= issued[c] + RING_PTR_W'(own_start);
        if (own_publish) published[c] <= published[c] + 1'b1;
      end
    end
  end

endmodule
