// Box tester
module bhr_box
  import bhr_pkg::*;
  import bhr_box_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          bhr_credit_if.dst     node_in,
          bhr_pipe_if.dst       world_ray_wr,
          bhr_pipe_if.dst       inst_ray_wr,
    input fp32_t                closest_t   [NUM_SLOTS],
          bhr_pipe_if.src       result,
          bhr_evt_if.box_tester evt
);

  localparam int TESTER_QUEUE_DEPTH = 16;
  localparam int SORT_LAYERS = 3;

  // Cycles from the pop to the result: scale, place, subtract, multiply, bracket, merge, widen, two
  // folds, sort
  localparam int LATENCY = 2 + 2 * FP_ADD_LAT + FP_MUL_LAT + 5 + SORT_LAYERS;

  localparam int BOX_RAY_W = $bits(box_ray_t);
  localparam int COUNT_QUEUE_W = $clog2(TESTER_QUEUE_DEPTH + 1);

  // Input queue

  logic                        in_valid;
  box_in_t                     in_data;
  logic                        queue_ready;
  logic                        queue_valid;
  box_in_t                     queue_data;
  logic    [COUNT_QUEUE_W-1:0] queue_count;
  logic    [COUNT_QUEUE_W-1:0] queue_free;
  logic                        pop;

  assign in_valid = node_in.valid;
  assign in_data  = node_in.data;

  bhr_fifo #(
      .T    (box_in_t),
      .DEPTH(TESTER_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (queue_ready),
      .in_data  (in_data),
      .out_valid(queue_valid),
      .out_ready(1'b1),
      .out_data (queue_data),
      .count    (queue_count),
      .free     (queue_free)
  );

  // Take one node a cycle and return its credit
  assign pop = queue_valid;
  assign node_in.credit = pop;
  assign evt.perf_box_node = pop;

  // Ray RAMs, world and instance

  logic                     world_we;
  logic                     inst_we;
  logic     [   SLOT_W-1:0] world_waddr;
  logic     [   SLOT_W-1:0] inst_waddr;
  box_ray_t                 world_wdata;
  box_ray_t                 inst_wdata;
  logic                     world_re;
  logic                     inst_re;
  logic     [BOX_RAY_W-1:0] world_rdata;
  logic     [BOX_RAY_W-1:0] inst_rdata;

  // Gate the RAM enables with the reset, because the enables must be known from the first edge
  assign world_we    = world_ray_wr.valid && rst_n;
  assign world_waddr = world_ray_wr.data.slot;
  assign world_wdata = world_ray_wr.data.box_ray;
  assign inst_we     = inst_ray_wr.valid && rst_n;
  assign inst_waddr  = inst_ray_wr.data.slot;
  assign inst_wdata  = inst_ray_wr.data.box_ray;
  assign world_re    = pop && rst_n && !queue_data.level;
  assign inst_re     = pop && rst_n && queue_data.level;

  bhr_ram_1r1w #(
      .WIDTH(BOX_RAY_W),
      .DEPTH(NUM_SLOTS)
  ) u_world_rays (
      .clk  (clk),
      .re   (world_re),
      .raddr(queue_data.slot),
      .rdata(world_rdata),
      .we   (world_we),
      .waddr(world_waddr),
      .wdata(world_wdata)
  );

  bhr_ram_1r1w #(
      .WIDTH(BOX_RAY_W),
      .DEPTH(NUM_SLOTS)
  ) u_inst_rays (
      .clk  (clk),
      .re   (inst_re),
      .raddr(queue_data.slot),
      .rdata(inst_rdata),
      .we   (inst_we),
      .waddr(inst_waddr),
      .wdata(inst_wdata)
  );

  // Stage 0: hold the node while the ray RAM reads

  logic                      scale_valid;
  node_fields_t              scale_node;
  logic         [SLOT_W-1:0] scale_slot;
  logic                      scale_level;
  box_ray_t                  scale_ray;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_valid <= 1'b0;
    end else begin
      scale_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      scale_node.child  <= queue_data.node.child;
      scale_node.planes <= queue_data.node.planes;
      scale_node.exp_z  <= queue_data.node.exp_z;
      scale_node.exp_y  <= queue_data.node.exp_y;
      scale_node.exp_x  <= queue_data.node.exp_x;
      scale_node.org    <= queue_data.node.org;
      scale_slot  <= queue_data.slot;
      scale_level <= queue_data.level;
    end
  end

  assign scale_ray = scale_level ? box_ray_t'(inst_rdata) : box_ray_t'(world_rdata);

  // Stages 1 to 11: dequantize the planes and form the slab distances

  logic                span_valid;
  to_span_full_t       span_fwd;
  plane_set_t          slab_t;
  fp32_t         [2:0] slab_limit_t;

  bhr_box_slab u_slab (
      .clk         (clk),
      .rst_n       (rst_n),
      .scale_valid (scale_valid),
      .scale_node  (scale_node),
      .scale_slot  (scale_slot),
      .scale_level (scale_level),
      .scale_ray   (scale_ray),
      .span_valid  (span_valid),
      .span_fwd    (span_fwd),
      .slab_t      (slab_t),
      .slab_limit_t(slab_limit_t)
  );

  // Stages 12 to 14: bracket, merge and widen the distances

  logic      reduce_valid;
  to_span_t  reduce_fwd;
  axis_set_t reduce_near;
  axis_set_t reduce_far;
  fp32_t     reduce_closest;

  bhr_box_bracket u_bracket (
      .clk           (clk),
      .rst_n         (rst_n),
      .span_valid    (span_valid),
      .span_fwd      (span_fwd),
      .slab_t        (slab_t),
      .slab_limit_t  (slab_limit_t),
      .closest_t     (closest_t),
      .reduce_valid  (reduce_valid),
      .reduce_fwd    (reduce_fwd),
      .reduce_near   (reduce_near),
      .reduce_far    (reduce_far),
      .reduce_closest(reduce_closest)
  );

  // Stages 15 to 20: fold into entry and exit, and sort the hit children

  logic     result_valid;
  box_res_t result_data;

  bhr_box_sort u_sort (
      .clk           (clk),
      .rst_n         (rst_n),
      .reduce_valid  (reduce_valid),
      .reduce_fwd    (reduce_fwd),
      .reduce_near   (reduce_near),
      .reduce_far    (reduce_far),
      .reduce_closest(reduce_closest),
      .result_valid  (result_valid),
      .result_data   (result_data)
  );

  assign result.valid = result_valid;
  assign result.data  = result_data;

endmodule
