// Single-port RAM bench for one shape
module bhr_ram_1p_bench #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int MACRO = -1,
    parameter int COLUMNS = 0,
    parameter int ROWS = 0
) (
    input  logic clk,
    input  int   cycles,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef bhr_ram_tb_pkg::ram_shape#(WIDTH, DEPTH) shape;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  // Reference contents and the read in flight
  logic [ WIDTH-1:0] model          [int];
  logic              pending;
  logic [ WIDTH-1:0] pending_data;
  int                pending_addr;
  int                enable_percent;
  int                write_percent;
  int                hot_base;
  int                reads_checked;
  int                writes;

  bhr_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Check the read of the previous cycle, then apply this cycle to the reference
  always @(posedge clk) begin
    shape::check_read(pending, pending_addr, rdata, pending_data, reads_checked, errors);
    pending = 1'b0;
    if (en && !we && model.exists(int'(addr))) begin
      pending = 1'b1;
      pending_addr = int'(addr);
      pending_data = model[int'(addr)];
    end
    if (en && we) begin
      model[int'(addr)] = wdata;
      writes++;
    end
  end

  task automatic drive_cycle();
    @(negedge clk);
    en = ($urandom_range(99) < enable_percent);
    we = ($urandom_range(99) < write_percent);
    addr = shape::random_addr(hot_base);
    wdata = shape::random_word();
    shape::move_window(hot_base);
  endtask

  task automatic run_phase(int percent_enable, int percent_write, int length);
    enable_percent = percent_enable;
    write_percent  = percent_write;
    repeat (length) drive_cycle();
  endtask

  task automatic access (logic write, int index, logic [WIDTH-1:0] data);
    @(negedge clk);
    en = 1'b1;
    we = write;
    addr = ADDR_W'(index);
    wdata = data;
  endtask

`ifdef BHR_USE_MACROS
  // Compare the tiling with the one expected from the macro sizes
  if (MACRO >= 0) begin : g_tiling_check
    initial begin
      #1;
      shape::check_tiling(MACRO, COLUMNS, ROWS, u_dut.g_macro.MACRO, u_dut.g_macro.COLUMNS,
                          u_dut.g_macro.ROWS, errors);
    end
  end
`endif

  initial begin
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    writes = 0;
    pending = 1'b0;
    hot_base = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // Write every word, read it back, then write and read each word back to back
    for (int index = 0; index < DEPTH; index++) begin
      access (1'b1, index, shape::random_word());
    end
    for (int index = DEPTH - 1; index >= 0; index--) begin
      access (1'b0, index, shape::random_word());
    end
    for (int index = 0; index < DEPTH; index += 1 + DEPTH / 37) begin
      access (1'b1, index, shape::random_word());
      access (1'b0, index, shape::random_word());
    end

    // Random traffic
    run_phase(80, 50, cycles / 3);
    run_phase(100, 20, cycles / 3);
    run_phase($urandom_range(100), $urandom_range(100), cycles / 3);
    @(negedge clk);
    en = 1'b0;
    @(posedge clk);
    #1;

    shape::report(writes, reads_checked, errors);
    done = 1'b1;
  end

endmodule
