// Ray setup stimulus of the tester testbenches
package bhr_ray_tb_pkg;
  import bhr_pkg::*;

  localparam int SHOW_ERRORS = 10;

  // Inputs of one ray setup
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    vec3_t             org;
    vec3_t             dir;
    fp32_t             tmin;
    logic [7:0]        ray_flags;
    logic [31:0]       inst_id;
    logic [7:0]        inst_flags;
  } ray_in_t;

  // Leading fields of every tester record: its ray, what it waits for and the closest distance
  typedef struct {
    int    level;
    int    slot;
    int    wait_wr;
    int    wait_res;
    fp32_t tc;
  } item_head_t;

  // Ray write of the vectors and the setup it must produce
  typedef struct {
    int            level;
    int            slot;
    int            wait_res;
    ray_in_t       ray;
    ray_setup_wr_t expected;
  } write_rec_t;

  function automatic int open_vectors(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open vector file %s", path);
    end
    return fd;
  endfunction

  // Read the tag of the next record, false at the end of the file
  function automatic logic next_record(int fd, output string tag);
    if ($feof(fd)) begin
      return 1'b0;
    end
    return $fscanf(fd, "%s", tag) == 1;
  endfunction

  // Read the leading fields of a tester record after its tag
  function automatic item_head_t read_item_head(int fd);
    item_head_t head;
    int code;
    code =
        $fscanf(fd, "%h %h %h %h %h", head.level, head.slot, head.wait_wr, head.wait_res, head.tc);
    if (code != 5) begin
      $fatal(1, "short record");
    end
    return head;
  endfunction

  // Read a ray write record after its tag
  function automatic write_rec_t read_ray_write(int fd);
    write_rec_t rec;
    logic [31:0] rcp_x, rcp_y, rcp_z, ovf, kx, ky, kz, sx, sy, sz;
    logic [31:0] level, slot, wait_res, org_x, org_y, org_z, dir_x, dir_y, dir_z, tmin;
    logic [31:0] ray_flags, inst_id, inst_flags;
    int code;
    // Scan into whole words first, because Verilator cannot scan into fields of a packed struct
    code = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h",
        level,
        slot,
        wait_res,
        org_x,
        org_y,
        org_z,
        dir_x,
        dir_y,
        dir_z,
        tmin,
        ray_flags,
        inst_id,
        inst_flags
    );
    rec.level = $bits(rec.level)'(level);
    rec.slot = $bits(rec.slot)'(slot);
    rec.wait_res = $bits(rec.wait_res)'(wait_res);
    rec.ray.org.x = org_x;
    rec.ray.org.y = org_y;
    rec.ray.org.z = org_z;
    rec.ray.dir.x = dir_x;
    rec.ray.dir.y = dir_y;
    rec.ray.dir.z = dir_z;
    rec.ray.tmin = tmin;
    rec.ray.ray_flags = $bits(rec.ray.ray_flags)'(ray_flags);
    rec.ray.inst_id = $bits(rec.ray.inst_id)'(inst_id);
    rec.ray.inst_flags = $bits(rec.ray.inst_flags)'(inst_flags);
    if (code != 13) begin
      $fatal(1, "short ray record");
    end
    code = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h", rcp_x, rcp_y, rcp_z, ovf, kx, ky, kz, sx,
                   sy, sz);
    if (code != 10) begin
      $fatal(1, "short ray setup record");
    end
    rec.ray.slot                      = SLOT_W'(rec.slot);
    rec.expected                      = '0;
    rec.expected.slot                 = SLOT_W'(rec.slot);
    rec.expected.box_ray.org          = rec.ray.org;
    rec.expected.box_ray.tmin         = rec.ray.tmin;
    rec.expected.box_ray.rcp.x        = rcp_x;
    rec.expected.box_ray.rcp.y        = rcp_y;
    rec.expected.box_ray.rcp.z        = rcp_z;
    rec.expected.box_ray.rcp_overflow = ovf[2:0];
    rec.expected.tri_ray.org          = rec.ray.org;
    rec.expected.tri_ray.tmin         = rec.ray.tmin;
    rec.expected.tri_ray.kx           = axis_e'(kx[1:0]);
    rec.expected.tri_ray.ky           = axis_e'(ky[1:0]);
    rec.expected.tri_ray.kz           = axis_e'(kz[1:0]);
    rec.expected.tri_ray.shear_x      = sx;
    rec.expected.tri_ray.shear_y      = sy;
    rec.expected.tri_ray.shear_z      = sz;
    rec.expected.tri_ray.ray_flags    = rec.ray.ray_flags;
    rec.expected.tri_ray.inst_id      = rec.ray.inst_id;
    rec.expected.tri_ray.inst_flags   = rec.ray.inst_flags;
    return rec;
  endfunction

  // Compare a ray setup output with the next expected write
  function automatic void check_setup(ray_setup_wr_t actual, const ref write_rec_t writes[$],
                                      ref int seen, ref int errors);
    ray_setup_wr_t expected;
    if (seen >= writes.size()) begin
      $error("ray setup output with no ray sent");
      errors++;
      return;
    end
    expected = writes[seen].expected;
    if (actual !== expected) begin
      errors++;
      if (errors <= SHOW_ERRORS) begin
        $error("ray setup %0d: got %h, expected %h", seen, actual, expected);
      end
    end
    seen++;
  endfunction

  // Pass every cycle, every other on average, or one in ten
  function automatic logic gate(int mode);
    case (mode)
      0: return 1'b1;
      1: return $urandom_range(0, 1) == 0;
      default: return $urandom_range(0, 9) == 0;
    endcase
  endfunction

  // Change the pace now and then
  function automatic void change_pace(ref int phase, ref int phase_left);
    if (phase_left == 0) begin
      phase = $urandom_range(0, 2);
      phase_left = $urandom_range(32, 256);
    end else begin
      phase_left--;
    end
  endfunction

  // Return each credit at once or up to four cycles late
  function automatic void return_credits(logic credit, int cycle, ref int credit_due[$],
                                         ref int credits);
    if (credit) begin
      credit_due.push_back(cycle + (($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : 0));
    end
    while (credit_due.size() > 0 && credit_due[0] <= cycle) begin
      void'(credit_due.pop_front());
      credits++;
    end
  endfunction

  // Count the longest run of back-to-back inputs
  function automatic void count_run(logic valid, ref int run, ref int busy_cycles,
                                    ref int longest_run);
    if (valid) begin
      run++;
      busy_cycles++;
      longest_run = (run > longest_run) ? run : longest_run;
    end else begin
      run = 0;
    end
  endfunction

  // Check that every ray left its setup and every credit came back
  function automatic void check_drained(int setups_seen, int writes, int credits, int queue_depth,
                                        ref int errors);
    if (setups_seen != writes) begin
      $error("%0d ray setups out for %0d sent", setups_seen, writes);
      errors++;
    end
    if (credits != queue_depth) begin
      $error("%0d credits back at the end, expected %0d", credits, queue_depth);
      errors++;
    end
  endfunction

  // Ray writes, credits, pace and tallies of a tester testbench. The testbench keeps its own
  // records and result checks, and calls these once a cycle from its driving process.
  class tester_run;
    string                  name;
    string                  item;
    int                     queue_depth;
    virtual bhr_tb_clock_if clock;
    write_rec_t             writes       [        $];
    int                     items;
    int                     cycle;
    int                     write_next;
    int                     sent;
    int                     landed;
    int                     results;
    int                     credits;
    int                     inflight     [NUM_SLOTS];
    int                     credit_due   [        $];
    int                     phase;
    int                     phase_left;
    int                     errors;
    int                     setup_errors;
    int                     setups_seen;
    int                     perf_events;
    int                     hits_seen;
    int                     run;
    int                     longest_run;
    int                     busy_cycles;

    function new(string name, string item, int queue_depth, virtual bhr_tb_clock_if clock);
      this.name        = name;
      this.item        = item;
      this.queue_depth = queue_depth;
      this.clock       = clock;
      credits          = queue_depth;
      foreach (inflight[slot]) inflight[slot] = 0;
    endfunction

    // Open the vector file that +vectors= names
    function int open_plusarg(output string path);
      if (!$value$plusargs("vectors=%s", path)) begin
        $fatal(1, "no +vectors=FILE given");
      end
      return open_vectors(path);
    endfunction

    // Keep the ray writes up to the next record with the given tag, false at the end of the file
    function logic next_item(int fd, string item_tag);
      string tag;
      while (next_record(
          fd, tag
      )) begin
        if (tag == "W") begin
          writes.push_back(read_ray_write(fd));
        end else if (tag == item_tag) begin
          return 1'b1;
        end else begin
          $fatal(1, "unknown record %s", tag);
        end
      end
      return 1'b0;
    endfunction

    function void loaded(int count, string path);
      items = count;
      $display("%s: %0d ray writes and %0d %ss from %s", name, writes.size(), items, item, path);
      if (items == 0) begin
        $fatal(1, "no %ss to test", item);
      end
    endfunction

    // Observe the input and both ray setups, counting the longest run of back-to-back inputs
    function void observe(logic in_valid, logic world_valid, ray_setup_wr_t world_data,
                          logic inst_valid, ray_setup_wr_t inst_data);
      cycle++;
      count_run(in_valid, run, busy_cycles, longest_run);
      if (world_valid) begin
        check_setup(world_data, writes, setups_seen, setup_errors);
        landed++;
      end
      if (inst_valid) begin
        check_setup(inst_data, writes, setups_seen, setup_errors);
        landed++;
      end
    endfunction

    // Count an error for a result with nothing outstanding
    function logic result_expected();
      if (results >= sent) begin
        $error("result with no %s outstanding", item);
        errors++;
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void note_result(int slot, int hits);
      hits_seen += hits;
      inflight[slot]--;
      results++;
    endfunction

    // Take back credits and change the pace now and then
    function void end_observe(logic credit, logic perf_event);
      if (perf_event) begin
        perf_events++;
      end
      return_credits(credit, cycle, credit_due, credits);
      change_pace(phase, phase_left);
    endfunction

    // Send the next ray setup once the rays reading its slot are done
    function logic next_write(output int level, output ray_in_t ray);
      if (write_next < writes.size() && results >= writes[write_next].wait_res && gate(
              phase == 2 ? 1 : 0
          )) begin
        level = writes[write_next].level;
        ray   = writes[write_next].ray;
        write_next++;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Send the next record with a credit, once the writes and results it waits for are in
    function logic may_send(item_head_t head);
      return credits > 0 && landed >= head.wait_wr && results >= head.wait_res && gate(phase);
    endfunction

    function void note_sent(int slot);
      inflight[slot]++;
      credits--;
      sent++;
    endfunction

    // Scramble the closest distances of idle slots, which the tester must not read
    function void scramble(output bit pick[NUM_SLOTS], output fp32_t value[NUM_SLOTS]);
      foreach (pick[slot]) begin
        pick[slot]  = 1'b0;
        value[slot] = '0;
      end
      for (int i = 0; i < 4; i++) begin
        int slot;
        slot = $urandom_range(0, NUM_SLOTS - 1);
        if (inflight[slot] == 0) begin
          pick[slot]  = 1'b1;
          value[slot] = $urandom();
        end
      end
    endfunction

    // Wait for every result or the watchdog, then check that everything drained
    task wait_results(int watchdog);
      int reported;
      reported = 0;
      fork
        while (results < items) begin
          @(posedge clock.clk);
          if (results - reported >= 1000) begin
            reported = results;
            $display("%s: %0d of %0d %ss checked at cycle %0d", name, results, items, item, cycle);
          end
        end
        begin
          repeat (watchdog) @(posedge clock.clk);
          $error("watchdog: %0d of %0d %ss returned after %0d cycles", results, items, item,
                 watchdog);
          errors++;
        end
      join_any
      disable fork;

      repeat (50) @(posedge clock.clk);
      if (perf_events != items) begin
        $error("%0d %s events for %0d %ss", perf_events, item, items, item);
        errors++;
      end
      check_drained(setups_seen, writes.size(), credits, queue_depth, errors);
    endtask

    // Print the totals and the verdict, which also counts the testbench's own failures
    function void report(string totals, int own_failures);
      $display("%s: %s", name, totals);
      if (errors == 0 && setup_errors == 0 && own_failures == 0) begin
        $display("%s: PASS", name);
      end else begin
        $error("%s: FAIL", name);
      end
      $display("%s: input valid in %0d of %0d cycles, longest back-to-back run %0d", name,
               busy_cycles, cycle, longest_run);
    endfunction
  endclass

endpackage
