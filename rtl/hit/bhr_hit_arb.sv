// Result return arbiter
module bhr_hit_arb
  import bhr_pkg::*;
#(
    parameter  int NUM_SOURCES = 4,
    localparam int SOURCE_W    = (NUM_SOURCES > 1) ? $clog2(NUM_SOURCES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Result sources; the slot travels with traversal results only
    input  logic [NUM_SOURCES-1:0]             source_valid,
    output logic [NUM_SOURCES-1:0]             source_ready,
    input  hit_t [NUM_SOURCES-1:0]             source_data,
    input  logic [NUM_SOURCES-1:0][SLOT_W-1:0] source_slot,

    // Hit return port
    output logic hit_valid,
    input  logic hit_ready,
    output hit_t hit_data,

    // Result taken on the port
    output logic                taken,
    output logic [SOURCE_W-1:0] taken_source,
    output logic [  SLOT_W-1:0] taken_slot
);

  typedef struct packed {
    logic [SOURCE_W-1:0] source;
    logic [SLOT_W-1:0]   slot;
    hit_t                result;
  } entry_t;

  logic   [NUM_SOURCES-1:0] grant;
  logic                     in_valid;
  logic                     in_ready;
  entry_t                   in_entry;
  entry_t                   out_entry;

  // Pick a source round robin
  bhr_rr_arb #(
      .N(NUM_SOURCES)
  ) u_rr_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(source_valid),
      .advance(in_ready),
      .grant  (grant)
  );

  assign in_valid = |source_valid;
  assign source_ready = in_ready ? grant : '0;

  // Select the granted entry
  always_comb begin
    in_entry = '0;
    for (int index = 0; index < NUM_SOURCES; index++) begin
      if (grant[index]) begin
        in_entry.source = SOURCE_W'(index);
        in_entry.slot   = source_slot[index];
        in_entry.result = source_data[index];
      end
    end
  end

  // Hold the port in a skid buffer, which keeps a presented result until it is taken
  bhr_skid #(
      .T(entry_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_entry),
      .out_valid(hit_valid),
      .out_ready(hit_ready),
      .out_data (out_entry)
  );

  assign hit_data = out_entry.result;

  // Report the handshake
  assign taken = hit_valid && hit_ready;
  assign taken_source = out_entry.source;
  assign taken_slot = out_entry.slot;

endmodule
