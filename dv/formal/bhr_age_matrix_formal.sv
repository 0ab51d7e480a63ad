// Age matrix proof harness
module bhr_age_matrix_formal #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               insert,
    input logic [INDEX_W-1:0] insert_index,
    input logic [      N-1:0] remove,
    input logic [      N-1:0] request
);

  logic [N-1:0] valid;
  logic [N-1:0] oldest;
  logic [N-1:0] live;
  logic [N-1:0] ref_valid;
  logic [N-1:0] ref_oldest;

  // Proofs start from the declared value, which Yosys honours
  // verilator lint_off PROCASSINIT
  logic started = 1'b0;
  // verilator lint_on PROCASSINIT

  bhr_age_matrix #(
      .N(N)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .insert      (insert),
      .insert_index(insert_index),
      .remove      (remove),
      .request     (request),
      .valid       (valid),
      .oldest      (oldest)
  );

  bhr_ref_age_list #(
      .N(N)
  ) u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .insert      (insert),
      .insert_index(insert_index),
      .remove      (remove),
      .request     (request),
      .valid       (ref_valid),
      .oldest      (ref_oldest)
  );

  assign live = request & valid;

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Insert only into a free entry, or one removed in the same cycle
  always_comb begin
    if (rst_n && insert) begin
      assume (int'(insert_index) < N);
      assume (!ref_valid[insert_index] || remove[insert_index]);
    end
  end

  // Entries held
  a_valid :
  assert property (@(posedge clk) !rst_n || valid == ref_valid);

  // The oldest output is one-hot and the earliest insert that requests
  a_onehot :
  assert property (@(posedge clk) !rst_n || live == '0 ||
                   (oldest != '0 && (oldest & (oldest - 1'b1)) == '0));

  a_idle :
  assert property (@(posedge clk) !rst_n || live != '0 || oldest == '0);

  a_earliest :
  assert property (@(posedge clk) !rst_n || oldest == ref_oldest);

  // Reach a full matrix where the oldest request is not the lowest index
  c_full_reordered :
  cover property (@(posedge clk) rst_n && valid == '1 && live[0] && !oldest[0]);

endmodule
