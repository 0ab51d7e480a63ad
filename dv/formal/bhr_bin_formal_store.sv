// Store entry accounting for proofs, bound into the bin manager
module bhr_bin_formal_store #(
    parameter  int DEPTH   = 8,
    localparam int INDEX_W = $clog2(DEPTH)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               store_ready,
    input logic               alloc_ready,
    input logic [INDEX_W-1:0] alloc_entry,
    input logic               write_valid,
    input logic               read_valid,
    input logic [INDEX_W-1:0] read_entry,
    input logic [  INDEX_W:0] used
);

  logic [DEPTH-1:0] held;
  logic [INDEX_W:0] held_count;

  always_comb begin
    held_count = '0;
    for (int entry = 0; entry < DEPTH; entry++)
    held_count = held_count + (INDEX_W + 1)'(held[entry]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (read_valid) held[read_entry] <= 1'b0;
      if (write_valid) held[alloc_entry] <= 1'b1;
    end
  end

  // An entry is written only when free and read only while it holds a ray
  a_write_free :
  assert property (@(posedge clk) !rst_n || !write_valid || (store_ready && alloc_ready && !held[alloc_entry]));

  a_read_held :
  assert property (@(posedge clk) !rst_n || !read_valid || held[read_entry]);

  a_write_read :
  assert property (@(posedge clk) !rst_n || !(write_valid && read_valid) || alloc_entry != read_entry);

  // The free lists and the store count every entry that holds no ray
  a_used :
  assert property (@(posedge clk) !rst_n || !store_ready || used == held_count);

endmodule

bind bhr_bin bhr_bin_formal_store #(
    .DEPTH(DEPTH)
) u_formal_store (
    .clk        (clk),
    .rst_n      (rst_n),
    .store_ready(store_ready),
    .alloc_ready(alloc_ready),
    .alloc_entry(alloc_entry),
    .write_valid(write_valid),
    .read_valid (read_valid),
    .read_entry (read_entry),
    .used       (used)
);
