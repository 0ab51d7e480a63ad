// Free list of one store bank
module bhr_bin_free #(
    parameter  int DEPTH  = 512,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    input logic              push,
    input logic [ADDR_W-1:0] push_addr,

    output logic              head_valid,
    output logic [ADDR_W-1:0] head_addr,
    input  logic              pop,

    output logic [ADDR_W:0] count
);

  // Prefetched addresses let the bank give one entry every cycle despite the read latency; three
  // would do, four keep the buffer a power of two
  localparam int PREFETCH = 4;
  localparam int PREFETCH_W = $clog2(PREFETCH + 1);
  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

  logic                  filling;
  logic [      ADDR_W:0] write_ptr;
  logic [      ADDR_W:0] read_ptr;
  logic [      ADDR_W:0] stored;
  logic                  ram_write;
  logic [    ADDR_W-1:0] ram_wdata;
  logic                  fetch;
  logic                  fetched;
  logic [    ADDR_W-1:0] fetch_data;
  logic [PREFETCH_W-1:0] buffer_count;

  // The fetch rule keeps the prefetch buffer from overfilling, so its ready and free are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PREFETCH_W-1:0] buffer_free;
  logic                  buffer_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign init_done = !filling;
  assign stored = write_ptr - read_ptr;

  // Write every address once after reset, then the entries freed by the drain; the RAM
  // enables are held low in reset because the flops behind them start unknown
  assign ram_write = rst_n && (filling || push);
  assign ram_wdata = filling ? write_ptr[ADDR_W-1:0] : push_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling   <= 1'b1;
      write_ptr <= '0;
    end else begin
      if (ram_write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (filling && write_ptr[ADDR_W-1:0] == LAST) begin
        filling <= 1'b0;
      end
    end
  end

  // Fetch ahead while the prefetch buffer, counting the read in flight, has room
  assign fetch = rst_n && (stored != '0) && (32'(buffer_count) + 32'(fetched) < PREFETCH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      fetched  <= 1'b0;
    end else begin
      fetched <= fetch;
      if (fetch) begin
        read_ptr <= read_ptr + 1'b1;
      end
    end
  end

  bhr_ram_1r1w #(
      .WIDTH(ADDR_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .re   (fetch),
      .raddr(read_ptr[ADDR_W-1:0]),
      .rdata(fetch_data),
      .we   (ram_write),
      .waddr(write_ptr[ADDR_W-1:0]),
      .wdata(ram_wdata)
  );

  bhr_fifo #(
      .T    (logic [ADDR_W-1:0]),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetched),
      .in_ready (buffer_ready),
      .in_data  (fetch_data),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head_addr),
      .count    (buffer_count),
      .free     (buffer_free)
  );

  assign count = stored + (ADDR_W + 1)'(fetched) + (ADDR_W + 1)'(buffer_count);

endmodule
