// APB4 master
module bhr_apb_bfm
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic [          31:0] pwdata,
    output logic [           3:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [          31:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  longint cycle;
  longint done_cycle;
  logic busy;
  int unsigned errors;
  int unsigned accesses;
  int unsigned wait_limit = 10000;

  initial begin
    cycle = 0;
    busy = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // One access; done_cycle is the cycle of the edge that completed it
  task automatic access (input logic write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [31:0] wdata, input logic [3:0] strb,
                         output logic [31:0] rdata, output logic slverr);
    int waited;
    while (busy) @(posedge clk);
    busy = 1'b1;

    // setup phase
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? wdata : 32'h0;
    pstrb <= write ? strb : 4'h0;
    pprot <= 3'b000;

    // access phase until pready
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > int'(wait_limit))
        $fatal(1, "apb bfm: no pready within %0d cycles at %h", wait_limit, addr);
    end while (!(pready && rst_n));
    rdata = prdata;
    slverr = pslverr;
    done_cycle = cycle;
    psel <= 1'b0;
    penable <= 1'b0;
    accesses++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hf);
    longint done;
    write_timed(addr, data, done, strb);
  endtask

  // Write that also gives the cycle of its completing edge
  task automatic write_timed(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                             output longint done, input logic [3:0] strb = 4'hf);
    logic [31:0] rdata;
    logic slverr;
    access (1'b1, addr, data, strb, rdata, slverr);
    done = done_cycle;
    if (slverr) begin
      errors++;
      $error("apb bfm: write %h to %h returned PSLVERR", data, addr);
    end
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    logic slverr;
    access (1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr) begin
      errors++;
      $error("apb bfm: read of %h returned PSLVERR", addr);
    end
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      errors++;
      $error("apb bfm: read of %h gave %h, expected %h under mask %h", addr, data, expected, mask);
    end
  endtask

  task automatic write_expect_error(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                    input logic [3:0] strb = 4'hf);
    logic [31:0] rdata;
    logic slverr;
    access (1'b1, addr, data, strb, rdata, slverr);
    if (!slverr) begin
      errors++;
      $error("apb bfm: write %h to %h was expected to return PSLVERR", data, addr);
    end
  endtask

  task automatic read_expect_error(input logic [APB_ADDR_W-1:0] addr);
    logic [31:0] data;
    logic slverr;
    access (1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (!slverr || (data != 32'h0)) begin
      errors++;
      $error("apb bfm: read of %h was expected to return zero with PSLVERR, got %h and %b", addr,
             data, slverr);
    end
  endtask

  // Context register address
  function automatic logic [APB_ADDR_W-1:0] ctx_reg(int ctx, logic [7:0] offset);
    return REG_CTX_BASE + APB_ADDR_W'(ctx * REG_CTX_STRIDE) + APB_ADDR_W'(offset);
  endfunction

endmodule
