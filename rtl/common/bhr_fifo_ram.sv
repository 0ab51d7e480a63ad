// FIFO in a RAM with a two-entry output stage
module bhr_fifo_ram #(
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

  localparam int WIDTH = $bits(T);
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam int OUT_DEPTH = 2;

  // Entries are held, oldest first, in the output stage, then in the read in flight, then in the
  // RAM. A read is started only while the output stage will have room for its data, and the input
  // bypasses the RAM while the RAM holds nothing, so the head is in the output stage whenever the
  // FIFO holds an entry.
  logic               push;
  logic               pop;
  logic               bypass;
  logic               ram_write;
  logic               ram_read;
  logic               read_pending;
  logic [COUNT_W-1:0] ram_count;
  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] read_ptr;
  logic [  WIDTH-1:0] ram_rdata;
  logic [        1:0] out_count;
  logic [        1:0] out_kept;
  logic [        1:0] out_room_used;
  T                   out_entries   [OUT_DEPTH];
  T                   first_arrival;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign in_ready = (count != FULL) || out_ready;
  assign out_valid = (out_count != '0);
  assign out_data = out_entries[0];
  assign free = FULL - count;

  // Route the input and start reads
  assign out_kept = out_count - 2'(pop);
  assign out_room_used = out_kept + 2'(read_pending);
  assign bypass = push && (ram_count == '0) && (out_room_used < 2'(OUT_DEPTH));
  assign ram_write = push && !bypass;
  assign ram_read = (ram_count != '0) && (out_room_used < 2'(OUT_DEPTH));

  // Gate the RAM enables with the reset, because the enables must be known from the first edge
  bhr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .re   (ram_read && rst_n),
      .raddr(read_ptr),
      .rdata(ram_rdata),
      .we   (ram_write && rst_n),
      .waddr(write_ptr),
      .wdata(in_data)
  );

  // Fill the output stage behind the kept entries: the read data first, then the bypassed input
  assign first_arrival = read_pending ? T'(ram_rdata) : in_data;

  always_ff @(posedge clk) begin
    case (out_kept)
      2'd0: begin
        out_entries[0] <= first_arrival;
        out_entries[1] <= in_data;
      end
      2'd1: begin
        out_entries[0] <= pop ? out_entries[1] : out_entries[0];
        out_entries[1] <= first_arrival;
      end
      default: ;
    endcase
  end

  // Advance the pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
      out_count    <= '0;
      count        <= '0;
    end else begin
      if (ram_write) begin
        write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
      end
      if (ram_read) begin
        read_ptr <= (read_ptr == LAST) ? '0 : read_ptr + 1'b1;
      end
      ram_count    <= ram_count + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      read_pending <= ram_read;
      out_count    <= out_room_used + 2'(bypass);
      count        <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

endmodule
