// Entries held by a free list
module bhr_ref_free #(
    parameter  int DEPTH  = 8,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int WAIT_W = 3
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic [ADDR_W-1:0] push_addr,
    input  logic              take,
    input  logic [ADDR_W-1:0] take_addr,
    input  logic              head_valid,
    output logic [ DEPTH-1:0] held,
    output logic [  ADDR_W:0] held_count,
    output logic [WAIT_W-1:0] wait_cycles,
    output logic [  ADDR_W:0] fill_cycles
);

  // Start with every entry, as the fill after reset writes each address once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '1;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && push_addr == ADDR_W'(i)) held[i] <= 1'b1;
        else if (take && take_addr == ADDR_W'(i)) held[i] <= 1'b0;
      end
    end
  end

  always_comb begin
    held_count = '0;
    for (int i = 0; i < DEPTH; i++) held_count = held_count + (ADDR_W + 1)'(held[i]);
  end

  // Count cycles since reset, and cycles with entries held but none offered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_cycles <= '0;
      wait_cycles <= '0;
    end else begin
      if (fill_cycles != '1) fill_cycles <= fill_cycles + 1'b1;
      if (held == '0 || head_valid) wait_cycles <= '0;
      else if (wait_cycles != '1) wait_cycles <= wait_cycles + 1'b1;
    end
  end

endmodule
