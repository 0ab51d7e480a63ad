// Free list proof harness
module bhr_bin_free_formal #(
    parameter  int DEPTH  = 8,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic [ADDR_W-1:0] push_addr,
    input logic              pop
);

  logic              init_done;
  logic              head_valid;
  logic [ADDR_W-1:0] head_addr;
  logic [  ADDR_W:0] count;
  logic [ DEPTH-1:0] held;
  logic [  ADDR_W:0] held_count;
  logic [       2:0] wait_cycles;
  logic [  ADDR_W:0] fill_cycles;

  // Proofs start from the declared value, which Yosys honours
  // verilator lint_off PROCASSINIT
  logic              started = 1'b0;
  // verilator lint_on PROCASSINIT

  bhr_bin_free #(
      .DEPTH(DEPTH)
  ) u_dut (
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

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // The store frees only entries it holds, and uses the list only after the fill
  always_comb begin
    if (rst_n) begin
      if (!init_done) assume (!push && !pop);
      if (push) assume (!held[push_addr]);
    end
  end

  // The fill ends within DEPTH cycles of reset
  a_fill :
  assert property (@(posedge clk) !rst_n || init_done || fill_cycles < (ADDR_W + 1)'(DEPTH));

  // Every entry is in the list exactly once or held by the store
  a_offer_held :
  assert property (@(posedge clk) !rst_n || !init_done || !head_valid || held[head_addr]);

  a_count :
  assert property (@(posedge clk) !rst_n || !init_done || count == held_count);

  // A held entry is offered within two cycles
  a_offer_soon :
  assert property (@(posedge clk) !rst_n || !init_done || wait_cycles < 3'd3);

  // Reach an empty list that is refilled and offered again
  c_refill :
  cover property (@(posedge clk) rst_n && init_done && held_count == 1 && head_valid && fill_cycles > (ADDR_W + 1)'(DEPTH + 4));

endmodule
