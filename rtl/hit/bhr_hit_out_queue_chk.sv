// Output queue checker
`ifndef SYNTHESIS
module bhr_hit_out_queue_chk #(
    parameter  int WIDTH   = 1,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int PTR_W   = $clog2(DEPTH)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic               rest_push,
    input logic               rest_pop,
    input logic [COUNT_W-1:0] rest_count
);

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic               push;
  logic               pop;
  logic [  WIDTH-1:0] model       [DEPTH];
  logic [  PTR_W-1:0] model_write;
  logic [  PTR_W-1:0] model_read;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  initial begin
    if (DEPTH < 2) begin
      $error("output queue depth %0d leaves no entry behind the head", DEPTH);
    end
  end

  // Keep a plain FIFO of the same depth as the reference order
  always_ff @(posedge clk) begin
    if (push) begin
      model[model_write] <= in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_write <= '0;
      model_read  <= '0;
    end else begin
      if (push) begin
        model_write <= (model_write == LAST) ? '0 : model_write + 1'b1;
      end
      if (pop) begin
        model_read <= (model_read == LAST) ? '0 : model_read + 1'b1;
      end
    end
  end

  // Ready and valid, as a plain FIFO of this depth gives them
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != COUNT_W'(DEPTH) || out_ready))
  else $error("in_ready differs from that of a plain FIFO");

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0))
  else $error("output valid does not match count %0d", count);

  // Entries are in exactly one place
  a_count_split :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == int'(out_valid) + int'(rest_count))
  else $error("count %0d is not head %0d plus rest %0d", count, out_valid, rest_count);

  a_rest_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) rest_count != '0 |-> out_valid)
  else $error("entries behind an empty head");

  a_rest_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rest_push && int'(rest_count) == DEPTH - 1 |-> rest_pop)
  else $error("push behind a full head without a pop");

  a_rest_pop :
  assert property (@(posedge clk) disable iff (!rst_n) rest_pop |-> out_valid && out_ready)
  else $error("entry moved to the head without a pop");

  // Order
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data === model[model_read])
  else $error("head differs from the oldest entry");

endmodule

bind bhr_hit_out_queue bhr_hit_out_queue_chk #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH)
) u_out_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .count     (count),
    .rest_push (rest_push),
    .rest_pop  (rest_pop),
    .rest_count(COUNT_W'(rest_count))
);

// The occupancy and output handshake rules of a plain FIFO hold here too
bind bhr_hit_out_queue bhr_fifo_chk #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .free     (free)
);
`endif
