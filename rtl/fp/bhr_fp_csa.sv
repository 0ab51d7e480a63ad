// Carry-save row reduction
module bhr_fp_csa #(
    parameter int ROWS  = 3,
    parameter int WIDTH = 8
) (
    input  logic [ROWS-1:0][WIDTH-1:0] rows,
    output logic [ WIDTH-1:0]          sum,
    output logic [ WIDTH-1:0]          carry
);

  // Reduce three rows at a time with full adders until two are left. The words wrap at WIDTH, so
  // sum + carry equals the sum of the rows modulo 2^WIDTH.
  function automatic logic [1:0][WIDTH-1:0] reduce(logic [ROWS-1:0][WIDTH-1:0] value);
    logic [ROWS-1:0][WIDTH-1:0] level;
    logic [ROWS-1:0][WIDTH-1:0] next;
    int count;
    int groups;
    level = value;
    count = ROWS;
    for (int step = 0; step < ROWS; step++) begin
      groups = count / 3;
      next   = '0;
      for (int group = 0; group < ROWS / 3; group++) begin
        if (group < groups) begin
          next[2*group] = level[3*group] ^ level[3*group+1] ^ level[3*group+2];
          next[2*group+1] = ((level[3*group] & level[3*group+1]) |
              (level[3*group] & level[3*group+2]) | (level[3*group+1] & level[3*group+2])) << 1;
        end
      end

      // Pass the rows left over from the groups of three
      for (int rest = 0; rest < 2; rest++) begin
        if (3 * groups + rest < count) next[2*groups+rest] = level[3*groups+rest];
      end
      if (count > 2) begin
        level = next;
        count = 2 * groups + count % 3;
      end
    end
    return level[1:0];
  endfunction

  logic [1:0][WIDTH-1:0] words;

  assign words = reduce(rows);
  assign sum   = words[0];
  assign carry = words[1];

endmodule
