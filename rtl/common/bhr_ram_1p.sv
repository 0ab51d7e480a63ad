// Single-port RAM wrapper
module bhr_ram_1p #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Arrays up to this size stay in flops
  localparam int MACRO_MIN_BITS = 4096;

  // ASAP7 one-port macros
  localparam int NUM_MACROS = 15;

  function automatic int macro_width(int index);
    case (index)
      0: return 256;  // fakeram7_256x256
      1: return 256;  // fakeram7_64x256
      2: return 128;  // fakeram_256x128
      3: return 64;  // fakeram_256x64
      4: return 64;  // fakeram7_128x64
      5: return 39;  // fakeram7_2048x39
      6: return 34;  // fakeram7_256x34
      7: return 32;  // fakeram7_256x32
      8: return 8;  // fakeram_512x8
      9: return 46;  // fakeram_32x46
      10: return 28;  // fakeram7_64x28
      11: return 25;  // fakeram7_64x25
      12: return 22;  // fakeram_64x22
      13: return 21;  // fakeram7_64x21
      default: return 20;  // fakeram_64x20
    endcase
  endfunction

  function automatic int macro_depth(int index);
    case (index)
      0: return 256;
      1: return 64;
      2: return 256;
      3: return 256;
      4: return 128;
      5: return 2048;
      6: return 256;
      7: return 256;
      8: return 512;
      9: return 32;
      default: return 64;
    endcase
  endfunction

  // Footprints are the LEF sizes grown by the 2 um placement halo, in square um
  function automatic int macro_footprint(int index);
    case (index)
      0: return 3278;
      1: return 1892;
      2: return 1823;
      3: return 953;
      4: return 530;
      5: return 4151;
      6: return 595;
      7: return 569;
      8: return 376;
      9: return 153;
      10: return 186;
      11: return 171;
      12: return 150;
      13: return 145;
      default: return 142;
    endcase
  endfunction

  // Pick the macro whose tiling has the smallest footprint
  function automatic int best_macro(int width, int depth);
    int best = 0;
    int best_cost = 0;
    for (int index = 0; index < NUM_MACROS; index++) begin
      int tiles;
      int cost;
      tiles = ((width + macro_width(index) - 1) / macro_width(index)) *
          ((depth + macro_depth(index) - 1) / macro_depth(index));
      cost = tiles * macro_footprint(index);
      if (index == 0 || cost < best_cost) begin
        best = index;
        best_cost = cost;
      end
    end
    return best;
  endfunction

`ifdef BHR_USE_MACROS
  localparam bit MACROS_PRESENT = 1'b1;
`else
  localparam bit MACROS_PRESENT = 1'b0;
`endif
  localparam bit MAP_TO_MACROS = MACROS_PRESENT && (WIDTH * DEPTH > MACRO_MIN_BITS);

  // Behavioral model
  if (!MAP_TO_MACROS) begin : g_model
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory[addr] <= wdata;
      end
    end

    // Poison read data outside the cycle after a read, so that no user relies on a hold
    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= memory[addr];
      end else begin
        rdata <= 'x;
      end
    end
  end

`ifdef BHR_USE_MACROS
  // Macro tiling
  if (MAP_TO_MACROS) begin : g_macro
    localparam int MACRO = best_macro(WIDTH, DEPTH);
    localparam int MACRO_WIDTH = macro_width(MACRO);
    localparam int MACRO_DEPTH = macro_depth(MACRO);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int WIDE_W = COLUMNS * MACRO_WIDTH;

    logic [      WIDE_W-1:0]             wide_wdata;
    logic [        ROWS-1:0][WIDE_W-1:0] row_rdata;
    logic [MACRO_ADDR_W-1:0]             macro_addr;
    logic [       ROW_W-1:0]             row;

    assign wide_wdata = WIDE_W'(wdata);

    // Split the address into row and macro word, and select the row that was read
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row;

      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];

      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row <= row;
        end
      end

      assign rdata = row_rdata[read_row][WIDTH-1:0];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row = '0;
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_enable;

      assign row_enable = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        case (MACRO)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          2: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          3: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          5: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          7: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          8: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          9: begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          10: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          11: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          12: begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          13: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          default:
          begin : g_64x20
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
        endcase
      end
    end
  end
`endif

endmodule
