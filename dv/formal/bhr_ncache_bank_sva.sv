// Node cache bank tag proof property in simulation
`ifndef SYNTHESIS
module bhr_ncache_bank_sva
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                tag_we,
    input logic      [   SET_W-1:0]                            tag_waddr,
    input set_tags_t                                           tag_wdata,
    input logic      [NUM_SETS-1:0][NUM_WAYS-1:0][NUM_CTX-1:0] valid
);

  // Shadow of every tag row
  set_tags_t shadow[NUM_SETS];

  always @(posedge clk) begin
    if (tag_we) shadow[tag_waddr] <= tag_wdata;
  end

  // A line is valid in at most one way of its set, in every set and every cycle
  logic duplicate;
  int   duplicate_set;

  always_comb begin
    duplicate = 1'b0;
    duplicate_set = 0;
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int first = 0; first < NUM_WAYS; first++) begin
        for (int second = first + 1; second < NUM_WAYS; second++) begin
          if (valid[s][first] != '0 && valid[s][second] != '0 &&
              shadow[s][CACHE_TAG_W*first+:CACHE_TAG_W] ==
              shadow[s][CACHE_TAG_W*second+:CACHE_TAG_W]) begin
            duplicate = 1'b1;
            duplicate_set = s;
          end
        end
      end
    end
  end

  a_line_in_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("a line is valid in two ways of set %0d", duplicate_set);

endmodule

bind bhr_ncache_bank bhr_ncache_bank_sva u_bank_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .tag_we   (tag_we),
    .tag_waddr(tag_waddr),
    .tag_wdata(tag_wdata),
    .valid    (valid)
);
`endif
