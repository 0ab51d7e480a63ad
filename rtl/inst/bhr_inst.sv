// Instance transformer
module bhr_inst
  import bhr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          bhr_credit_if.dst inst_in,
          bhr_pipe_if.dst   world_ray,
          bhr_pipe_if.src   inst_ray_wr,
          bhr_pipe_if.src   result
);

  localparam int TESTER_QUEUE_DEPTH = 16;
  localparam int COUNT_QUEUE_W = $clog2(TESTER_QUEUE_DEPTH + 1);
  localparam int WORLD_RAY_W = $bits(world_ray_t);

  // One row of the matrix per cycle, so an instance takes three cycles
  localparam int ROW_W = 2;
  localparam int TRANSFORM_LAT = FP_MUL_LAT + 3 * FP_ADD_LAT;

  // Room for the instances inside the ray setup, which takes under 30 cycles
  localparam int META_DEPTH = 16;
  localparam int COUNT_META_W = $clog2(META_DEPTH + 1);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              enter;
    logic [31:0]       inst_id;
    logic [7:0]        inst_flags;
    line_ptr_t         blas_root;
  } result_meta_t;

  typedef struct packed {
    fp32_t [XFORM_ROWS*XFORM_COLS-1:0] xform;
    line_ptr_t                         blas_root;
    logic [31:0]                       inst_id;
    logic [7:0]                        mask;
    logic [7:0]                        flags;
    logic [SLOT_W-1:0]                 slot;
  } load_t;

  typedef struct packed {
    result_meta_t result;
    fp32_t        tmin;
    logic [7:0]   ray_flags;
  } inst_meta_t;

  // Input queue

  inst_in_t                     queue_data;
  logic                         queue_valid;
  logic                         queue_ready;
  logic     [COUNT_QUEUE_W-1:0] queue_count;
  logic     [COUNT_QUEUE_W-1:0] queue_free;
  logic                         pop;

  bhr_fifo #(
      .T    (inst_in_t),
      .DEPTH(TESTER_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inst_in.valid),
      .in_ready (queue_ready),
      .in_data  (inst_in.data),
      .out_valid(queue_valid),
      .out_ready(pop),
      .out_data (queue_data),
      .count    (queue_count),
      .free     (queue_free)
  );

  assign inst_in.credit = pop;

  // World rays, written at admission

  logic                   world_we;
  logic                   world_re;
  logic [WORLD_RAY_W-1:0] world_rdata;

  // Gate the RAM enables with the reset, because the enables must be known from the first edge
  assign world_we = world_ray.valid && rst_n;
  assign world_re = pop && rst_n;

  bhr_ram_1r1w #(
      .WIDTH(WORLD_RAY_W),
      .DEPTH(NUM_SLOTS)
  ) u_world_rays (
      .clk  (clk),
      .re   (world_re),
      .raddr(queue_data.slot),
      .rdata(world_rdata),
      .we   (world_we),
      .waddr(world_ray.data.slot),
      .wdata(world_ray.data.ray)
  );

  // Load an instance, then issue its three rows

  typedef enum logic [1:0] {
    ISSUE_IDLE = 2'd0,
    ISSUE_ROW0 = 2'd1,
    ISSUE_ROW1 = 2'd2,
    ISSUE_ROW2 = 2'd3
  } issue_e;

  issue_e                                        issue_state;
  logic                                          load_valid;
  load_t                                         load;
  fp32_t        [XFORM_ROWS-1:0][XFORM_COLS-1:0] load_matrix;
  fp32_t        [XFORM_ROWS-1:1][XFORM_COLS-1:0] matrix;
  result_meta_t                                  hold_meta;
  vec3_t                                         hold_org;
  vec3_t                                         hold_dir;
  fp32_t                                         hold_tmin;
  logic         [           7:0]                 hold_flags;

  // Pop while the held instance issues its second row, so a new one issues every three cycles
  assign pop = queue_valid &&
      ((issue_state == ISSUE_IDLE && !load_valid) || issue_state == ISSUE_ROW1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      load.xform     <= queue_data.rec.xform;
      load.blas_root <= queue_data.rec.blas_root;
      load.inst_id   <= queue_data.rec.inst_id;
      load.mask      <= queue_data.rec.mask;
      load.flags     <= queue_data.rec.flags;
      load.slot      <= queue_data.slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_state <= ISSUE_IDLE;
    end else begin
      case (issue_state)
        ISSUE_ROW0: issue_state <= ISSUE_ROW1;
        ISSUE_ROW1: issue_state <= ISSUE_ROW2;
        default:    issue_state <= load_valid ? ISSUE_ROW0 : ISSUE_IDLE;
      endcase
    end
  end

  // Hold the instance and its world ray while its rows issue. Row 0 goes to the row register at once.
  world_ray_t load_ray;

  assign load_ray    = world_ray_t'(world_rdata);
  assign load_matrix = load.xform;

  always_ff @(posedge clk) begin
    if (load_valid) begin
      matrix               <= load_matrix[XFORM_ROWS-1:1];
      hold_org             <= load_ray.org;
      hold_dir             <= load_ray.dir;
      hold_tmin            <= load_ray.tmin;
      hold_flags           <= load_ray.flags;
      hold_meta.slot       <= load.slot;
      hold_meta.enter      <= (load_ray.mask & load.mask) != '0;
      hold_meta.inst_id    <= load.inst_id;
      hold_meta.inst_flags <= load.flags;
      hold_meta.blas_root  <= load.blas_root;
    end
  end

  logic                        row_valid;
  logic  [      ROW_W-1:0]     row_index;
  fp32_t [ XFORM_COLS-1:0]     row_m;

  assign row_valid = issue_state != ISSUE_IDLE;
  assign row_index = ROW_W'(issue_state) - 1'b1;

  // Register the row that issues next, so the state decode does not fan out into the multipliers.
  // Row 0 comes from the load register, because it issues in the cycle after the matrix is held.
  always_ff @(posedge clk) begin
    case (issue_state)
      ISSUE_ROW0: row_m <= matrix[1];
      ISSUE_ROW1: row_m <= matrix[2];
      default:    row_m <= load_matrix[0];
    endcase
  end

  // Instance meta data, captured with the last row

  inst_meta_t issue_meta;

  assign issue_meta = '{result: hold_meta, tmin: hold_tmin, ray_flags: hold_flags};

  logic       meta_valid;
  inst_meta_t meta;

  bhr_pipe #(
      .T     (inst_meta_t),
      .STAGES(TRANSFORM_LAT)
  ) u_meta_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_state == ISSUE_ROW2),
      .in_data  (issue_meta),
      .out_valid(meta_valid),
      .out_data (meta)
  );

  // Row transform, in the order of the specification

  fp32_t org_x;
  fp32_t org_y;
  fp32_t dir_x;
  fp32_t dir_y;
  fp32_t org_sum;
  fp32_t dir_sum;
  logic out_row_valid;
  logic [ROW_W-1:0] out_row_index;

  bhr_inst_row u_row (
      .clk    (clk),
      .row_m0 (row_m[0]),
      .row_m1 (row_m[1]),
      .row_m2 (row_m[2]),
      .row_m3 (row_m[3]),
      .org    (hold_org),
      .dir    (hold_dir),
      .org_out(org_sum),
      .dir_out(dir_sum)
  );

  bhr_pipe #(
      .T     (logic [ROW_W-1:0]),
      .STAGES(TRANSFORM_LAT)
  ) u_row_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_valid),
      .in_data  (row_index),
      .out_valid(out_row_valid),
      .out_data (out_row_index)
  );

  // Gather rows 0 and 1, and send the ray to setup with row 2
  always_ff @(posedge clk) begin
    if (out_row_valid && out_row_index == ROW_W'(0)) begin
      org_x <= org_sum;
      dir_x <= dir_sum;
    end
    if (out_row_valid && out_row_index == ROW_W'(1)) begin
      org_y <= org_sum;
      dir_y <= dir_sum;
    end
  end

  logic  setup_valid;
  vec3_t setup_org;
  vec3_t setup_dir;

  assign setup_valid = meta_valid;
  assign setup_org   = '{z: org_sum, y: org_y, x: org_x};
  assign setup_dir   = '{z: dir_sum, y: dir_y, x: dir_x};

  // Ray setup of the instance-space ray

  logic          setup_out_valid;
  ray_setup_wr_t setup_out;

  bhr_ray_setup u_setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (setup_valid),
      .in_slot      (meta.result.slot),
      .in_org       (setup_org),
      .in_dir       (setup_dir),
      .in_tmin      (meta.tmin),
      .in_ray_flags (meta.ray_flags),
      .in_inst_id   (meta.result.inst_id),
      .in_inst_flags(meta.result.inst_flags),
      .out_valid    (setup_out_valid),
      .out_data     (setup_out)
  );

  // Keep the result fields in order beside the setup, which never reorders
  logic                            result_ready;
  logic                            result_valid;
  result_meta_t                    result_meta;
  logic         [COUNT_META_W-1:0] result_count;
  logic         [COUNT_META_W-1:0] result_free;

  bhr_fifo #(
      .T    (result_meta_t),
      .DEPTH(META_DEPTH)
  ) u_result_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (setup_valid),
      .in_ready (result_ready),
      .in_data  (meta.result),
      .out_valid(result_valid),
      .out_ready(setup_out_valid),
      .out_data (result_meta),
      .count    (result_count),
      .free     (result_free)
  );

  // Write the instance ray RAMs only for an instance the ray enters
  assign inst_ray_wr.valid = setup_out_valid && result_meta.enter;
  assign inst_ray_wr.data  = setup_out;

  always_comb begin
    result.valid           = setup_out_valid;
    result.data            = '0;
    result.data.slot       = result_meta.slot;
    result.data.enter      = result_meta.enter;
    result.data.inst_id    = result_meta.inst_id;
    result.data.inst_flags = result_meta.inst_flags;
    result.data.blas_root  = result_meta.blas_root;
  end

endmodule
