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
  localparam int ELEMENTS = XFORM_ROWS * XFORM_COLS;
  localparam int STASH_FLAGS_W = 4;
  localparam int TRANSFORM_LAT = FP_MUL_LAT + 3 * FP_ADD_LAT;

  // Cycle after its pop at which a record reaches each step. The time-1 row enters the interpolation
  // the cycle after the load, and the time-0 row once sub(1, t) is ready.
  localparam int AT_LOAD = 1;
  localparam int AT_END_ROW = AT_LOAD + 1;
  localparam int AT_START_ROW = AT_END_ROW + FP_ADD_LAT;
  localparam int AT_STASH_DATA = AT_START_ROW - 1;
  localparam int AT_STASH_READ = AT_STASH_DATA - 1;
  localparam int AT_ROWS = AT_START_ROW + FP_MUL_LAT + FP_ADD_LAT;
  localparam int AT_RAY_DATA = AT_ROWS - 1;
  localparam int AT_RAY_READ = AT_RAY_DATA - 1;
  localparam int AT_ROW_OUT = AT_ROWS + TRANSFORM_LAT;
  localparam int AT_SETUP = AT_ROW_OUT + XFORM_ROWS - 1;
  localparam int LATENCY = AT_SETUP + RAY_SETUP_LAT;

  typedef struct packed {
    fp32_t      ray_time;
    logic [7:0] mask;
  } ray_gate_t;

  typedef struct packed {
    logic [7:0] flags;
    fp32_t      tmin;
    vec3_t      dir;
    vec3_t      org;
  } ray_path_t;

  typedef struct packed {
    fp32_t [ELEMENTS-1:0]     xform;
    line_ptr_t                blas_root;
    logic [31:0]              inst_id;
    logic [STASH_FLAGS_W-1:0] flags;
  } stash_t;

  typedef struct packed {
    inst_line_e        line;
    logic [SLOT_W-1:0] slot;
    logic              end_zero;
    logic              start_zero;
  } track_t;

  typedef struct packed {
    logic        enter;
    logic        more;
    logic [31:0] inst_id;
    logic [7:0]  inst_flags;
    line_ptr_t   blas_root;
  } answer_t;

  typedef struct packed {
    logic      enter;
    logic      more;
    line_ptr_t blas_root;
  } tail_t;

  typedef struct packed {
    fp32_t      tmin;
    logic [7:0] flags;
  } ray_rest_t;

  typedef struct packed {
    inst_line_e                line;
    logic       [SLOT_W-1:0]   slot;
    fp32_t      [ELEMENTS-1:0] xform;
    line_ptr_t                 blas_root;
    logic       [31:0]         inst_id;
    logic       [7:0]          mask;
    logic       [7:0]          flags;
  } load_t;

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

  // Record track, one stage per cycle after the pop

  logic   [AT_SETUP:1] track_valid;
  track_t              track       [1:AT_SETUP];
  logic   [AT_SETUP:1] track_row;
  logic                start_zero;
  logic                end_zero;

  always_comb begin
    for (int stage = 1; stage <= AT_SETUP; stage++) begin
      track_row[stage] = track_valid[stage] && track[stage].line != INST_LINE_MOTION0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_valid <= '0;
    end else begin
      track_valid <= {track_valid[AT_SETUP-1:1], pop};
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      track[1] <= '{line: queue_data.line, slot: queue_data.slot, end_zero: 1'b0, start_zero: 1'b0};
    end
    if (track_valid[AT_LOAD]) begin
      track[AT_LOAD+1] <= '{
          line: track[AT_LOAD].line,
          slot: track[AT_LOAD].slot,
          end_zero: end_zero,
          start_zero: start_zero
      };
    end
    for (int stage = AT_LOAD + 2; stage <= AT_SETUP; stage++) begin
      if (track_valid[stage-1]) begin
        track[stage] <= track[stage-1];
      end
    end
  end

  // Pop a line 0 in one cycle and a static record or a line 1 in three, one row a cycle
  assign pop = queue_valid && !track_row[1] && !track_row[2];

  // World rays, written at admission. The time and mask are read at the pop, the rest when the rows
  // start, so that neither waits in a delay line.

  logic      world_we;
  logic      gate_re;
  logic      path_re;
  ray_gate_t gate_wdata;
  ray_gate_t gate_rdata;
  ray_path_t path_wdata;
  ray_path_t path_rdata;

  // Gate the RAM enables with the reset, because the enables must be known from the first edge
  assign world_we = world_ray.valid && rst_n;
  assign gate_re  = pop && rst_n;
  assign path_re  = track_row[AT_RAY_READ] && rst_n;

  assign gate_wdata = '{ray_time: world_ray.data.ray.ray_time, mask: world_ray.data.ray.mask};
  assign path_wdata = '{
          flags: world_ray.data.ray.flags,
          tmin: world_ray.data.ray.tmin,
          dir: world_ray.data.ray.dir,
          org: world_ray.data.ray.org
      };

  bhr_ram_1r1w #(
      .WIDTH($bits(ray_gate_t)),
      .DEPTH(NUM_SLOTS)
  ) u_ray_gates (
      .clk  (clk),
      .re   (gate_re),
      .raddr(queue_data.slot),
      .rdata(gate_rdata),
      .we   (world_we),
      .waddr(world_ray.data.slot),
      .wdata(gate_wdata)
  );

  bhr_ram_1r1w #(
      .WIDTH($bits(ray_path_t)),
      .DEPTH(NUM_SLOTS)
  ) u_ray_paths (
      .clk  (clk),
      .re   (path_re),
      .raddr(track[AT_RAY_READ].slot),
      .rdata(path_rdata),
      .we   (world_we),
      .waddr(world_ray.data.slot),
      .wdata(path_wdata)
  );

  // Load the record

  load_t load;

  always_ff @(posedge clk) begin
    if (pop) begin
      load.line      <= queue_data.line;
      load.slot      <= queue_data.slot;
      load.xform     <= queue_data.rec.xform;
      load.blas_root <= queue_data.rec.blas_root;
      load.inst_id   <= queue_data.rec.inst_id;
      load.mask      <= queue_data.rec.mask;
      load.flags     <= queue_data.rec.flags;
    end
  end

  // Test the mask and clamp the time. A negative time, -0 included, counts as 0 and one of 1 or
  // more as 1. A static record runs as a motion record at t = 1 whose time-0 side drops out.

  logic  mask_pass;
  logic  load_static;
  logic  time_low;
  logic  time_high;
  fp32_t clamped_time;

  assign mask_pass   = (gate_rdata.mask & load.mask) != '0;
  assign load_static = load.line != INST_LINE_MOTION0 && load.line != INST_LINE_MOTION1;
  assign time_low    = gate_rdata.ray_time[FP_W-1] || fp_is_zero(gate_rdata.ray_time);
  assign time_high   = !gate_rdata.ray_time[FP_W-1] && gate_rdata.ray_time[FP_W-2:0] >= FP_ONE[FP_W-2:0];

  always_comb begin
    if (load_static || time_high) begin
      clamped_time = FP_ONE;
    end else if (time_low) begin
      clamped_time = FP_POS_ZERO;
    end else begin
      clamped_time = gate_rdata.ray_time;
    end
  end

  assign start_zero = load_static || time_high;
  assign end_zero   = !load_static && time_low;

  // Stash line 0 of a passing motion record for its line 1

  logic   stash_we;
  logic   stash_re;
  stash_t stash_wdata;
  stash_t stash_rdata;

  assign stash_we = track_valid[AT_LOAD] && load.line == INST_LINE_MOTION0 && mask_pass && rst_n;
  assign stash_re = track_valid[AT_STASH_READ] && track[AT_STASH_READ].line == INST_LINE_MOTION1 &&
      rst_n;
  assign stash_wdata = '{
          xform: load.xform,
          blas_root: load.blas_root,
          inst_id: load.inst_id,
          flags: load.flags[STASH_FLAGS_W-1:0]
      };

  bhr_ram_1r1w #(
      .WIDTH($bits(stash_t)),
      .DEPTH(NUM_SLOTS)
  ) u_stash (
      .clk  (clk),
      .re   (stash_re),
      .raddr(track[AT_STASH_READ].slot),
      .rdata(stash_rdata),
      .we   (stash_we),
      .waddr(load.slot),
      .wdata(stash_wdata)
  );

  // Interpolation rows. The time-1 rows come from the loaded record and the time-0 rows from the
  // stash, or -0 where that side drops out.

  fp32_t                                 lerp_time;
  fp32_t [  XFORM_COLS-1:0]              end_row;
  fp32_t [  XFORM_ROWS-1:0][XFORM_COLS-1:0] start_rows;
  fp32_t [  XFORM_ROWS-1:0][XFORM_COLS-1:0] load_matrix;
  logic                                  lerp_end_zero;

  assign load_matrix = load.xform;

  always_ff @(posedge clk) begin
    if (track_row[AT_LOAD]) begin
      lerp_time <= clamped_time;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < XFORM_ROWS; r++) begin
      if (track_row[AT_LOAD+r]) begin
        end_row <= load_matrix[r];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_row[AT_STASH_DATA]) begin
      start_rows <= track[AT_STASH_DATA].start_zero ? {ELEMENTS{FP_NEG_ZERO}} : stash_rdata.xform;
    end else if (track_row[AT_START_ROW] || track_row[AT_START_ROW+1]) begin
      start_rows <= {start_rows[XFORM_ROWS-1], start_rows[XFORM_ROWS-1:1]};
    end
  end

  // A row record holds the stages from AT_END_ROW for three cycles, so its flag is the one present
  assign lerp_end_zero = (track_row[AT_END_ROW] && track[AT_END_ROW].end_zero) ||
      (track_row[AT_END_ROW+1] && track[AT_END_ROW+1].end_zero) ||
      (track_row[AT_END_ROW+2] && track[AT_END_ROW+2].end_zero);

  fp32_t [XFORM_COLS-1:0] lerp_row;

  bhr_inst_lerp u_lerp (
      .clk      (clk),
      .ray_time (lerp_time),
      .end_row  (end_row),
      .end_zero (lerp_end_zero),
      .start_row(start_rows[0]),
      .row      (lerp_row)
  );

  // Answer fields. A line 1 takes those of its line 0 from the stash.

  answer_t load_answer;
  logic    early_valid;
  answer_t early_answer;
  answer_t mid_answer;

  assign load_answer = '{
          enter: load_static && mask_pass,
          more: load.line == INST_LINE_MOTION0 && mask_pass,
          inst_id: load.inst_id,
          inst_flags: load.flags,
          blas_root: load.blas_root
      };

  bhr_pipe #(
      .T     (answer_t),
      .STAGES(AT_STASH_DATA - AT_LOAD)
  ) u_early_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (track_valid[AT_LOAD]),
      .in_data  (load_answer),
      .out_valid(early_valid),
      .out_data (early_answer)
  );

  always_comb begin
    mid_answer = early_answer;
    if (track[AT_STASH_DATA].line == INST_LINE_MOTION1) begin
      mid_answer = '{
          enter: 1'b1,
          more: 1'b0,
          inst_id: stash_rdata.inst_id,
          inst_flags: 8'(stash_rdata.flags),
          blas_root: stash_rdata.blas_root
      };
    end
  end

  logic    late_valid;
  answer_t late_answer;

  bhr_pipe #(
      .T     (answer_t),
      .STAGES(AT_SETUP - AT_STASH_DATA)
  ) u_late_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (early_valid),
      .in_data  (mid_answer),
      .out_valid(late_valid),
      .out_data (late_answer)
  );

  // Hold the world ray for the rows, and carry tmin and the ray flags to the setup

  vec3_t     hold_org;
  vec3_t     hold_dir;
  ray_rest_t load_rest;
  logic      rest_valid;
  ray_rest_t rest;

  assign load_rest = '{tmin: path_rdata.tmin, flags: path_rdata.flags};

  always_ff @(posedge clk) begin
    if (track_row[AT_RAY_DATA]) begin
      hold_org <= path_rdata.org;
      hold_dir <= path_rdata.dir;
    end
  end

  bhr_pipe #(
      .T     (ray_rest_t),
      .STAGES(AT_SETUP - AT_RAY_DATA)
  ) u_rest_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (track_row[AT_RAY_DATA]),
      .in_data  (load_rest),
      .out_valid(rest_valid),
      .out_data (rest)
  );

  // Row transform, in the order of the specification

  fp32_t org_x;
  fp32_t org_y;
  fp32_t dir_x;
  fp32_t dir_y;
  fp32_t org_sum;
  fp32_t dir_sum;

  bhr_inst_row u_row (
      .clk    (clk),
      .row_m0 (lerp_row[0]),
      .row_m1 (lerp_row[1]),
      .row_m2 (lerp_row[2]),
      .row_m3 (lerp_row[3]),
      .org    (hold_org),
      .dir    (hold_dir),
      .org_out(org_sum),
      .dir_out(dir_sum)
  );

  // Gather rows 0 and 1, and send the ray to setup with row 2
  always_ff @(posedge clk) begin
    if (track_row[AT_ROW_OUT]) begin
      org_x <= org_sum;
      dir_x <= dir_sum;
    end
    if (track_row[AT_ROW_OUT+1]) begin
      org_y <= org_sum;
      dir_y <= dir_sum;
    end
  end

  // Ray setup of the instance-space ray. A line 0 passes it too, so that every record carries its
  // slot and fields to the result at the same latency.

  logic          setup_valid;
  vec3_t         setup_org;
  vec3_t         setup_dir;
  logic          setup_out_valid;
  ray_setup_wr_t setup_out;

  assign setup_valid = track_valid[AT_SETUP];
  assign setup_org   = '{z: org_sum, y: org_y, x: org_x};
  assign setup_dir   = '{z: dir_sum, y: dir_y, x: dir_x};

  bhr_ray_setup u_setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (setup_valid),
      .in_slot      (track[AT_SETUP].slot),
      .in_org       (setup_org),
      .in_dir       (setup_dir),
      .in_tmin      (rest.tmin),
      .in_ray_flags (rest.flags),
      .in_inst_id   (late_answer.inst_id),
      .in_inst_flags(late_answer.inst_flags),
      .out_valid    (setup_out_valid),
      .out_data     (setup_out)
  );

  tail_t late_tail;
  logic  tail_valid;
  tail_t tail;

  assign late_tail = '{enter: late_answer.enter, more: late_answer.more, blas_root: late_answer.blas_root};

  bhr_pipe #(
      .T     (tail_t),
      .STAGES(RAY_SETUP_LAT)
  ) u_tail_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (setup_valid),
      .in_data  (late_tail),
      .out_valid(tail_valid),
      .out_data (tail)
  );

  // Write the instance ray RAMs only for an instance the ray enters
  assign inst_ray_wr.valid = setup_out_valid && tail.enter;
  assign inst_ray_wr.data  = setup_out;

  always_comb begin
    result.valid           = setup_out_valid;
    result.data            = '0;
    result.data.slot       = setup_out.slot;
    result.data.enter      = tail.enter;
    result.data.more       = tail.more;
    result.data.inst_id    = setup_out.tri_ray.inst_id;
    result.data.inst_flags = setup_out.tri_ray.inst_flags;
    result.data.blas_root  = tail.blas_root;
  end

endmodule
