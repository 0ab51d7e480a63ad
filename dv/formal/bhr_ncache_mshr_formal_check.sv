// MSHR ownership checks for proofs, bound into the MSHR table
module bhr_ncache_mshr_formal_check
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic      [ NUM_MSHR-1:0] busy,
    input logic      [ NUM_MSHR-1:0] failed,
    input line_ptr_t                 mshr_line   [ NUM_MSHR],
    input ctx_mask_t                 mshr_blocked[ NUM_MSHR],
    input logic      [NUM_BANKS-1:0] grant,
    input mshr_id_t                  alloc_id    [NUM_BANKS],
    input logic      [ NUM_MSHR-1:0] open
);

  logic one_per_line;
  logic shared_line;

  // Two open MSHRs of one line only when a commit has blocked one of them
  always_comb begin
    one_per_line = 1'b1;
    shared_line  = 1'b0;
    for (int first = 0; first < NUM_MSHR; first++) begin
      for (int second = first + 1; second < NUM_MSHR; second++) begin
        if (busy[first] && busy[second] && !failed[first] && !failed[second] &&
            mshr_line[first] == mshr_line[second]) begin
          shared_line = 1'b1;
          if ((mshr_blocked[first] | mshr_blocked[second]) == '0) one_per_line = 1'b0;
        end
      end
    end
  end

  a_one_per_line :
  assert property (@(posedge clk) !rst_n || one_per_line);

  // Only a free MSHR opens, and the two banks never open the same one
  a_open_free :
  assert property (@(posedge clk) !rst_n || (open & busy) == '0);

  a_open_apart :
  assert property (@(posedge clk) !rst_n || grant != 2'b11 || alloc_id[0] != alloc_id[1]);

  // Reach two MSHRs of one line, one of them blocked by a commit
  c_two_of_line :
  cover property (@(posedge clk) rst_n && shared_line);

endmodule

bind bhr_ncache_mshr bhr_ncache_mshr_formal_check u_formal (
    .clk         (clk),
    .rst_n       (rst_n),
    .busy        (busy),
    .failed      (failed),
    .mshr_line   (mshr_line),
    .mshr_blocked(mshr_blocked),
    .grant       (grant),
    .alloc_id    (alloc_id),
    .open        (open)
);
