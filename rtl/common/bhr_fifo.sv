// Flop FIFO with occupancy outputs
module bhr_fifo #(
    parameter type T = logic,
    parameter int DEPTH = 2,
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

  // Arrays over this size go to a RAM, as the RAM wrapper maps them to macros
  localparam int RAM_MIN_BITS = 4096;

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  if ($bits(T) * DEPTH > RAM_MIN_BITS) begin : g_ram
    bhr_fifo_ram #(
        .T    (T),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count),
        .free     (free)
    );
  end else begin : g_flops
    T                 entries   [DEPTH];
    logic [PTR_W-1:0] write_ptr;
    logic [PTR_W-1:0] read_ptr;
    logic             push;
    logic             pop;

    // Accept into a full FIFO only while its head leaves, which ties in_ready to out_ready
    assign out_valid = (count != '0);
    assign in_ready = (count != FULL) || out_ready;
    assign push = in_valid && in_ready;
    assign pop = out_valid && out_ready;
    assign out_data = entries[read_ptr];
    assign free = FULL - count;

    // Write the entry
    always_ff @(posedge clk) begin
      if (push) begin
        entries[write_ptr] <= in_data;
      end
    end

    // Advance the pointers and the count
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
        count     <= '0;
      end else begin
        if (push) begin
          write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
        end
        if (pop) begin
          read_ptr <= (read_ptr == LAST) ? '0 : read_ptr + 1'b1;
        end
        if (push && !pop) begin
          count <= count + 1'b1;
        end else if (pop && !push) begin
          count <= count - 1'b1;
        end
      end
    end
  end

endmodule
