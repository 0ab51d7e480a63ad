// RAM-backed FIFO checker
`ifndef SYNTHESIS
module bhr_fifo_ram_chk #(
    parameter  int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               ram_read,
    input logic               ram_write,
    input logic [  PTR_W-1:0] read_ptr,
    input logic [  PTR_W-1:0] write_ptr,
    input logic [COUNT_W-1:0] ram_count,
    input logic               read_pending,
    input logic [        1:0] out_count,
    input logic [COUNT_W-1:0] count
);

  // Entries are in exactly one place
  a_count_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) == int'(out_count) + int'(read_pending) + int'(ram_count))
  else
    $error(
        "count %0d is not output %0d plus pending %0d plus RAM %0d",
        count,
        out_count,
        read_pending,
        ram_count
    );

  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= 2'd2)
  else $error("output stage holds %0d entries", out_count);

  // The head is in the output stage while the RAM or the read holds entries
  a_head_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_count != '0 || read_pending) |-> out_count != '0)
  else $error("entries behind an empty output stage");

  // The macros do not define a read of the word being written
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read && ram_write |-> read_ptr != write_ptr)
  else $error("read and write of RAM word %0d in one cycle", read_ptr);

  a_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> ram_count != '0)
  else $error("RAM read while the RAM holds no entry");

endmodule

bind bhr_fifo_ram bhr_fifo_ram_chk #(
    .DEPTH(DEPTH)
) u_fifo_ram_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ram_read    (ram_read),
    .ram_write   (ram_write),
    .read_ptr    (read_ptr),
    .write_ptr   (write_ptr),
    .ram_count   (ram_count),
    .read_pending(read_pending),
    .out_count   (out_count),
    .count       (count)
);
`endif
