// One-read one-write RAM wrapper
module bhr_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // Arrays up to this size stay in flops
  localparam int MACRO_MIN_BITS = 4096;

  // ASAP7 register-file macros
  localparam int NUM_MACROS = 3;

  function automatic int macro_width(int index);
    case (index)
      0: return 64;  // fakeregfile_128x64
      1: return 64;  // fakeregfile_64x64
      default: return 46;  // fakeregfile_32x46
    endcase
  endfunction

  function automatic int macro_depth(int index);
    case (index)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  // Footprints are the LEF sizes grown by the 2 um placement halo, in square um
  function automatic int macro_footprint(int index);
    case (index)
      0: return 465;
      1: return 396;
      default: return 210;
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

  // Behavioral model, which returns the old data when a read meets a write to its address
  if (!MAP_TO_MACROS) begin : g_model
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        memory[waddr] <= wdata;
      end
    end

    // Poison read data outside the cycle after a read, so that no user relies on a hold
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= memory[raddr];
      end else begin
        rdata <= 'x;
      end
    end
  end

`ifdef BHR_USE_MACROS
  // Macro tiling, whose read of an address being written is undefined because no macro model gives it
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
    logic [MACRO_ADDR_W-1:0]             macro_raddr;
    logic [MACRO_ADDR_W-1:0]             macro_waddr;
    logic [       ROW_W-1:0]             read_row;
    logic [       ROW_W-1:0]             write_row;

    assign wide_wdata = WIDE_W'(wdata);

    // Split the addresses into row and macro word, and select the row that was read
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_q;

      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign read_row = raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row = waddr[ADDR_W-1:MACRO_ADDR_W];

      always_ff @(posedge clk) begin
        if (re) begin
          read_row_q <= read_row;
        end
      end

      assign rdata = row_rdata[read_row_q][WIDTH-1:0];
    end else begin : g_one_row
      assign macro_raddr = MACRO_ADDR_W'(raddr);
      assign macro_waddr = MACRO_ADDR_W'(waddr);
      assign read_row = '0;
      assign write_row = '0;
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = re && (read_row == ROW_W'(r));
      assign write_enable = we && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        // Write every bit, because the wrapper has no mask
        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end
  end
`endif

endmodule
