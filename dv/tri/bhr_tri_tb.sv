// Triangle tester testbench
module bhr_tri_tb;
  import bhr_pkg::*;
  import bhr_ray_tb_pkg::*;

  localparam int QUEUE_DEPTH = 16;
  localparam int RESET_CYCLES = 5;

  typedef struct {
    int       level;
    int       slot;
    int       wait_wr;
    int       wait_res;
    fp32_t    tc;
    tri_rec_t rec;
    tri_res_t expected;
    int       group;
  } test_rec_t;

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Design under test and the two ray setups feeding its RAMs

  bhr_credit_if #(.T(tri_in_t)) tri_in ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) world_ray_wr ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) inst_ray_wr ();
  bhr_pipe_if #(.T(tri_res_t)) result ();
  bhr_evt_if evt ();
  fp32_t closest_t[NUM_SLOTS];

  logic setup_valid[2];
  ray_in_t setup_ray[2];

  bhr_ray_setup_pair u_setups (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (setup_valid),
      .ray         (setup_ray),
      .world_ray_wr(world_ray_wr),
      .inst_ray_wr (inst_ray_wr)
  );

  bhr_tri u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .tri_in      (tri_in),
      .world_ray_wr(world_ray_wr),
      .inst_ray_wr (inst_ray_wr),
      .closest_t   (closest_t),
      .result      (result),
      .hold        (1'b0),
      .evt         (evt)
  );

  // Vectors

  write_rec_t writes[$];
  test_rec_t  tests [$];

  task automatic load_vectors(string path);
    int    fd;
    string tag;
    fd = open_vectors(path);
    while (next_record(
        fd, tag
    )) begin
      if (tag == "W") begin
        writes.push_back(read_ray_write(fd));
      end else if (tag == "T") begin
        read_test(fd);
      end else begin
        $fatal(1, "unknown record %s in %s", tag, path);
      end
    end
    $fclose(fd);
  endtask

  task automatic read_test(int fd);
    test_rec_t rec;
    logic [31:0] vertex[9];
    logic [31:0] prim_id, flags, hit, opaque, front, t, u, v, inst_id;
    int code;
    code = $fscanf(fd, "%h %h %h %h %h", rec.level, rec.slot, rec.wait_wr, rec.wait_res, rec.tc);
    if (code != 5) begin
      $fatal(1, "short triangle record");
    end
    for (int i = 0; i < 9; i++) begin
      code = $fscanf(fd, "%h", vertex[i]);
    end
    code = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h",
        prim_id,
        flags,
        hit,
        opaque,
        front,
        t,
        u,
        v,
        inst_id,
        rec.group
    );
    if (code != 10) begin
      $fatal(1, "short triangle record");
    end

    // Fill the reserved fields with noise, which the tester must ignore
    rec.rec.rsvd            = {6{$urandom()}};
    rec.rec.v0              = {vertex[2], vertex[1], vertex[0]};
    rec.rec.v1              = {vertex[5], vertex[4], vertex[3]};
    rec.rec.v2              = {vertex[8], vertex[7], vertex[6]};
    rec.rec.prim_id         = prim_id;
    rec.rec.flags           = flags[7:0];
    rec.expected            = '0;
    rec.expected.slot       = SLOT_W'(rec.slot);
    rec.expected.hit        = hit[0];
    rec.expected.opaque     = opaque[0];
    rec.expected.front_face = front[0];
    rec.expected.prim_id    = prim_id;
    rec.expected.inst_id    = inst_id;
    rec.expected.t          = t;
    rec.expected.u          = u;
    rec.expected.v          = v;
    tests.push_back(rec);
  endtask

  // Stimulus and checking state

  int write_next;
  int test_next;
  int landed;
  int results;
  int credits;
  int inflight[NUM_SLOTS];
  int credit_due[$];
  int phase;
  int phase_left;
  int errors;
  int setup_errors;
  int perf_tests;
  int group_hits[int];
  int setups_seen;
  int hits_seen;
  int run;
  int longest_run;
  int busy_cycles;
  int mesh_misses;

  // Dependencies of the next ray write and the next request, as the vectors give them
  function automatic logic write_ready();
    return write_next < writes.size() && results >= writes[write_next].wait_res;
  endfunction

  function automatic logic request_ready();
    return test_next < tests.size() && credits > 0 && landed >= tests[test_next].wait_wr &&
        results >= tests[test_next].wait_res;
  endfunction

  task automatic check_result(tri_res_t actual);
    test_rec_t rec;
    rec = tests[results];
    if (actual !== rec.expected) begin
      errors++;
      if (errors <= SHOW_ERRORS) begin
        $error("test %0d slot %0d level %0d: got %h, expected %h", results, rec.slot, rec.level,
               actual, rec.expected);
      end
    end
    if (rec.group != 0) begin
      if (!group_hits.exists(rec.group)) begin
        group_hits[rec.group] = 0;
      end
      group_hits[rec.group] += int'(actual.hit);
    end
    hits_seen += int'(actual.hit);
    inflight[rec.slot]--;
    results++;
  endtask

  // Drive the ray setups, nodes and credits, and check every output as it appears
  always @(posedge clk) begin
    if (!rst_n) begin
      setup_valid[0] <= 1'b0;
      setup_valid[1] <= 1'b0;
      tri_in.valid   <= 1'b0;
    end else begin
      cycle++;

      // Observe, counting the longest run of back-to-back inputs
      count_run(tri_in.valid, run, busy_cycles, longest_run);
      if (world_ray_wr.valid) begin
        check_setup(world_ray_wr.data, writes, setups_seen, setup_errors);
        landed++;
      end
      if (inst_ray_wr.valid) begin
        check_setup(inst_ray_wr.data, writes, setups_seen, setup_errors);
        landed++;
      end
      if (result.valid) begin
        if (results >= test_next) begin
          $error("result with no triangle outstanding");
          errors++;
        end else begin
          check_result(result.data);
        end
      end
      if (evt.perf_tri_test) begin
        perf_tests++;
      end
      return_credits(tri_in.credit, cycle, credit_due, credits);

      // Change the pace now and then
      change_pace(phase, phase_left);

      // Send the next ray setup once the rays reading its slot are done
      setup_valid[0] <= 1'b0;
      setup_valid[1] <= 1'b0;
      if (write_ready() && gate(phase == 2 ? 1 : 0)) begin
        int level;
        level = writes[write_next].level;
        setup_valid[level] <= 1'b1;
        setup_ray[level]   <= writes[write_next].ray;
        write_next++;
      end

      // Send the next triangle with a credit, once its ray is written
      tri_in.valid <= 1'b0;
      if (request_ready() && gate(phase)) begin
        test_rec_t rec;
        tri_in_t   data;
        rec        = tests[test_next];
        data.slot  = SLOT_W'(rec.slot);
        data.level = rec.level[0];
        data.rec   = rec.rec;
        tri_in.valid <= 1'b1;
        tri_in.data <= data;
        closest_t[rec.slot] <= rec.tc;
        inflight[rec.slot]++;
        credits--;
        test_next++;
      end

      // Scramble the closest distances of idle slots, which the tester must not read
      for (int i = 0; i < 4; i++) begin
        int slot;
        slot = $urandom_range(0, NUM_SLOTS - 1);
        if (inflight[slot] == 0) begin
          closest_t[slot] <= $urandom();
        end
      end
    end
  end

  // Run

  initial begin
    string path;
    int    watchdog;
    rst_n        = 1'b0;
    cycle        = 0;
    write_next   = 0;
    test_next    = 0;
    landed       = 0;
    results      = 0;
    credits      = QUEUE_DEPTH;
    phase        = 0;
    phase_left   = 0;
    errors       = 0;
    setup_errors = 0;
    perf_tests   = 0;
    setups_seen  = 0;
    hits_seen    = 0;
    run          = 0;
    longest_run  = 0;
    busy_cycles  = 0;
    mesh_misses  = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      inflight[s]  = 0;
      closest_t[s] = $urandom();
    end
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors=FILE given");
    end
    load_vectors(path);
    $display("bhr_tri_tb: %0d ray writes and %0d triangle tests from %s", writes.size(),
             tests.size(), path);
    if (tests.size() == 0) begin
      $fatal(1, "no triangles to test");
    end
    // Allow every test and write a full pass through the pipeline
    watchdog = u_dut.LATENCY * (tests.size() + writes.size()) + 2000;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    fork
      begin
        int reported;
        reported = 0;
        while (results < tests.size()) begin
          @(posedge clk);
          if (results - reported >= 1000) begin
            reported = results;
            $display("bhr_tri_tb: %0d of %0d tests checked at cycle %0d", results, tests.size(),
                     cycle);
          end
        end
      end
      begin
        repeat (watchdog) @(posedge clk);
        $error("watchdog: %0d of %0d tests returned after %0d cycles", results, tests.size(),
               watchdog);
        errors++;
      end
    join_any
    disable fork;

    repeat (50) @(posedge clk);
    if (perf_tests != tests.size()) begin
      $error("%0d test events for %0d tests", perf_tests, tests.size());
      errors++;
    end
    foreach (group_hits[group]) begin
      if (group_hits[group] == 0) begin
        mesh_misses++;
        $error("ray %0d through a closed mesh hit none of its triangles", group);
      end
    end
    check_drained(setups_seen, writes.size(), credits, QUEUE_DEPTH, errors);
    $display(
        "bhr_tri_tb: %0d tests, %0d hits, %0d cycles, %0d result mismatches, %0d setup mismatches, %0d of %0d closed-mesh rays hit nothing",
        results, hits_seen, cycle, errors, setup_errors, mesh_misses, group_hits.num());
    if (errors == 0 && setup_errors == 0 && mesh_misses == 0) begin
      $display("bhr_tri_tb: PASS");
    end else begin
      $error("bhr_tri_tb: FAIL");
    end
    $display("bhr_tri_tb: input valid in %0d of %0d cycles, longest back-to-back run %0d",
             busy_cycles, cycle, longest_run);
    $finish;
  end

endmodule
