// Bharal-RTU performance counters
module bhr_ctx_perf
  import bhr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [NUM_PERF-1:0]       events,
    input  logic                      clear,
    input  logic                      freeze,
    output logic [NUM_PERF-1:0][31:0] counts
);

  logic [NUM_PERF-1:0][31:0] counts_q;
  logic [NUM_PERF-1:0]       events_q;

  // Register the events, which keeps the intake's handshake off the counters. An event of a cycle
  // with a clear or a freeze is dropped here, so both still act on the events of their own cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || clear || freeze) begin
      events_q <= '0;
    end else begin
      events_q <= events;
    end
  end

  // Count events; a clear in the same cycle wins
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      counts_q <= '0;
    end else begin
      for (int i = 0; i < NUM_PERF; i++) begin
        if (events_q[i]) counts_q[i] <= counts_q[i] + 1'b1;
      end
    end
  end

  assign counts = counts_q;

endmodule
