// Event count to single pulses
module bhr_ncache_perf
  import bhr_ncache_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic [1:0] events,
    output logic       pulse
);

  localparam logic [PERF_BACKLOG_W-1:0] BACKLOG_MAX = '1;

  logic [PERF_BACKLOG_W-1:0] backlog;
  logic [  PERF_BACKLOG_W:0] total;

  // Emit one pulse a cycle and keep the rest; a full backlog drops events
  assign total = {1'b0, backlog} + (PERF_BACKLOG_W + 1)'(events);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog <= '0;
      pulse   <= 1'b0;
    end else begin
      pulse <= total != '0;
      if (total == '0) begin
        backlog <= '0;
      end else if (total - 1'b1 > (PERF_BACKLOG_W + 1)'(BACKLOG_MAX)) begin
        backlog <= BACKLOG_MAX;
      end else begin
        backlog <= PERF_BACKLOG_W'(total - 1'b1);
      end
    end
  end

endmodule
