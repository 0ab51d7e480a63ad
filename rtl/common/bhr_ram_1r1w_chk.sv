// One-read one-write RAM checker
`ifndef SYNTHESIS
module bhr_ram_1r1w_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter bit OLD_DATA_ON_COLLISION = 1'b1,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic [ WIDTH-1:0] rdata,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata
);

  // Shadow contents, checked only where written, because the RAM starts undefined
  logic [WIDTH-1:0] shadow       [DEPTH];
  logic [DEPTH-1:0] written;
  logic             collision;
  logic             read_checked;
  logic             started;
  logic [WIDTH-1:0] expected;

  assign collision = re && we && raddr == waddr;

  // Skip the first edge, where a random start state leaves the read flag undefined, as it does
  // the enables before a registered reset reaches them
  initial begin
    written = '0;
    started = 1'b0;
    @(posedge clk);
    started = 1'b1;
  end

  always @(posedge clk) begin
    if (we && int'(waddr) < DEPTH) begin
      shadow[waddr]  <= wdata;
      written[waddr] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    read_checked <= re && int'(raddr) < DEPTH && written[raddr] &&
        (OLD_DATA_ON_COLLISION || !collision);
    expected <= shadow[raddr];
  end

  // Requests
  a_known_controls :
  assert property (@(posedge clk) started |-> !$isunknown({re, we}))
  else $error("unknown read or write enable");

  a_raddr_in_range :
  assert property (@(posedge clk) re |-> !$isunknown(raddr) && int'(raddr) < DEPTH)
  else $error("read address %0d out of range", raddr);

  a_waddr_in_range :
  assert property (@(posedge clk) we |-> !$isunknown(waddr) && int'(waddr) < DEPTH)
  else $error("write address %0d out of range", waddr);

  // Read data, with the old data where a read meets a write
  a_read_data :
  assert property (@(posedge clk) started && read_checked |-> rdata === expected)
  else $error("read data %h, expected %h", rdata, expected);

endmodule

// The macros give no result for a read that meets a write, so only the model is held to old data
bind bhr_ram_1r1w bhr_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .OLD_DATA_ON_COLLISION(!MAP_TO_MACROS)
) u_ram_1r1w_chk (
    .clk  (clk),
    .re   (re),
    .raddr(raddr),
    .rdata(rdata),
    .we   (we),
    .waddr(waddr),
    .wdata(wdata)
);
`endif
