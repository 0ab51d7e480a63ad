// Instance transformer testbench
module bhr_inst_tb;
  import bhr_pkg::*;

  localparam int CREDITS = 16;
  localparam int FIELDS = 60;
  localparam int SHOW_ERRORS = 10;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int SECTIONS = 3;
  localparam int SECTION_RANDOM = 0;
  localparam int NO_PARTNER = 32'hffff_ffff;

  // Least share of queue-limited gaps in a back-to-back section for its rate to count
  localparam real BACK_TO_BACK_MIN = 0.75;

  typedef struct {
    int                kind;
    int                section;
    int                partner;
    logic [SLOT_W-1:0] slot;
    world_ray_t        ray;
    inst_rec_t         rec;
    logic              enter;
    logic              more;
    logic [31:0]       inst_id;
    logic [7:0]        inst_flags;
    line_ptr_t         blas_root;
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

  // Vectors of the instance vector generator

  case_t cases[$];
  int    kind_count[3];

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
      if (field[40] > 2 || field[47] >= SECTIONS) begin
        $display("FAIL: vector %0d has line kind %0d and section %0d", cases.size(), field[40],
                 field[47]);
        $finish;
      end
      entry.kind = int'(field[40]);
      entry.section = int'(field[47]);
      entry.partner = int'(field[46][31:0]);
      entry.slot = SLOT_W'(field[0]);
      entry.ray.org = '{z: field[3][31:0], y: field[2][31:0], x: field[1][31:0]};
      entry.ray.dir = '{z: field[6][31:0], y: field[5][31:0], x: field[4][31:0]};
      entry.ray.tmin = field[7][31:0];
      entry.ray.mask = field[8][7:0];
      entry.ray.flags = field[9][7:0];
      entry.ray.ray_time = field[41][31:0];

      // Fill the reserved bytes with noise, which the transformer must ignore
      entry.rec = '0;
      for (int e = 0; e < XFORM_ROWS * XFORM_COLS; e++) begin
        entry.rec.xform[e] = field[10+e][31:0];
      end
      entry.rec.blas_root = field[22][LINE_PTR_W-1:0];
      entry.rec.inst_id = field[23][31:0];
      entry.rec.mask = field[24][7:0];
      entry.rec.flags = field[25][7:0];
      entry.rec.rsvd_root = $urandom();
      entry.rec.rsvd_hi = $urandom();

      entry.enter = field[26][0];
      entry.more = field[42][0];
      entry.inst_id = field[43][31:0];
      entry.inst_flags = field[44][7:0];
      entry.blas_root = field[45][LINE_PTR_W-1:0];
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
      entry.setup.tri_ray.inst_id = entry.inst_id;
      entry.setup.tri_ray.inst_flags = entry.inst_flags;
      kind_count[entry.kind]++;
      cases.push_back(entry);
    end
    $fclose(fd);
  endtask

  // Bookkeeping per record and per slot

  bit                 seen       [];
  int                 generation [];
  int                 sent_cycle [];
  bit [NUM_SLOTS-1:0] busy;
  int                 reset_count;

  // Driver: write the world ray of a new ray, then send the record on a credit

  // Credit returns are counted at the clock edge, so the driver sees them a cycle late
  int sent_total;
  int returned_total = 0;
  int sent_base;
  int returned_base;
  int gap_percent;
  int expected[$];
  int skipped;
  int stalled;

  always @(posedge clk) begin
    if (rst_n && inst_in.credit) returned_total <= returned_total + 1;
  end

  function automatic int credits_held();
    return CREDITS - ((sent_total - sent_base) - (returned_total - returned_base));
  endfunction

  // Keep the record valid from one send into the next, so that a cycle holds one assignment to it
  task automatic idle();
    inst_in.valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic send_case(input int index);
    case_t entry;
    int    waited;
    entry  = cases[index];
    waited = 0;

    // A line 1 follows the answer to its line 0, and never one cut off by a reset
    if (entry.kind == INST_LINE_MOTION1) begin
      if (entry.partner == NO_PARTNER || entry.partner >= index ||
          generation[entry.partner] != reset_count) begin
        skipped++;
        return;
      end
      while (!seen[entry.partner]) begin
        idle();
        waited++;
      end
    end else begin
      while (busy[entry.slot]) begin
        idle();
        waited++;
      end
      world_ray_wr.valid <= 1'b1;
      world_ray_wr.data  <= '{slot: entry.slot, ray: entry.ray};
      idle();
      world_ray_wr.valid <= 1'b0;
    end
    while (credits_held() <= 0) idle();
    if (waited != 0) stalled++;

    inst_in.valid <= 1'b1;
    inst_in.data  <= '{slot: entry.slot, line: inst_line_e'(entry.kind), rec: entry.rec};
    sent_total++;
    generation[index] = reset_count;
    sent_cycle[index] = cycle + 1;
    busy[entry.slot]  = 1'b1;
    expected.push_back(index);
    @(posedge clk);
    while ($urandom_range(99) < gap_percent) idle();
  endtask

  // Monitor: results leave in order, with the instance ray written in the same cycle

  int errors;
  int checked;
  int entered;
  int asked;
  int latency_min = 1000;
  int latency_max = 0;
  int popped[$];
  int pop_cycle[$];
  int last_pop_index;
  int last_pop_cycle;

  // Queue-limited gaps after each line kind, per section
  int gap_sum[SECTIONS][3];
  int gap_count[SECTIONS][3];
  int gap_total[SECTIONS];

  function automatic void report(input string message);
    errors++;
    if (errors <= SHOW_ERRORS) $display("cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    if (rst_n && (returned_total - returned_base) > (sent_total - sent_base)) begin
      report("more credits returned than records sent");
    end
  end

  always @(posedge clk) begin
    int    index;
    int    gap;
    case_t entry;
    if (rst_n && ray_wr.valid && !result.valid) begin
      report("instance ray written without a result");
    end
    if (rst_n && result.valid) begin
      if (expected.size() == 0 || popped.size() == 0) begin
        report("result with no record popped");
      end else begin
        index = expected.pop_front();
        void'(popped.pop_front());
        if (cycle - pop_cycle[0] < latency_min) latency_min = cycle - pop_cycle[0];
        if (cycle - pop_cycle[0] > latency_max) latency_max = cycle - pop_cycle[0];
        void'(pop_cycle.pop_front());
        entry = cases[index];
        seen[index] = 1'b1;
        busy[entry.slot] = 1'b0;
        checked++;
        asked += entry.more;
        if (result.data.slot != entry.slot || result.data.enter != entry.enter ||
            result.data.more != entry.more || result.data.inst_id != entry.inst_id ||
            result.data.inst_flags != entry.inst_flags || result.data.blas_root != entry.blas_root) begin
          report($sformatf(
                 "record %0d (line kind %0d) slot %0d result %p, expected enter %0d more %0d inst %h flags %h root %h",
                 index,
                 entry.kind,
                 entry.slot,
                 result.data,
                 entry.enter,
                 entry.more,
                 entry.inst_id,
                 entry.inst_flags,
                 entry.blas_root
                 ));
        end
        if (ray_wr.valid != entry.enter) begin
          report($sformatf("record %0d instance ray write %0d, expected %0d", index, ray_wr.valid,
                           entry.enter));
        end else if (entry.enter) begin
          entered++;
          if (ray_wr.data !== entry.setup) begin
            report($sformatf(
                   "record %0d (line kind %0d) slot %0d instance ray\n  got      %p\n  expected %p",
                   index,
                   entry.kind,
                   entry.slot,
                   ray_wr.data,
                   entry.setup
                   ));
          end
        end
      end
    end

    // Time the pops. A gap counts for the rate only when the next record was queued before the pop
    // in front of it, so that the queue and not the driver set the gap.
    if (rst_n && inst_in.credit && popped.size() >= expected.size()) begin
      report("record popped with none queued");
    end else if (rst_n && inst_in.credit) begin
      index = expected[popped.size()];
      if (last_pop_index >= 0 && cases[index].section == cases[last_pop_index].section) begin
        gap = cycle - last_pop_cycle;
        gap_total[cases[index].section]++;
        if (sent_cycle[index] < last_pop_cycle) begin
          gap_sum[cases[index].section][cases[last_pop_index].kind] += gap;
          gap_count[cases[index].section][cases[last_pop_index].kind]++;
          if (gap != ((cases[last_pop_index].kind == INST_LINE_MOTION0) ? 1 : 3)) begin
            report($sformatf("record %0d popped %0d cycles after a line kind %0d", index, gap,
                             cases[last_pop_index].kind));
          end
        end
      end
      popped.push_back(index);
      pop_cycle.push_back(cycle);
      last_pop_index = index;
      last_pop_cycle = cycle;
    end
  end

  // Reset in mid-traffic: the records in flight are dropped, and so is every line 1 whose line 0
  // came before the reset
  int dropped;

  task automatic reset_in_traffic();
    repeat ($urandom_range(20)) idle();
    inst_in.valid <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    dropped += expected.size();
    $display("inst: reset in mid-traffic drops %0d records in flight", expected.size());
    expected.delete();
    popped.delete();
    pop_cycle.delete();
    busy = '0;
    last_pop_index = -1;
    sent_base = sent_total;
    returned_base = returned_total;
    reset_count++;

    // Leave the next send to the first cycle after the reset
    rst_n <= 1'b1;
  endtask

  // Test sequence

  string path;
  int    first;
  int    reset_at;
  real   gap_mean  [3];
  real   queued_share;

  initial begin
    rst_n              = 1'b0;
    inst_in.valid      = 1'b0;
    inst_in.data       = '0;
    world_ray_wr.valid = 1'b0;
    world_ray_wr.data  = '0;
    busy               = '0;
    reset_count        = 0;
    last_pop_index     = -1;
    sent_total         = 0;
    sent_base          = 0;
    returned_base      = 0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL: +vectors=FILE not given");
      $finish;
    end
    load_vectors(path);
    $display("inst: %0d records loaded from %s: %0d static, %0d line 0, %0d line 1", cases.size(),
             path, kind_count[INST_LINE_STATIC], kind_count[INST_LINE_MOTION0],
             kind_count[INST_LINE_MOTION1]);
    if (cases.size() < 100 || kind_count[INST_LINE_MOTION1] == 0) begin
      $display("FAIL: too few records, or no motion records");
      $finish;
    end
    seen       = new[cases.size()];
    generation = new[cases.size()];
    sent_cycle = new[cases.size()];
    for (int i = 0; i < cases.size(); i++) generation[i] = -1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Sections in file order: random gaps with a reset half way, then two back-to-back streams
    first = 0;
    for (int section = 0; section < SECTIONS; section++) begin
      int last;
      last = first;
      while (last < cases.size() && cases[last].section == section) last++;
      gap_percent = (section == SECTION_RANDOM) ? 30 : 0;
      reset_at = (section == SECTION_RANDOM) ? first + (last - first) / 2 : -1;
      while (reset_at >= 0 && reset_at < last && cases[reset_at].kind == INST_LINE_MOTION1) reset_at++;
      $display("inst: section %0d, records %0d to %0d%s", section, first, last - 1,
               (section == SECTION_RANDOM) ? ", random gaps and a reset" : ", back to back");
      for (int i = first; i < last; i++) begin
        if (i == reset_at) reset_in_traffic();
        send_case(i);
      end

      // Let the section drain, so that its gaps stay its own
      while (expected.size() != 0 && cycle < WATCHDOG_CYCLES) idle();
      first = last;
    end
    if (first != cases.size()) report($sformatf("records after %0d belong to no section", first));

    repeat (50) idle();
    if (expected.size() != 0) report($sformatf("%0d results missing", expected.size()));
    if (credits_held() != CREDITS) report($sformatf("%0d credits at the end", credits_held()));

    // Rates of the back-to-back sections
    for (int section = 1; section < SECTIONS; section++) begin
      int queued;
      queued = 0;
      for (int kind = 0; kind < 3; kind++) begin
        queued += gap_count[section][kind];
        gap_mean[kind] = gap_count[section][kind] ? real'(gap_sum[section][kind]) /
            real'(gap_count[section][kind]) : 0.0;
      end
      queued_share = gap_total[section] ? real'(queued) / real'(gap_total[section]) : 0.0;
      $display("inst: section %0d, %0d of %0d gaps set by the queue; cycles after static %.2f (%0d), line 0 %.2f (%0d), line 1 %.2f (%0d)",
               section, queued, gap_total[section], gap_mean[0], gap_count[section][0], gap_mean[1],
               gap_count[section][1], gap_mean[2], gap_count[section][2]);
      if (queued_share < BACK_TO_BACK_MIN) begin
        report($sformatf("section %0d kept the queue full for only %.0f%% of its gaps", section,
                         100.0 * queued_share));
      end
      if (gap_count[section][1] != 0 && gap_count[section][2] != 0) begin
        $display("inst: section %0d, %.2f cycles per motion instance (target 4), %s", section,
                 gap_mean[1] + gap_mean[2], gap_count[section][0] ?
                 $sformatf("%.2f per static record (target 3)", gap_mean[0]) : "no static records");
      end
    end
    if (gap_count[2][1] == 0 || gap_count[2][2] == 0) report("rate of motion instances not measured");

    $display("inst: %0d results checked, %0d entered, %0d asked for line 1, %0d dropped by the reset, %0d line 1s skipped after it, %0d sends waited",
             checked, entered, asked, dropped, skipped, stalled);
    $display("inst: %0d to %0d cycles from leaving the queue to the result", latency_min,
             latency_max);
    if (latency_min != latency_max) report("latency not fixed");
    if (checked + dropped + skipped != cases.size() || entered == 0 || asked == 0 || checked == entered) begin
      report("record mix or count wrong");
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
