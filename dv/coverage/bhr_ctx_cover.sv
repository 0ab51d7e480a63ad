// Context manager cover points
module bhr_ctx_cover
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_CTX-1:0] commit,
    input logic               accept_valid,
    input logic [  CTX_W-1:0] accept_ctx
);

  // A commit of one context in the cycle that a ray of another is accepted
  logic other_accept;

  always_comb begin
    other_accept = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (commit[c] && accept_valid && accept_ctx != CTX_W'(c)) other_accept = 1'b1;
    end
  end

  ctx_commit_other_accept :
  cover property (@(posedge clk) disable iff (!rst_n) other_accept);

endmodule

bind bhr_ctx bhr_ctx_cover u_ctx_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .commit      (cfg.commit),
    .accept_valid(evt.accept_valid),
    .accept_ctx  (evt.accept_ctx)
);
