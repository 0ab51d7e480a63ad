// Single-port RAM checker
`ifndef SYNTHESIS
module bhr_ram_1p_chk #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wdata,
    input logic [ WIDTH-1:0] rdata
);

  // Shadow contents, checked only where written, because the RAM starts undefined
  logic [WIDTH-1:0] shadow       [DEPTH];
  logic [DEPTH-1:0] written;
  logic             read_checked;
  logic             started;
  logic [WIDTH-1:0] expected;

  // Skip the first edge, where a random start state leaves the read flag undefined, as it does
  // the enables before a registered reset reaches them
  initial begin
    written = '0;
    started = 1'b0;
    @(posedge clk);
    started = 1'b1;
  end

  always @(posedge clk) begin
    if (en && we && int'(addr) < DEPTH) begin
      shadow[addr]  <= wdata;
      written[addr] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    read_checked <= en && !we && int'(addr) < DEPTH && written[addr];
    expected     <= shadow[addr];
  end

  // Requests
  a_known_controls :
  assert property (@(posedge clk) started |-> !$isunknown({en, we}))
  else $error("unknown enable or write enable");

  a_addr_in_range :
  assert property (@(posedge clk) en |-> !$isunknown(addr) && int'(addr) < DEPTH)
  else $error("address %0d out of range", addr);

  // Read data
  a_read_data :
  assert property (@(posedge clk) started && read_checked |-> rdata === expected)
  else $error("read data %h, expected %h", rdata, expected);

endmodule

bind bhr_ram_1p bhr_ram_1p_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_1p_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);
`endif
