// Box tester fold and sort
module bhr_box_sort
  import bhr_pkg::*;
  import bhr_box_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      reduce_valid,
    input  to_span_t  reduce_fwd,
    input  axis_set_t reduce_near,
    input  axis_set_t reduce_far,
    input  fp32_t     reduce_closest,
    output logic      result_valid,
    output box_res_t  result_data
);

  typedef struct packed {
    logic                   hit;
    logic [CHILD_IDX_W-1:0] index;
    child_ref_t             child;
    fp32_t                  entry;
  } sort_item_t;

  typedef sort_item_t [CHILDREN-1:0] sort_set_t;

  // Swap two places when the later item belongs first
  function automatic sort_set_t order_pair(sort_set_t items, int first, int second);
    sort_item_t early;
    sort_item_t late;
    sort_set_t  ordered;
    logic       nearer;
    logic       tied_lower;
    early      = items[first];
    late       = items[second];
    ordered    = items;
    nearer     = fp_lt(late.entry, early.entry);
    tied_lower = !fp_lt(early.entry, late.entry) && (late.index < early.index);
    if (late.hit && (!early.hit || nearer || tied_lower)) begin
      ordered[first]  = late;
      ordered[second] = early;
    end
    return ordered;
  endfunction

  function automatic logic [2:0] count_hits(sort_set_t items);
    logic [2:0] count;
    count = '0;
    for (int c = 0; c < CHILDREN; c++) begin
      count = count + 3'(items[c].hit);
    end
    return count;
  endfunction

  // Stage 15: fold the axes in pairs, x with y and z with the ray interval. fp_max and fp_min keep
  // the first operand on a tie, as a chain max(max(max(a, b), c), d) keeps the first of its largest
  // operands, so the pairs match the chain to the sign of a zero.

  fp32_t [CHILDREN-1:0][1:0] pair_near;
  fp32_t [CHILDREN-1:0][1:0] pair_far;

  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      pair_near[c][0] = fp_max(reduce_near[c][0], reduce_near[c][1]);
      pair_near[c][1] = fp_max(reduce_near[c][2], reduce_fwd.ray.tmin);
      pair_far[c][0]  = fp_min(reduce_far[c][0], reduce_far[c][1]);
      pair_far[c][1]  = fp_min(reduce_far[c][2], reduce_closest);
    end
  end

  logic                           fold_valid;
  node_meta_t                     fold_fwd;
  fp32_t      [CHILDREN-1:0][1:0] fold_near;
  fp32_t      [CHILDREN-1:0][1:0] fold_far;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fold_valid <= 1'b0;
    end else begin
      fold_valid <= reduce_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (reduce_valid) begin
      fold_fwd  <= reduce_fwd.meta;
      fold_near <= pair_near;
      fold_far  <= pair_far;
    end
  end

  // Stage 16: fold the pairs into the entry and exit

  fp32_t [CHILDREN-1:0] fold_entry;
  fp32_t [CHILDREN-1:0] fold_exit;

  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      fold_entry[c] = fp_max(fold_near[c][0], fold_near[c][1]);
      fold_exit[c]  = fp_min(fold_far[c][0], fold_far[c][1]);
    end
  end

  logic                      clip_valid;
  node_meta_t                clip_fwd;
  fp32_t      [CHILDREN-1:0] clip_entry;
  fp32_t      [CHILDREN-1:0] clip_exit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_valid <= 1'b0;
    end else begin
      clip_valid <= fold_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fold_valid) begin
      clip_fwd   <= fold_fwd;
      clip_entry <= fold_entry;
      clip_exit  <= fold_exit;
    end
  end

  // Stage 17: decide which children are hit

  sort_set_t clip_items;

  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      clip_items[c].hit   = clip_fwd.live[c] && fp_le(clip_entry[c], clip_exit[c]);
      clip_items[c].index = CHILD_IDX_W'(c);
      clip_items[c].child = clip_fwd.child[c];
      clip_items[c].entry = clip_entry[c];
    end
  end

  // Stages 17 to 19: sort the hit children by entry, lower index first on ties

  logic      [2:0]             sort_valid;
  sort_set_t [2:0]             sort_items;
  logic      [2:0][SLOT_W-1:0] sort_slot;
  logic      [2:0]             sort_level;
  logic      [2:0][       2:0] sort_count;
  sort_set_t                   layer_one;
  sort_set_t                   layer_two;
  sort_set_t                   layer_three;

  always_comb begin
    layer_one   = order_pair(order_pair(clip_items, 0, 1), 2, 3);
    layer_two   = order_pair(order_pair(sort_items[0], 0, 2), 1, 3);
    layer_three = order_pair(sort_items[1], 1, 2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sort_valid <= '0;
    end else begin
      sort_valid <= {sort_valid[1:0], clip_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (clip_valid) begin
      sort_items[0] <= layer_one;
      sort_slot[0]  <= clip_fwd.slot;
      sort_level[0] <= clip_fwd.level;
      sort_count[0] <= count_hits(clip_items);
    end
    if (sort_valid[0]) begin
      sort_items[1] <= layer_two;
      sort_slot[1]  <= sort_slot[0];
      sort_level[1] <= sort_level[0];
      sort_count[1] <= sort_count[0];
    end
    if (sort_valid[1]) begin
      sort_items[2] <= layer_three;
      sort_slot[2]  <= sort_slot[1];
      sort_level[2] <= sort_level[1];
      sort_count[2] <= sort_count[1];
    end
  end

  // Stage 20: clear the places past the hit children

  always_comb begin
    result_data         = '0;
    result_data.slot    = sort_slot[2];
    result_data.level   = sort_level[2];
    result_data.num_hit = sort_count[2];
    for (int c = 0; c < CHILDREN; c++) begin
      if (sort_items[2][c].hit) begin
        result_data.child[c] = sort_items[2][c].child;
        result_data.entry[c] = sort_items[2][c].entry;
      end
    end
  end

  assign result_valid = sort_valid[2];

endmodule
