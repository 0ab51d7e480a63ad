// Triangle tester testbench
module bhr_tri_tb;
  import bhr_pkg::*;
  import bhr_ray_tb_pkg::*;

  localparam int QUEUE_DEPTH = 16;
  localparam int RESET_CYCLES = 5;

  typedef struct {
    item_head_t head;
    tri_rec_t   rec;
    tri_res_t   expected;
    int         group;
  } test_rec_t;

  bhr_tb_clock_if clock ();
  logic clk;
  logic rst_n;

  assign clk = clock.clk;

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
      .evt         (evt)
  );

  // Vectors and checking state

  tester_run bench = new("bhr_tri_tb", "triangle test", QUEUE_DEPTH, clock);
  test_rec_t tests[$];
  int group_hits[int];
  int mesh_misses;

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
    rec.expected            = '0;
    rec.expected.slot       = SLOT_W'(rec.head.slot);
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

  task automatic check_result(tri_res_t actual);
    test_rec_t rec;
    rec = tests[bench.results];
    if (actual !== rec.expected) begin
      bench.errors++;
      if (bench.errors <= SHOW_ERRORS) begin
        $error("test %0d slot %0d level %0d: got %h, expected %h", bench.results, rec.head.slot,
               rec.head.level, actual, rec.expected);
      end
    end
    if (rec.group != 0) begin
      if (!group_hits.exists(rec.group)) begin
        group_hits[rec.group] = 0;
      end
      group_hits[rec.group] += int'(actual.hit);
    end
    bench.note_result(rec.head.slot, int'(actual.hit));
  endtask

  // Drive the ray setups, triangles and credits, and check every output as it appears
  always @(posedge clk) begin
    if (!rst_n) begin
      setup_valid[0] <= 1'b0;
      setup_valid[1] <= 1'b0;
      tri_in.valid   <= 1'b0;
    end else begin
      int      level;
      ray_in_t ray;
      bit      pick  [NUM_SLOTS];
      fp32_t   value [NUM_SLOTS];

      // Observe
      bench.observe(tri_in.valid, world_ray_wr.valid, world_ray_wr.data, inst_ray_wr.valid,
                    inst_ray_wr.data);
      if (result.valid && bench.result_expected()) begin
        check_result(result.data);
      end
      bench.end_observe(tri_in.credit, evt.perf_tri_test);

      // Send the next ray setup
      setup_valid[0] <= 1'b0;
      setup_valid[1] <= 1'b0;
      if (bench.next_write(level, ray)) begin
        setup_valid[level] <= 1'b1;
        setup_ray[level]   <= ray;
      end

      // Send the next triangle
      tri_in.valid <= 1'b0;
      if (bench.sent < tests.size() && bench.may_send(tests[bench.sent].head)) begin
        test_rec_t rec;
        tri_in_t   data;
        rec        = tests[bench.sent];
        data.slot  = SLOT_W'(rec.head.slot);
        data.level = rec.head.level[0];
        data.rec   = rec.rec;
        tri_in.valid <= 1'b1;
        tri_in.data <= data;
        closest_t[rec.head.slot] <= rec.head.tc;
        bench.note_sent(rec.head.slot);
      end

      // Scramble the distances of idle slots
      bench.scramble(pick, value);
      foreach (pick[slot]) begin
        if (pick[slot]) begin
          closest_t[slot] <= value[slot];
        end
      end
    end
  end

  // Run

  initial begin
    string path;
    int    fd;
    rst_n       = 1'b0;
    mesh_misses = 0;
    foreach (closest_t[slot]) closest_t[slot] = $urandom();
    fd = bench.open_plusarg(path);
    while (bench.next_item(
        fd, "T"
    )) begin
      read_test(fd);
    end
    $fclose(fd);
    bench.loaded(tests.size(), path);

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Allow every test and write a full pass through the pipeline
    bench.wait_results(u_dut.LATENCY * (tests.size() + bench.writes.size()) + 2000);
    foreach (group_hits[group]) begin
      if (group_hits[group] == 0) begin
        mesh_misses++;
        $error("ray %0d through a closed mesh hit none of its triangles", group);
      end
    end
    bench.report($sformatf(
                 "%0d tests, %0d hits, %0d cycles, %0d result mismatches, %0d setup mismatches, %0d of %0d closed-mesh rays hit nothing",
                 bench.results,
                 bench.hits_seen,
                 bench.cycle,
                 bench.errors,
                 bench.setup_errors,
                 mesh_misses,
                 group_hits.num()
                 ), mesh_misses);
    $finish;
  end

endmodule
