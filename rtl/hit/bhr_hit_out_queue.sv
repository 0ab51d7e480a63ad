// Output queue with a registered head
module bhr_hit_out_queue #(
    parameter type T = logic,
    parameter int DEPTH = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  T                   in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output T                   out_data,
    output logic [COUNT_W-1:0] count,
    output logic [COUNT_W-1:0] free
);

  localparam int REST_DEPTH = DEPTH - 1;
  localparam int REST_COUNT_W = $clog2(REST_DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic                    push;
  logic                    pop;
  logic                    load_direct;
  logic                    rest_push;
  logic                    rest_pop;
  logic                    rest_valid;
  logic [REST_COUNT_W-1:0] rest_count;
  logic [REST_COUNT_W-1:0] write_index;
  T                        rest        [REST_DEPTH];
  T                        rest_shifted[REST_DEPTH];

  // Handshakes, with the same in_ready as a plain FIFO of this depth
  assign in_ready = (count != FULL) || out_ready;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign free = FULL - count;

  // Write the head directly when it is empty or leaves and nothing waits behind it
  assign rest_valid = (rest_count != '0);
  assign load_direct = push && !rest_valid && (!out_valid || out_ready);
  assign rest_push = push && !load_direct;
  assign rest_pop = pop && rest_valid;
  assign write_index = rest_count - REST_COUNT_W'(rest_pop);

  // Move the head and the counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      count      <= '0;
      rest_count <= '0;
    end else begin
      if (pop || push) begin
        out_valid <= rest_valid || push || (out_valid && !pop);
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
      if (rest_push && !rest_pop) begin
        rest_count <= rest_count + 1'b1;
      end else if (rest_pop && !rest_push) begin
        rest_count <= rest_count - 1'b1;
      end
    end
  end

  // Load the head from the oldest entry behind it, or from the input
  always_ff @(posedge clk) begin
    if (rest_pop) begin
      out_data <= rest[0];
    end else if (load_direct) begin
      out_data <= in_data;
    end
  end

  // Shift the entries behind the head on a pop, so that the oldest is always the first
  always_comb begin
    for (int index = 0; index < REST_DEPTH - 1; index++) begin
      rest_shifted[index] = rest[index+1];
    end
    rest_shifted[REST_DEPTH-1] = rest[REST_DEPTH-1];
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < REST_DEPTH; index++) begin
      if (rest_push && (write_index == REST_COUNT_W'(index))) begin
        rest[index] <= in_data;
      end else if (rest_pop) begin
        rest[index] <= rest_shifted[index];
      end
    end
  end

endmodule
