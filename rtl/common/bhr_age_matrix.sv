// Relative-age matrix
module bhr_age_matrix #(
    parameter int N = 8,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               insert,
    input  logic [INDEX_W-1:0] insert_index,
    input  logic [      N-1:0] remove,
    input  logic [      N-1:0] request,
    output logic [      N-1:0] valid,
    output logic [      N-1:0] oldest
);

  // Store one bit per pair, so older_than[j][i] is the inverse of older_than[i][j]
  logic [N-1:0][N-1:0] older_than;
  logic [N-1:0] insert_onehot;
  logic [N-1:0] live_request;

  assign insert_onehot = insert ? (N'(1) << insert_index) : '0;
  assign live_request  = request & valid;

  // Track valid entries, where an insert wins over a removal of the same index
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= (valid & ~remove) | insert_onehot;
    end
  end

  // Make a new entry younger than every other
  for (genvar i = 0; i < N; i++) begin : g_row
    assign older_than[i][i] = 1'b0;

    for (genvar j = i + 1; j < N; j++) begin : g_pair
      logic older;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          older <= 1'b0;
        end else if (insert_onehot[i]) begin
          older <= 1'b0;
        end else if (insert_onehot[j]) begin
          older <= 1'b1;
        end
      end

      assign older_than[i][j] = older;
      assign older_than[j][i] = !older;
    end
  end

  // Grant the live request that no other live request is older than
  for (genvar i = 0; i < N; i++) begin : g_oldest
    logic [N-1:0] blocked_by;

    for (genvar j = 0; j < N; j++) begin : g_blocker
      assign blocked_by[j] = live_request[j] && older_than[j][i];
    end

    assign oldest[i] = live_request[i] && (blocked_by == '0);
  end

endmodule
