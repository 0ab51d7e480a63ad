// Triangle tester testbench
module bhr_tri_tb;
  import bhr_pkg::*;
  import bhr_ray_tb_pkg::*;

  localparam int QUEUE_DEPTH = 16;
  localparam int LINE_WORDS = 16;

  // The node cache takes a returned credit into its count a cycle later, issues with it in that
  // cycle and delivers the line four cycles after issue. The bench sends a cycle after it sees a
  // credit, so the credits are held back four cycles to give the same loop.
  localparam int CACHE_CREDIT_DELAY = 4;

  // Shortest and longest run of records with their waits met that is sent at the steady pace, and the
  // records sent at the random pace after each, so that both paces take their share of the vectors
  localparam int RATE_BURST = 2 * QUEUE_DEPTH;
  localparam int RATE_BURST_MAX = 8 * RATE_BURST;
  localparam int PACED_GAP = 16 * RATE_BURST;

  typedef struct {
    item_head_t head;
    tri_pick_t  pick;
    tri_rec_t   rec;
    tri_res_t   expected;
    int         group;
  } test_rec_t;

  logic clk;
  logic rst_n;

  // Design under test, and the clock, ray setups and credits of the shared bench

  bhr_credit_if #(.T(tri_in_t)) tri_in ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) world_ray_wr ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) inst_ray_wr ();
  bhr_pipe_if #(.T(tri_res_t)) result ();
  bhr_evt_if evt ();
  fp32_t closest_t[NUM_SLOTS];

  bhr_tester_bench #(
      .NAME       ("bhr_tri_tb"),
      .ITEM       ("triangle test"),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_bench (
      .clk         (clk),
      .rst_n       (rst_n),
      .closest_t   (closest_t),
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

  // Vectors and checking state

  test_rec_t tests[$];
  int group_hits[int];
  int mesh_misses;
  int quant_tests = 0;
  logic [CACHE_CREDIT_DELAY-1:0] credit_delay;

  // Rate of the steady bursts
  int steady_until = 0;
  int paced_until = 0;
  int steady_bursts = 0;
  int steady_cycles = 0;
  int steady_sent = 0;
  int longest_burst = 0;
  int burst_run = 0;
  int pop_run = 0;
  int longest_pop_run = 0;

  // Expected result of a record, from the fields that follow its inputs
  function automatic tri_res_t expected_of(item_head_t head, logic [31:0] prim_id, logic [31:0] hit,
                                           logic [31:0] opaque, logic [31:0] front, logic [31:0] t,
                                           logic [31:0] u, logic [31:0] v, logic [31:0] inst_id);
    tri_res_t expected;
    expected            = '0;
    expected.slot       = SLOT_W'(head.slot);
    expected.hit        = hit[0];
    expected.opaque     = opaque[0];
    expected.front_face = front[0];
    expected.prim_id    = prim_id;
    expected.inst_id    = inst_id;
    expected.t          = t;
    expected.u          = u;
    expected.v          = v;
    return expected;
  endfunction

  task automatic read_test(int fd);
    test_rec_t rec;
    logic [31:0] vertex[9];
    logic [31:0] prim_id, flags, hit, opaque, front, t, u, v, inst_id;
    int code;
    rec.head = read_item_head(fd);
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
    rec.pick                = '0;
    rec.expected = expected_of(rec.head, prim_id, hit, opaque, front, t, u, v, inst_id);
    tests.push_back(rec);
  endtask

  task automatic read_quant_test(int fd);
    test_rec_t rec;
    logic [31:0] word[LINE_WORDS];
    logic [31:0] index, prim_id, hit, opaque, front, t, u, v, inst_id;
    int code;
    rec.head = read_item_head(fd);
    for (int i = 0; i < LINE_WORDS; i++) begin
      code = $fscanf(fd, "%h", word[i]);
    end
    code = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h",
        index,
        prim_id,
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
      $fatal(1, "short quantized triangle record");
    end
    if (index > 3) begin
      $fatal(1, "quantized triangle index %0d out of range", index);
    end

    // Word k holds bytes 4k to 4k + 3 of the line
    for (int i = 0; i < LINE_WORDS; i++) begin
      rec.rec[32*i+:32] = word[i];
    end
    rec.pick.quant          = 1'b1;
    rec.pick.index          = index[QTRI_INDEX_W-1:0];
    rec.expected = expected_of(rec.head, prim_id, hit, opaque, front, t, u, v, inst_id);
    tests.push_back(rec);
    quant_tests++;
  endtask

  // Start a steady burst when the next records have their waits met already, and extend it over the
  // following records whose waits are met
  function automatic void find_burst();
    int last;
    if (u_bench.sent < paced_until || u_bench.sent + RATE_BURST > tests.size()) begin
      return;
    end
    for (int i = u_bench.sent; i < u_bench.sent + RATE_BURST; i++) begin
      if (!u_bench.waits_met(tests[i].head)) begin
        return;
      end
    end
    last = u_bench.sent + RATE_BURST;
    while (last < tests.size() && last < u_bench.sent + RATE_BURST_MAX &&
           u_bench.waits_met(tests[last].head)) begin
      last++;
    end
    steady_until = last;
    paced_until = last + PACED_GAP;
    steady_bursts++;
  endfunction

  task automatic check_result(tri_res_t actual);
    test_rec_t rec;
    rec = tests[u_bench.results];
    if (actual !== rec.expected) begin
      u_bench.errors++;
      if (u_bench.errors <= SHOW_ERRORS) begin
        $error("test %0d slot %0d level %0d: got %h, expected %h", u_bench.results, rec.head.slot,
               rec.head.level, actual, rec.expected);
      end
    end
    if (rec.group != 0) begin
      if (!group_hits.exists(rec.group)) begin
        group_hits[rec.group] = 0;
      end
      group_hits[rec.group] += int'(actual.hit);
    end
    u_bench.note_result(rec.head.slot, int'(actual.hit));
  endtask

  // Drive the triangles, and check every output as it appears
  always @(posedge clk) begin
    if (!rst_n) begin
      tri_in.valid <= 1'b0;
      credit_delay <= '0;
    end else begin
      logic sending;
      u_bench.observe(tri_in.valid);
      if (result.valid && u_bench.result_expected()) begin
        check_result(result.data);
      end
      credit_delay <= {credit_delay[CACHE_CREDIT_DELAY-2:0], tri_in.credit};
      u_bench.drive(credit_delay[CACHE_CREDIT_DELAY-1], evt.perf_tri_test);

      // Measure the longest run of pops
      pop_run = evt.perf_tri_test ? pop_run + 1 : 0;
      longest_pop_run = (pop_run > longest_pop_run) ? pop_run : longest_pop_run;

      // Pick the pace
      find_burst();
      u_bench.steady = u_bench.sent < steady_until;

      // Send the next triangle
      tri_in.valid <= 1'b0;
      sending = u_bench.sent < tests.size() && u_bench.may_send(tests[u_bench.sent].head);
      if (u_bench.steady) begin
        steady_cycles++;
        steady_sent += int'(sending);
        burst_run = sending ? burst_run + 1 : 0;
        longest_burst = (burst_run > longest_burst) ? burst_run : longest_burst;
      end else begin
        burst_run = 0;
      end
      if (sending) begin
        test_rec_t rec;
        tri_in_t   data;
        rec        = tests[u_bench.sent];
        data.slot  = SLOT_W'(rec.head.slot);
        data.level = rec.head.level[0];
        data.pick  = rec.pick;
        data.rec   = rec.rec;
        tri_in.valid <= 1'b1;
        tri_in.data  <= data;
        u_bench.note_sent(rec.head);
      end
      u_bench.scramble();
    end
  end

  // Run

  initial begin
    string path;
    string tag;
    int    fd;
    int    rate_failures;
    mesh_misses = 0;
    fd = u_bench.open_plusarg(path);
    while (u_bench.next_any_item(
        fd, tag
    )) begin
      if (tag == "T") begin
        read_test(fd);
      end else if (tag == "Q") begin
        read_quant_test(fd);
      end else begin
        $fatal(1, "unknown record %s", tag);
      end
    end
    $fclose(fd);
    u_bench.loaded(tests.size(), path);
    $display("bhr_tri_tb: %0d FP32 records and %0d quantized triangles", tests.size() - quant_tests,
             quant_tests);

    // Allow every test and write a full pass through the pipeline
    u_bench.run_items(u_dut.LATENCY * (tests.size() + u_bench.writes.size()) + 2000);
    foreach (group_hits[group]) begin
      if (group_hits[group] == 0) begin
        mesh_misses++;
        $error("ray %0d through a closed mesh hit none of its triangles", group);
      end
    end

    // Every cycle of a steady burst must send a triangle, or the credits do not cover the loop
    rate_failures = 0;
    $display("bhr_tri_tb: rate %0d triangles in %0d cycles of %0d steady bursts, longest %0d, longest run of pops %0d",
             steady_sent, steady_cycles, steady_bursts, longest_burst, longest_pop_run);
    if (steady_bursts == 0 || longest_burst < RATE_BURST) begin
      $error("no steady burst of %0d triangles to measure the rate on", RATE_BURST);
      rate_failures++;
    end else if (steady_sent < steady_cycles || longest_pop_run < longest_burst) begin
      $error("tester took %0d triangles in %0d cycles of steady bursts, below one a cycle",
             steady_sent, steady_cycles);
      rate_failures++;
    end
    u_bench.report($sformatf(
                   "%0d tests, %0d hits, %0d cycles, %0d result mismatches, %0d setup mismatches, %0d of %0d closed-mesh rays hit nothing",
                   u_bench.results,
                   u_bench.hits_seen,
                   u_bench.cycle,
                   u_bench.errors,
                   u_bench.setup_errors,
                   mesh_misses,
                   group_hits.num()
                   ), mesh_misses + rate_failures);
    $finish;
  end

endmodule
