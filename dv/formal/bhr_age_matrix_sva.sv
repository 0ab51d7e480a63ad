// Age matrix proof properties in simulation
`ifndef SYNTHESIS
module bhr_age_matrix_sva #(
    parameter  int N       = 8,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               insert,
    input logic [INDEX_W-1:0] insert_index,
    input logic [      N-1:0] remove,
    input logic [      N-1:0] request,
    input logic [      N-1:0] valid,
    input logic [      N-1:0] oldest
);

  logic [N-1:0] live;
  logic [N-1:0] ref_valid;
  logic [N-1:0] ref_oldest;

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

  // Insert only into a free entry, or one removed in the same cycle
  m_insert_range :
  assume property (@(posedge clk) disable iff (!rst_n) insert |-> int'(insert_index) < N)
  else $error("insert index %0d out of range", insert_index);

  m_insert_free :
  assume property (@(posedge clk) disable iff (!rst_n)
      insert |-> !ref_valid[insert_index] || remove[insert_index])
  else $error("insert into entry %0d, which is held", insert_index);

  // Entries held
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid == ref_valid)
  else $error("valid %b, expected %b", valid, ref_valid);

  // The oldest output is one-hot and the earliest insert that requests
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) live != '0 |-> $onehot(oldest))
  else $error("oldest %b is not one-hot", oldest);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) live == '0 |-> oldest == '0)
  else $error("oldest %b without a request", oldest);

  a_earliest :
  assert property (@(posedge clk) disable iff (!rst_n) oldest == ref_oldest)
  else $error("oldest %b, expected %b", oldest, ref_oldest);

endmodule

bind bhr_age_matrix bhr_age_matrix_sva #(
    .N(N)
) u_age_matrix_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .insert      (insert),
    .insert_index(insert_index),
    .remove      (remove),
    .request     (request),
    .valid       (valid),
    .oldest      (oldest)
);
`endif
