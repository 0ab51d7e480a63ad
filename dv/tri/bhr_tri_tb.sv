// Triangle tester testbench
module bhr_tri_tb;
  import bhr_pkg::*;
  import bhr_ray_tb_pkg::*;

  localparam int QUEUE_DEPTH = 16;

  typedef struct {
    item_head_t head;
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
    end else begin
      u_bench.observe(tri_in.valid);
      if (result.valid && u_bench.result_expected()) begin
        check_result(result.data);
      end
      u_bench.drive(tri_in.credit, evt.perf_tri_test);

      // Send the next triangle
      tri_in.valid <= 1'b0;
      if (u_bench.sent < tests.size() && u_bench.may_send(tests[u_bench.sent].head)) begin
        test_rec_t rec;
        tri_in_t   data;
        rec        = tests[u_bench.sent];
        data.slot  = SLOT_W'(rec.head.slot);
        data.level = rec.head.level[0];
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
    int    fd;
    mesh_misses = 0;
    fd = u_bench.open_plusarg(path);
    while (u_bench.next_item(
        fd, "T"
    )) begin
      read_test(fd);
    end
    $fclose(fd);
    u_bench.loaded(tests.size(), path);

    // Allow every test and write a full pass through the pipeline
    u_bench.run_items(u_dut.LATENCY * (tests.size() + u_bench.writes.size()) + 2000);
    foreach (group_hits[group]) begin
      if (group_hits[group] == 0) begin
        mesh_misses++;
        $error("ray %0d through a closed mesh hit none of its triangles", group);
      end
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
                   ), mesh_misses);
    $finish;
  end

endmodule
