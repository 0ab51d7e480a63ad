// Age matrix checker
`ifndef SYNTHESIS
module bhr_age_matrix_chk #(
    parameter int N = 8,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               insert,
    input logic [INDEX_W-1:0] insert_index,
    input logic [      N-1:0] remove,
    input logic [      N-1:0] valid,
    input logic [      N-1:0] live_request,
    input logic [      N-1:0] oldest
);

  // Oldest output
  a_oldest_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) live_request != '0 |-> $onehot(oldest))
  else $error("oldest %b is not one-hot for requests %b", oldest, live_request);

  a_oldest_idle :
  assert property (@(posedge clk) disable iff (!rst_n) live_request == '0 |-> oldest == '0)
  else $error("oldest %b without a live request", oldest);

  a_oldest_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (oldest & ~live_request) == '0)
  else $error("oldest %b outside the requests %b", oldest, live_request);

  // Inserts
  a_insert_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> int'(insert_index) < N)
  else $error("insert index %0d out of range", insert_index);

  a_insert_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert |-> !valid[insert_index] || remove[insert_index])
  else $error("insert of entry %0d, which is still valid", insert_index);

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({insert, remove}))
  else $error("unknown insert or remove");

endmodule

bind bhr_age_matrix bhr_age_matrix_chk #(
    .N(N)
) u_age_matrix_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .insert      (insert),
    .insert_index(insert_index),
    .remove      (remove),
    .valid       (valid),
    .live_request(live_request),
    .oldest      (oldest)
);
`endif
