// Parallel-prefix adder
module bhr_fp_prefix_add #(
    parameter int WIDTH = 32
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum
);

  localparam int LEVELS = $clog2(WIDTH);

  // Build the carries with a Kogge-Stone tree, so that every node drives two gates at most and the
  // depth grows with the log of the width
  logic [LEVELS:0][WIDTH-1:0] generate_bits;
  logic [LEVELS-1:0][WIDTH-1:0] propagate_bits;
  logic [ WIDTH-1:0]          half_sum;

  assign half_sum = a ^ b;
  assign generate_bits[0] = {a[WIDTH-1:1] & b[WIDTH-1:1], (a[0] & b[0]) | (carry_in & half_sum[0])};
  assign propagate_bits[0] = half_sum;

  // Combine spans that double in length at each level
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int SPAN = 1 << level;

    assign generate_bits[level+1][SPAN-1:0] = generate_bits[level][SPAN-1:0];
    for (genvar i = SPAN; i < WIDTH; i++) begin : g_generate
      assign generate_bits[level+1][i] = generate_bits[level][i] |
          (propagate_bits[level][i] & generate_bits[level][i-SPAN]);
    end

    // The last level needs no propagate terms
    if (level + 1 < LEVELS) begin : g_propagate
      assign propagate_bits[level+1][SPAN-1:0] = propagate_bits[level][SPAN-1:0];
      for (genvar i = SPAN; i < WIDTH; i++) begin : g_bit
        assign propagate_bits[level+1][i] = propagate_bits[level][i] &
            propagate_bits[level][i-SPAN];
      end
    end
  end

  assign sum = half_sum ^ {generate_bits[LEVELS][WIDTH-2:0], carry_in};

endmodule
