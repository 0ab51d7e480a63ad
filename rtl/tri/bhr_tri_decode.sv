// Triangle pick and dequantization
module bhr_tri_decode
  import bhr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  tri_in_t                in_data,
    output logic                   out_valid,
    output logic      [SLOT_W-1:0] out_slot,
    output logic                   out_level,
    output logic                   out_opaque,
    output logic      [      31:0] out_prim_id,
    output vec3_t     [       2:0] out_vertex
);

  localparam int AXES = 3;
  localparam int CORNERS = 3;
  localparam int LEAD_W = $clog2(QTRI_OFFSET_W);
  localparam int BIASED_W = FP_EXP_W + 2;
  localparam int EXP_BIAS = 127;
  localparam int BIAS_TOP = EXP_BIAS + QTRI_OFFSET_W - 1;
  localparam logic [FP_EXP_W-1:0] EXP_INF = '1;

  typedef fp32_t [AXES-1:0] axes_t;
  typedef logic signed [FP_EXP_W-1:0] scale_exp_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              level;
    logic              opaque;
    logic [31:0]       prim_id;
  } meta_t;

  function automatic logic [QTRI_OFFSET_W-1:0] offset_of(qvertex_t vertex, int axis);
    case (axis)
      0:       return vertex.x;
      1:       return vertex.y;
      default: return vertex.z;
    endcase
  endfunction

  function automatic fp32_t corner_of(vec3_t vertex, int axis);
    case (axis)
      0:       return vertex.x;
      1:       return vertex.y;
      default: return vertex.z;
    endcase
  endfunction

  // Pick the triangle (stage 1)

  // The reserved bits of either format are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  qtri_line_t                                     line;
  tri_rec_t                                       record;
  /* verilator lint_on UNUSEDSIGNAL */
  vec3_t       [CORNERS-1:0]                      record_vertex;
  qtri_index_t                                    index;
  logic        [CORNERS-1:0][QTRI_VERTEX_W-1:0] corner_index;
  logic        [CORNERS-1:0]                      corner_absent;
  logic                                           forced_miss;
  logic        [QTRI_PER_LINE-1:0]                opaque_bits;
  qvertex_t    [CORNERS-1:0]                      picked;
  axes_t       [CORNERS-1:0]                      pick_value_next;
  axes_t                                          pick_addend_next;
  scale_exp_t  [   AXES-1:0]                      line_exp;
  meta_t                                          pick_meta_next;

  assign record = in_data.rec;
  assign record_vertex[0] = record.v0;
  assign record_vertex[1] = record.v1;
  assign record_vertex[2] = record.v2;
  assign line = qtri_line_t'(in_data.rec);
  assign index = line.index[in_data.pick.index];
  assign corner_index[0] = index.v0;
  assign corner_index[1] = index.v1;
  assign corner_index[2] = index.v2;
  assign line_exp[0] = line.exp_x;
  assign line_exp[1] = line.exp_y;
  assign line_exp[2] = line.exp_z;

  // Vertices 6 and 7 do not exist, and their triangle is a miss
  always_comb begin
    for (int c = 0; c < CORNERS; c++) begin
      corner_absent[c] = corner_index[c] >= QTRI_VERTEX_W'(QTRI_VERTICES);
      picked[c] = corner_absent[c] ? '0 : line.vertex[corner_index[c]];
    end
  end

  assign forced_miss = |corner_absent;
  assign opaque_bits = line.opaque[QTRI_PER_LINE-1:0];

  // Send an FP32 record through the adders with -0 as the addend, which returns every value but a
  // NaN unchanged, and a NaN still misses. Mark a forced miss with a NaN origin, which makes every
  // vertex a NaN and so the triangle a miss in the test.
  always_comb begin
    for (int c = 0; c < CORNERS; c++) begin
      for (int a = 0; a < AXES; a++) begin
        pick_value_next[c][a] = in_data.pick.quant ?
            fp32_t'(offset_of(picked[c], a)) : corner_of(record_vertex[c], a);
      end
    end
    for (int a = 0; a < AXES; a++) begin
      if (!in_data.pick.quant) begin
        pick_addend_next[a] = FP_NEG_ZERO;
      end else if (forced_miss) begin
        pick_addend_next[a] = FP_QNAN;
      end else begin
        pick_addend_next[a] = corner_of(line.org, a);
      end
    end
  end

  // Take the primitive index and the OPAQUE bit of the triangle
  always_comb begin
    pick_meta_next.slot  = in_data.slot;
    pick_meta_next.level = in_data.level;
    if (in_data.pick.quant) begin
      pick_meta_next.opaque  = opaque_bits[in_data.pick.index];
      pick_meta_next.prim_id = line.prim_base + 32'(in_data.pick.index);
    end else begin
      pick_meta_next.opaque  = record.flags[TRI_FLAG_OPAQUE];
      pick_meta_next.prim_id = record.prim_id;
    end
  end

  logic                       pick_valid;
  logic                       pick_quant;
  meta_t                      pick_meta;
  axes_t      [CORNERS-1:0]   pick_value;
  axes_t                      pick_addend;
  scale_exp_t [   AXES-1:0]   pick_exp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      pick_quant  <= in_data.pick.quant;
      pick_meta   <= pick_meta_next;
      pick_value  <= pick_value_next;
      pick_addend <= pick_addend_next;
      pick_exp    <= line_exp;
    end
  end

  // Scale the offsets by 2^exp (stage 2)

  // A product is exact unless it overflows. Only exponents -128 and -127 give a denormal product,
  // and its ulp of 2^-149 divides 2^-128, so it needs no rounding either.
  logic  [CORNERS-1:0][AXES-1:0]                  scale_zero;
  logic  [CORNERS-1:0][AXES-1:0]                  scale_overflow;
  logic  [CORNERS-1:0][AXES-1:0]                  scale_denormal;
  logic  [CORNERS-1:0][AXES-1:0][ LEAD_W-1:0]     lead_zeros;
  logic  [CORNERS-1:0][AXES-1:0][QTRI_OFFSET_W-1:0] normalized;
  logic  [CORNERS-1:0][AXES-1:0][BIASED_W-1:0]    biased;
  axes_t [CORNERS-1:0]                            product;

  always_comb begin
    for (int c = 0; c < CORNERS; c++) begin
      for (int a = 0; a < AXES; a++) begin
        logic [QTRI_OFFSET_W-1:0] offset;
        offset = pick_value[c][a][QTRI_OFFSET_W-1:0];

        // Count the leading zeros and normalize
        lead_zeros[c][a] = LEAD_W'(QTRI_OFFSET_W - 1);
        for (int bit_index = 0; bit_index < QTRI_OFFSET_W; bit_index++) begin
          if (offset[bit_index]) lead_zeros[c][a] = LEAD_W'(QTRI_OFFSET_W - 1 - bit_index);
        end
        normalized[c][a] = offset << lead_zeros[c][a];
        biased[c][a] = BIASED_W'(signed'(pick_exp[a])) + BIASED_W'(BIAS_TOP) -
            BIASED_W'(lead_zeros[c][a]);

        scale_zero[c][a] = offset == '0;
        scale_overflow[c][a] = !scale_zero[c][a] && !biased[c][a][BIASED_W-1] &&
            (biased[c][a] >= BIASED_W'(EXP_INF));
        scale_denormal[c][a] = !scale_zero[c][a] &&
            (biased[c][a][BIASED_W-1] || biased[c][a] == '0);

        // Pack the product
        if (scale_zero[c][a]) begin
          product[c][a] = FP_POS_ZERO;
        end else if (scale_overflow[c][a]) begin
          product[c][a] = FP_POS_INF;
        end else if (scale_denormal[c][a]) begin
          product[c][a] = pick_exp[a][0] ? {9'd0, offset[0], 22'd0} : {9'd0, offset[1:0], 21'd0};
        end else begin
          product[c][a] = {1'b0, biased[c][a][FP_EXP_W-1:0], normalized[c][a][QTRI_OFFSET_W-2:0],
                           (FP_MAN_W - QTRI_OFFSET_W + 1)'(0)};
        end
      end
    end
  end

  logic                 scale_valid;
  meta_t                scale_meta;
  axes_t [CORNERS-1:0]  scale_value;
  axes_t                scale_addend;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_valid <= 1'b0;
    end else begin
      scale_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      scale_meta   <= pick_meta;
      scale_value  <= pick_quant ? product : pick_value;
      scale_addend <= pick_addend;
    end
  end

  // Add the origin (stages 3 to 5)

  axes_t [CORNERS-1:0] sum;

  for (genvar c = 0; c < CORNERS; c++) begin : g_corner
    for (genvar a = 0; a < AXES; a++) begin : g_axis
      bhr_fp_add u_add (
          .clk(clk),
          .a  (scale_value[c][a]),
          .b  (scale_addend[a]),
          .rm (RM_RNE),
          .y  (sum[c][a])
      );
    end
  end

  meta_t out_meta;

  bhr_pipe #(
      .T     (meta_t),
      .STAGES(FP_ADD_LAT)
  ) u_meta_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale_valid),
      .in_data  (scale_meta),
      .out_valid(out_valid),
      .out_data (out_meta)
  );

  assign out_slot    = out_meta.slot;
  assign out_level   = out_meta.level;
  assign out_opaque  = out_meta.opaque;
  assign out_prim_id = out_meta.prim_id;

  always_comb begin
    for (int c = 0; c < CORNERS; c++) begin
      out_vertex[c].x = sum[c][0];
      out_vertex[c].y = sum[c][1];
      out_vertex[c].z = sum[c][2];
    end
  end

endmodule
