// RAM macro models for netlist simulation

// These take the place of the models of dv/common/macros behind the same macro shells, and differ in
// what an unknown control does to the words.

// Single-port macro. Read data is valid only in the cycle after a read, as the RAM wrappers promise, and an
// unknown enable or address spoils the words it may reach.
module bhr_fakeram_model #(
    parameter  int WIDTH  = 256,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Write the word, or spoil the words that an unknown control may have written
  always @(posedge clk) begin
    if ((ce_in !== 1'b0) && (we_in !== 1'b0)) begin
      if ($isunknown(addr_in)) begin
        for (int word = 0; word < DEPTH; word++) memory[word] <= 'x;
      end else if ((ce_in === 1'b1) && (we_in === 1'b1)) begin
        memory[addr_in] <= wd_in;
      end else begin
        memory[addr_in] <= 'x;
      end
    end
  end

  // Read the word, with unknown data outside the cycle after a clean read
  always @(posedge clk) begin
    if ((ce_in === 1'b1) && (we_in === 1'b0) && !$isunknown(addr_in)) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

// One read and one write port, with a bit mask on the write. A read of the word written at the same edge
// is unknown, because the wrappers leave it undefined.
module bhr_fakeregfile_model #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 128,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic             write_now;

  // Write the masked bits, or spoil the words that an unknown control may have written
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        for (int word = 0; word < DEPTH; word++) memory[word] <= 'x;
      end else if (wen_in === 1'b1) begin
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (wmask_in[bit_index] === 1'b1) begin
            memory[waddr_in][bit_index] <= wdata_in[bit_index];
          end else if (wmask_in[bit_index] !== 1'b0) begin
            memory[waddr_in][bit_index] <= 1'bx;
          end
        end
      end else begin
        memory[waddr_in] <= 'x;
      end
    end
  end

  // Read the old word, unknown if the same edge writes it
  assign write_now = (wen_in !== 1'b0) && ($isunknown(waddr_in) || (waddr_in == raddr_in));

  always @(posedge rclk) begin
    if ((ren_in === 1'b1) && !$isunknown(raddr_in) && !write_now) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
