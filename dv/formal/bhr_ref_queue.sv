// Reference queue for proofs
module bhr_ref_queue #(
    parameter  int WIDTH   = 1,
    parameter  int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [COUNT_W-1:0] held,
    output logic [  WIDTH-1:0] head
);

  // Keep the oldest item in slot 0 and shift on every pop, unlike the circular buffer under test
  logic [DEPTH-1:0][WIDTH-1:0] slots;
  logic [DEPTH-1:0][WIDTH-1:0] shifted;
  logic [COUNT_W-1:0] kept;

  assign head = slots[0];
  assign kept = clear ? '0 : (pop && held != '0) ? held - 1'b1 : held;

  always_comb begin
    shifted = slots;
    if (pop && !clear) begin
      for (int i = 0; i < DEPTH - 1; i++) shifted[i] = slots[i+1];
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (push && kept == COUNT_W'(i)) shifted[i] = push_data;
    end
  end

  // Count what is held, saturating so that a bad handshake shows up in the checks; a clear drops
  // everything held before the push of the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (push && kept != COUNT_W'(DEPTH)) begin
      held <= kept + 1'b1;
    end else begin
      held <= kept;
    end
  end

  always_ff @(posedge clk) begin
    slots <= shifted;
  end

endmodule
