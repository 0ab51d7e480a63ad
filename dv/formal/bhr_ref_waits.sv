// Grants lost by each waiting requester
module bhr_ref_waits #(
    parameter  int N       = 4,
    localparam int COUNT_W = $clog2(N + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [N-1:0]              request,
    input  logic                      advance,
    input  logic [N-1:0]              grant,
    output logic [N-1:0][COUNT_W-1:0] waits
);

  // Count grants to others while a request stays up, saturating at N
  for (genvar i = 0; i < N; i++) begin : g_count
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waits[i] <= '0;
      end else if (!request[i] || (advance && grant[i])) begin
        waits[i] <= '0;
      end else if (advance && grant != '0 && waits[i] != COUNT_W'(N)) begin
        waits[i] <= waits[i] + 1'b1;
      end
    end
  end

endmodule
