// Free list proof properties in simulation
`ifndef SYNTHESIS
module bhr_bin_free_sva #(
    parameter  int DEPTH  = 8,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init_done,
    input logic              push,
    input logic [ADDR_W-1:0] push_addr,
    input logic              head_valid,
    input logic [ADDR_W-1:0] head_addr,
    input logic              pop,
    input logic [  ADDR_W:0] count
);

  logic [DEPTH-1:0] held;
  logic [ ADDR_W:0] held_count;
  logic [      2:0] wait_cycles;
  logic [ ADDR_W:0] fill_cycles;

  bhr_ref_free #(
      .DEPTH(DEPTH)
  ) u_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_addr  (push_addr),
      .take       (pop && head_valid),
      .take_addr  (head_addr),
      .head_valid (head_valid),
      .held       (held),
      .held_count (held_count),
      .wait_cycles(wait_cycles),
      .fill_cycles(fill_cycles)
  );

  // The store frees only entries it holds, and uses the list only after the fill
  m_wait_fill :
  assume property (@(posedge clk) disable iff (!rst_n) !init_done |-> !push && !pop)
  else $error("free list used before its fill ended");

  m_push_held :
  assume property (@(posedge clk) disable iff (!rst_n) push |-> !held[push_addr])
  else $error("entry %0d freed while in the free list", push_addr);

  // The fill ends within DEPTH cycles of reset
  a_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> fill_cycles < (ADDR_W + 1)'(DEPTH))
  else $error("fill still running after %0d cycles", fill_cycles);

  // Every entry is in the list exactly once or held by the store
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && head_valid |-> held[head_addr])
  else $error("entry %0d offered but not in the free list", head_addr);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> count == held_count)
  else $error("free count %0d, expected %0d", count, held_count);

  // A held entry is offered within two cycles
  a_offer_soon :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> wait_cycles < 3'd3)
  else $error("entries held but none offered for %0d cycles", wait_cycles);

endmodule

bind bhr_bin_free bhr_bin_free_sva #(
    .DEPTH(DEPTH)
) u_bin_free_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_done (init_done),
    .push      (push),
    .push_addr (push_addr),
    .head_valid(head_valid),
    .head_addr (head_addr),
    .pop       (pop),
    .count     (count)
);
`endif
