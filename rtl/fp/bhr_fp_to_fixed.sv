// FP32 to fixed-point fraction
module bhr_fp_to_fixed
  import bhr_pkg::*;
(
    input  logic        clk,
    input  fp32_t       a,
    input  logic  [2:0] bits,
    output logic  [3:0] q
);

  localparam int Q_W = 4;
  localparam int LEAD_BITS = Q_W - 1;
  localparam logic [FP_EXP_W-1:0] EXP_HALF = 8'd126;
  localparam logic [FP_EXP_W-1:0] EXP_ONE = 8'd127;
  localparam logic [FP_EXP_W-1:0] EXP_MIN = EXP_HALF - FP_EXP_W'(LEAD_BITS);

  typedef struct packed {
    logic                sign;
    logic [FP_EXP_W-1:0] exp;
    logic [FP_MAN_W-1:0] man;
  } fields_t;

  fields_t           a_fields;
  logic    [    2:0] width;
  logic    [Q_W-1:0] full_scale;
  logic    [Q_W-1:0] sixteenths;
  logic    [Q_W-1:0] result;

  always_comb begin
    a_fields   = a;

    // Widths above the output size behave as the output size
    width      = (bits > 3'(Q_W)) ? 3'(Q_W) : bits;
    full_scale = Q_W'((5'd1 << width) - 5'd1);

    // Take floor(a * 16) of a value in [0, 1), then drop the unwanted low bits
    if (a_fields.exp >= EXP_MIN) begin
      sixteenths = {1'b1, a_fields.man[FP_MAN_W-1-:LEAD_BITS]} >> (EXP_HALF - a_fields.exp);
    end else begin
      sixteenths = '0;
    end

    if (a_fields.sign || fp_is_nan(a)) begin
      result = '0;
    end else if (a_fields.exp >= EXP_ONE) begin
      result = full_scale;
    end else begin
      result = sixteenths >> (3'(Q_W) - width);
    end
  end

  always_ff @(posedge clk) begin
    q <= result;
  end

endmodule
