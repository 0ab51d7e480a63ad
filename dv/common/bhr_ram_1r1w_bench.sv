// One-read one-write RAM bench for one shape
module bhr_ram_1r1w_bench #(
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

  // A read that meets a write returns the old data, except on macros, which leave it undefined
`ifdef BHR_USE_MACROS
  localparam bit OLD_DATA_ON_COLLISION = (WIDTH * DEPTH <= 4096);
`else
  localparam bit OLD_DATA_ON_COLLISION = 1'b1;
`endif

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  // Reference contents and the read in flight
  logic [ WIDTH-1:0] model              [int];
  logic              pending;
  logic [ WIDTH-1:0] pending_data;
  int                pending_addr;
  int                read_percent;
  int                write_percent;
  int                hot_base;
  int                reads_checked;
  int                collisions_checked;
  int                collisions_skipped;
  int                writes;

  bhr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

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

  // Check the read of the previous cycle, then apply this cycle to the reference
  always @(posedge clk) begin
    shape::check_read(pending, pending_addr, rdata, pending_data, reads_checked, errors);
    pending = 1'b0;
    if (re && model.exists(int'(raddr))) begin
      if (we && waddr == raddr && !OLD_DATA_ON_COLLISION) begin
        collisions_skipped++;
      end else begin
        pending = 1'b1;
        pending_addr = int'(raddr);
        pending_data = model[int'(raddr)];
        if (we && waddr == raddr) begin
          collisions_checked++;
        end
      end
    end
    if (we) begin
      model[int'(waddr)] = wdata;
      writes++;
    end
  end

  task automatic drive_cycle(int collision_percent);
    @(negedge clk);
    re = ($urandom_range(99) < read_percent);
    we = ($urandom_range(99) < write_percent);
    raddr = shape::random_addr(hot_base);
    waddr = ($urandom_range(99) < collision_percent) ? raddr : shape::random_addr(hot_base);
    wdata = shape::random_word();
    shape::move_window(hot_base);
  endtask

  task automatic run_phase(int percent_read, int percent_write, int percent_collision, int length);
    read_percent  = percent_read;
    write_percent = percent_write;
    repeat (length) drive_cycle(percent_collision);
  endtask

  task automatic access (logic read, int read_index, logic write, int write_index);
    @(negedge clk);
    re = read;
    raddr = ADDR_W'(read_index);
    we = write;
    waddr = ADDR_W'(write_index);
    wdata = shape::random_word();
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    collisions_checked = 0;
    collisions_skipped = 0;
    writes = 0;
    pending = 1'b0;
    hot_base = 0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;

    // Write every word, then read each while writing it, then read the new data behind
    for (int index = 0; index < DEPTH; index++) begin
      access (1'b0, 0, 1'b1, index);
    end
    for (int index = 0; index < DEPTH; index++) begin
      access (1'b1, index, 1'b1, index);
    end
    for (int index = 0; index < DEPTH; index++) begin
      access (1'b1, index, 1'b1, (index + 1) % DEPTH);
    end

    // Random traffic, with reads often meeting writes
    run_phase(70, 70, 20, cycles / 3);
    run_phase(100, 100, 50, cycles / 3);
    run_phase($urandom_range(100), $urandom_range(100), $urandom_range(50), cycles / 3);
    @(negedge clk);
    re = 1'b0;
    we = 1'b0;
    @(posedge clk);
    #1;

    shape::report(writes, reads_checked, errors);
    $display("%0dx%0d: %0d reads met a write to their address and were checked, %0d were not",
             DEPTH, WIDTH, collisions_checked, collisions_skipped);
    done = 1'b1;
  end

endmodule
