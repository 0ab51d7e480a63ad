// Release picker
module bhr_bin_pick #(
    parameter int WIDTH = 8,
    parameter int PICKS = 2,
    parameter int SEGMENTS = 1
) (
    input  logic [   WIDTH-1:0]            request,
    output logic [   PICKS-1:0][WIDTH-1:0] grant,
    output logic [   PICKS-1:0]            granted,
    output logic [   PICKS-1:0][SEGMENTS-1:0] segment,
    output logic [SEGMENTS-1:0]            overflow
);

  localparam int LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam int SEGMENT_W = WIDTH / SEGMENTS;
  localparam int PLANES = PICKS + 1;

  // Running counts in thermometer planes: plane j of a bit is set when more than j requests
  // lie at or below it. Counts saturate one above the picks, so that a segment end tells
  // whether every request up to it was granted.
  logic [PLANES-1:0][WIDTH-1:0] leaf;
  logic [PLANES-1:0][WIDTH-1:0] running;

  always_comb begin
    leaf    = '0;
    leaf[0] = request;
  end

  // Kogge-Stone prefix, each level adding the counts one span lower
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    logic [PLANES-1:0][WIDTH-1:0] previous;
    logic [PLANES-1:0][WIDTH-1:0] lower;
    logic [PLANES-1:0][WIDTH-1:0] sum;

    if (level == 0) begin : g_first
      assign previous = leaf;
    end else begin : g_next
      assign previous = g_level[level-1].sum;
    end

    for (genvar j = 0; j < PLANES; j++) begin : g_plane
      assign lower[j] = previous[j] << (1 << level);
    end

    always_comb begin
      for (int j = 0; j < PLANES; j++) begin
        sum[j] = previous[j] | lower[j];
        for (int i = 0; i < j; i++) begin
          sum[j] |= previous[i] & lower[j-1-i];
        end
      end
    end
  end

  assign running = g_level[LEVELS-1].sum;

  // Grant pick p to the request with exactly p requests below it
  logic [PICKS-1:0][WIDTH-1:0] below;

  for (genvar j = 0; j < PICKS; j++) begin : g_below
    assign below[j] = running[j] << 1;
  end

  assign grant[0] = request & ~below[0];

  for (genvar p = 1; p < PICKS; p++) begin : g_grant
    assign grant[p] = request & below[p-1] & ~below[p];
  end

  // Read whether each pick is granted, and in which segment, from the counts at the segment ends,
  // which is far shallower than an OR over the grants
  for (genvar p = 0; p < PICKS; p++) begin : g_granted
    assign granted[p] = running[p][WIDTH-1];
    assign segment[p][0] = running[p][SEGMENT_W-1];

    for (genvar s = 1; s < SEGMENTS; s++) begin : g_segment
      assign segment[p][s] = running[p][(s+1)*SEGMENT_W-1] && !running[p][s*SEGMENT_W-1];
    end
  end

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_overflow
    assign overflow[s] = running[PICKS][(s+1)*SEGMENT_W-1];
  end

endmodule
