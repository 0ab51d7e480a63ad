// MSHR cover points
module bhr_ncache_mshr_cover
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ctx_mask_t                 commit,
    input logic      [NUM_BANKS-1:0] merge,
    input logic      [NUM_BANKS-1:0] hold_push,
    input logic      [ NUM_MSHR-1:0] busy,
    input logic      [ NUM_MSHR-1:0] open
);

  ncache_merge :
  cover property (@(posedge clk) disable iff (!rst_n) merge != '0);

  ncache_mshr_full :
  cover property (@(posedge clk) disable iff (!rst_n) &busy);

  ncache_miss_waits :
  cover property (@(posedge clk) disable iff (!rst_n) hold_push != '0);

  ncache_commit_open :
  cover property (@(posedge clk) disable iff (!rst_n) commit != '0 && open != '0);

endmodule

bind bhr_ncache_mshr bhr_ncache_mshr_cover u_mshr_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .commit   (commit),
    .merge    (merge),
    .hold_push(hold_push),
    .busy     (busy),
    .open     (open)
);
