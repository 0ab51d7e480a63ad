// Insertion-ordered list for the age matrix proofs
module bhr_ref_age_list #(
    parameter  int N       = 8,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1,
    localparam int COUNT_W = $clog2(N + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               insert,
    input  logic [INDEX_W-1:0] insert_index,
    input  logic [      N-1:0] remove,
    input  logic [      N-1:0] request,
    output logic [      N-1:0] valid,
    output logic [      N-1:0] oldest
);

  // Keep the indices oldest first, so age is the position in the list and not a matrix
  logic [N-1:0][INDEX_W-1:0] order;
  logic [N-1:0][INDEX_W-1:0] order_next;
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] held_next;

  // Drop removed entries, keep the rest in order and append the insert
  always_comb begin
    order_next = order;
    held_next  = '0;
    for (int i = 0; i < N; i++) begin
      if (COUNT_W'(i) < held && !remove[order[i]]) begin
        order_next[held_next] = order[i];
        held_next = held_next + 1'b1;
      end
    end
    if (insert && held_next != COUNT_W'(N)) begin
      order_next[held_next] = insert_index;
      held_next = held_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held_next;
    end
  end

  always_ff @(posedge clk) begin
    order <= order_next;
  end

  // Mark the held entries and the first one that requests
  always_comb begin
    logic found;
    valid  = '0;
    oldest = '0;
    found  = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (COUNT_W'(i) < held) begin
        valid[order[i]] = 1'b1;
        if (!found && request[order[i]]) begin
          oldest[order[i]] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

endmodule
