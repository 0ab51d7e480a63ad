// Instance transformer testbench
module bhr_inst_tb;
  import bhr_pkg::*;

  localparam int CREDITS = 16;
  localparam int FIELDS = 40;
  localparam int SHOW_ERRORS = 10;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef struct {
    logic [SLOT_W-1:0] slot;
    world_ray_t        ray;
    inst_rec_t         rec;
    logic              enter;
    ray_setup_wr_t     setup;
  } case_t;

  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Design under test

  bhr_credit_if #(.T(inst_in_t)) inst_in ();
  bhr_pipe_if #(.T(world_ray_wr_t)) world_ray_wr ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) ray_wr ();
  bhr_pipe_if #(.T(inst_res_t)) result ();

  bhr_inst u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .inst_in    (inst_in),
      .world_ray  (world_ray_wr),
      .inst_ray_wr(ray_wr),
      .result     (result)
  );

  // Vectors from the soft-float script

  case_t cases[$];

  task automatic load_vectors(input string path);
    int           fd;
    int           got;
    logic  [63:0] field [FIELDS];
    case_t        entry;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open vector file %s", path);
      $finish;
    end
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%h", field[0]) != 1) break;
      got = 1;
      for (int i = 1; i < FIELDS; i++) begin
        got += $fscanf(fd, "%h", field[i]);
      end
      if (got != FIELDS) begin
        $display("FAIL: vector %0d has %0d fields, expected %0d", cases.size(), got, FIELDS);
        $finish;
      end
      entry = '{default: '0};
      entry.slot = SLOT_W'(field[0]);
      entry.ray.org = '{z: field[3][31:0], y: field[2][31:0], x: field[1][31:0]};
      entry.ray.dir = '{z: field[6][31:0], y: field[5][31:0], x: field[4][31:0]};
      entry.ray.tmin = field[7][31:0];
      entry.ray.mask = field[8][7:0];
      entry.ray.flags = field[9][7:0];
      entry.rec = '0;
      for (int e = 0; e < XFORM_ROWS * XFORM_COLS; e++) begin
        entry.rec.xform[e] = field[10+e][31:0];
      end
      entry.rec.blas_root = field[22][LINE_PTR_W-1:0];
      entry.rec.inst_id = field[23][31:0];
      entry.rec.mask = field[24][7:0];
      entry.rec.flags = field[25][7:0];
      entry.enter = field[26][0];
      entry.setup = '0;
      entry.setup.slot = entry.slot;
      entry.setup.box_ray.org = '{z: field[29][31:0], y: field[28][31:0], x: field[27][31:0]};
      entry.setup.box_ray.tmin = entry.ray.tmin;
      entry.setup.box_ray.rcp = '{z: field[32][31:0], y: field[31][31:0], x: field[30][31:0]};
      entry.setup.box_ray.rcp_overflow = field[33][2:0];
      entry.setup.tri_ray.org = entry.setup.box_ray.org;
      entry.setup.tri_ray.tmin = entry.ray.tmin;
      entry.setup.tri_ray.kx = axis_e'(field[34][1:0]);
      entry.setup.tri_ray.ky = axis_e'(field[35][1:0]);
      entry.setup.tri_ray.kz = axis_e'(field[36][1:0]);
      entry.setup.tri_ray.shear_x = field[37][31:0];
      entry.setup.tri_ray.shear_y = field[38][31:0];
      entry.setup.tri_ray.shear_z = field[39][31:0];
      entry.setup.tri_ray.ray_flags = entry.ray.flags;
      entry.setup.tri_ray.inst_id = entry.rec.inst_id;
      entry.setup.tri_ray.inst_flags = entry.rec.flags;
      cases.push_back(entry);
    end
    $fclose(fd);
  endtask

  // Driver: write the world ray, then send the instance on a credit

  // Credit returns are counted at the clock edge, so the driver sees them a cycle late
  int    sent_total;
  int    returned_total = 0;
  int    sent_base;
  int    returned_base;
  int    gap_percent;
  case_t expected[$];

  always @(posedge clk) begin
    if (rst_n && inst_in.credit) returned_total <= returned_total + 1;
  end

  function automatic int credits_held();
    return CREDITS - ((sent_total - sent_base) - (returned_total - returned_base));
  endfunction

  task automatic send_case(input case_t entry);
    world_ray_wr.valid <= 1'b1;
    world_ray_wr.data  <= '{slot: entry.slot, ray: entry.ray};
    @(posedge clk);
    world_ray_wr.valid <= 1'b0;
    while (credits_held() <= 0) @(posedge clk);
    inst_in.valid <= 1'b1;
    inst_in.data  <= '{slot: entry.slot, rec: entry.rec};
    sent_total++;
    expected.push_back(entry);
    @(posedge clk);
    inst_in.valid <= 1'b0;
    while ($urandom_range(99) < gap_percent) @(posedge clk);
  endtask

  // Monitor: results leave in order, with the instance ray written in the same cycle

  int errors;
  int pop_cycles[$];
  int latency_min = 1000;
  int latency_max = 0;
  int checked;
  int entered;
  int credit_errors;

  function automatic void report(input string message);
    errors++;
    if (errors <= SHOW_ERRORS) $display("cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    if (rst_n && (returned_total - returned_base) > (sent_total - sent_base)) begin
      credit_errors++;
      report("more credits returned than instances sent");
    end
  end

  always @(posedge clk) begin
    case_t entry;
    if (rst_n && ray_wr.valid && !result.valid) begin
      report("instance ray written without a result");
    end
    if (rst_n && inst_in.credit) pop_cycles.push_back(cycle);
    if (rst_n && result.valid && pop_cycles.size() != 0) begin
      int taken;
      taken = pop_cycles.pop_front();
      if (cycle - taken < latency_min) latency_min = cycle - taken;
      if (cycle - taken > latency_max) latency_max = cycle - taken;
    end
    if (rst_n && result.valid) begin
      if (expected.size() == 0) begin
        report("result with no instance outstanding");
      end else begin
        entry = expected.pop_front();
        checked++;
        if (result.data.slot != entry.slot || result.data.enter != entry.enter ||
            result.data.inst_id != entry.rec.inst_id ||
            result.data.inst_flags != entry.rec.flags ||
            result.data.blas_root != entry.rec.blas_root) begin
          report($sformatf(
                 "slot %0d result %p, expected enter %0d inst %h flags %h root %h",
                 entry.slot,
                 result.data,
                 entry.enter,
                 entry.rec.inst_id,
                 entry.rec.flags,
                 entry.rec.blas_root
                 ));
        end
        if (ray_wr.valid != entry.enter) begin
          report(
              $sformatf(
              "slot %0d instance ray write %0d, expected %0d", entry.slot, ray_wr.valid, entry.enter
              ));
        end else if (entry.enter) begin
          entered++;
          if (ray_wr.data !== entry.setup) begin
            report($sformatf(
                   "slot %0d instance ray\n  got      %p\n  expected %p",
                   entry.slot,
                   ray_wr.data,
                   entry.setup
                   ));
          end
        end
      end
    end
  end

  // Test sequence

  string path;
  int    first_half;
  int    busy_start;
  int    busy_done;
  int    dropped;

  initial begin
    rst_n              = 1'b0;
    inst_in.valid      = 1'b0;
    inst_in.data       = '0;
    world_ray_wr.valid = 1'b0;
    world_ray_wr.data  = '0;
    gap_percent        = 30;
    sent_total         = 0;
    sent_base          = 0;
    returned_base      = 0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL: +vectors=FILE not given");
      $finish;
    end
    load_vectors(path);
    $display("inst: %0d vectors loaded from %s", cases.size(), path);
    if (cases.size() < 100) begin
      $display("FAIL: too few vectors");
      $finish;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Random gaps between instances
    first_half = cases.size() / 2;
    $display("inst: sending %0d instances with random gaps", first_half);
    for (int i = 0; i < first_half; i++) send_case(cases[i]);

    // Reset in mid-traffic, dropping what was in flight
    repeat ($urandom_range(20)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    dropped = expected.size();
    expected.delete();
    pop_cycles.delete();
    sent_base = sent_total;
    returned_base = returned_total;
    rst_n <= 1'b1;
    $display("inst: reset in mid-traffic dropped %0d instances in flight", dropped);

    // Back-to-back instances, to measure the rate
    gap_percent = 0;
    busy_start  = cycle;
    for (int i = first_half; i < cases.size(); i++) send_case(cases[i]);
    busy_done = cycle;
    $display("inst: %0d instances sent back to back in %0d cycles (%.2f cycles each)",
             cases.size() - first_half, busy_done - busy_start,
             real'(busy_done - busy_start) / real'(cases.size() - first_half));

    // Drain
    while (expected.size() != 0 && cycle < WATCHDOG_CYCLES) @(posedge clk);
    repeat (50) @(posedge clk);
    if (expected.size() != 0) report($sformatf("%0d results missing", expected.size()));
    if (credits_held() != CREDITS) report($sformatf("%0d credits at the end", credits_held()));

    $display("inst: %0d results checked, %0d instances entered, %0d errors", checked, entered,
             errors);
    $display("inst: %0d to %0d cycles from leaving the queue to the result", latency_min,
             latency_max);
    if (latency_min != latency_max) report("latency not fixed");
    if (checked + dropped != cases.size() || entered == 0 || checked == entered) begin
      report("vector mix or count wrong");
    end
    if ((busy_done - busy_start) > 4 * (cases.size() - first_half) + 50) begin
      report("instance rate below one per four cycles");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
