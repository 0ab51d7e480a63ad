// Box tester testbench
module bhr_box_tb;
  import bhr_pkg::*;
  import bhr_ray_tb_pkg::*;

  localparam int QUEUE_DEPTH = 16;

  typedef struct {
    item_head_t head;
    box_node_t  node;
    box_res_t   expected;
    logic [3:0] mask64;
  } node_rec_t;

  logic clk;
  logic rst_n;

  // Design under test, and the clock, ray setups and credits of the shared bench

  bhr_credit_if #(.T(box_in_t)) node_in ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) world_ray_wr ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) inst_ray_wr ();
  bhr_pipe_if #(.T(box_res_t)) result ();
  bhr_evt_if evt ();
  fp32_t closest_t[NUM_SLOTS];

  bhr_tester_bench #(
      .NAME       ("bhr_box_tb"),
      .ITEM       ("node"),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_bench (
      .clk         (clk),
      .rst_n       (rst_n),
      .closest_t   (closest_t),
      .world_ray_wr(world_ray_wr),
      .inst_ray_wr (inst_ray_wr)
  );

  bhr_box u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_in     (node_in),
      .world_ray_wr(world_ray_wr),
      .inst_ray_wr (inst_ray_wr),
      .closest_t   (closest_t),
      .result      (result),
      .evt         (evt)
  );

  // Vectors and checking state

  node_rec_t nodes[$];
  int f64_misses;

  task automatic read_node(int fd);
    node_rec_t        rec;
    logic      [31:0] exp_field[ 3];
    logic      [31:0] plane    [24];
    logic      [39:0] child    [ 4];
    logic      [39:0] out_child[ 4];
    logic      [31:0] out_entry[ 4];
    logic      [31:0] num_hit;
    logic      [31:0] mask64;
    int               code;
    rec.head = read_item_head(fd);
    code = $fscanf(
        fd,
        "%h %h %h %h %h %h",
        rec.node.org.x,
        rec.node.org.y,
        rec.node.org.z,
        exp_field[0],
        exp_field[1],
        exp_field[2]
    );
    if (code != 6) begin
      $fatal(1, "short node record");
    end
    for (int i = 0; i < 24; i++) begin
      code = $fscanf(fd, "%h", plane[i]);
    end
    for (int i = 0; i < 4; i++) begin
      code = $fscanf(fd, "%h", child[i]);
    end
    code = $fscanf(fd, "%h", num_hit);
    for (int i = 0; i < 4; i++) begin
      code = $fscanf(fd, "%h", out_child[i]);
    end
    for (int i = 0; i < 4; i++) begin
      code = $fscanf(fd, "%h", out_entry[i]);
    end
    code = $fscanf(fd, "%h", mask64);
    if (code != 1) begin
      $fatal(1, "short node record");
    end

    // Fill the reserved fields with noise, which the tester must ignore
    rec.node.rsvd_hi = $urandom();
    rec.node.rsvd_lo = 8'($urandom());
    rec.node.exp_x   = exp_field[0][7:0];
    rec.node.exp_y   = exp_field[1][7:0];
    rec.node.exp_z   = exp_field[2][7:0];
    for (int c = 0; c < CHILDREN; c++) begin
      rec.node.planes[c].lo_x = plane[6*c+0][7:0];
      rec.node.planes[c].hi_x = plane[6*c+1][7:0];
      rec.node.planes[c].lo_y = plane[6*c+2][7:0];
      rec.node.planes[c].hi_y = plane[6*c+3][7:0];
      rec.node.planes[c].lo_z = plane[6*c+4][7:0];
      rec.node.planes[c].hi_z = plane[6*c+5][7:0];
      rec.node.child[c]       = child[c];
    end
    rec.expected         = '0;
    rec.expected.slot    = SLOT_W'(rec.head.slot);
    rec.expected.level   = rec.head.level[0];
    rec.expected.num_hit = num_hit[2:0];
    for (int c = 0; c < CHILDREN; c++) begin
      rec.expected.child[c] = out_child[c];
      rec.expected.entry[c] = out_entry[c];
    end
    rec.mask64 = mask64[3:0];
    nodes.push_back(rec);
  endtask

  task automatic check_result(box_res_t actual);
    node_rec_t rec;
    logic      found;
    rec = nodes[u_bench.results];
    if (actual !== rec.expected) begin
      u_bench.errors++;
      if (u_bench.errors <= SHOW_ERRORS) begin
        $error("node %0d slot %0d level %0d: got %0d hits %h %h, expected %0d hits %h %h",
               u_bench.results, rec.head.slot, rec.head.level, actual.num_hit, actual.child,
               actual.entry, rec.expected.num_hit, rec.expected.child, rec.expected.entry);
      end
    end
    // Every child that the float64 slab test hits must be among the hits
    for (int c = 0; c < CHILDREN; c++) begin
      if (rec.mask64[c]) begin
        found = 1'b0;
        for (int place = 0; place < CHILDREN; place++) begin
          if (place < int'(actual.num_hit) && actual.child[place] == rec.node.child[c]) begin
            found = 1'b1;
          end
        end
        if (!found) begin
          f64_misses++;
          $error("node %0d: child %0d hit by the float64 slab test was culled", u_bench.results, c);
        end
      end
    end
    u_bench.note_result(rec.head.slot, int'(actual.num_hit));
  endtask

  // Drive the nodes, and check every output as it appears
  always @(posedge clk) begin
    if (!rst_n) begin
      node_in.valid <= 1'b0;
    end else begin
      u_bench.observe(node_in.valid);
      if (result.valid && u_bench.result_expected()) begin
        check_result(result.data);
      end
      u_bench.drive(node_in.credit, evt.perf_box_node);

      // Send the next node
      node_in.valid <= 1'b0;
      if (u_bench.sent < nodes.size() && u_bench.may_send(nodes[u_bench.sent].head)) begin
        node_rec_t rec;
        box_in_t   data;
        rec        = nodes[u_bench.sent];
        data.slot  = SLOT_W'(rec.head.slot);
        data.level = rec.head.level[0];
        data.node  = rec.node;
        node_in.valid <= 1'b1;
        node_in.data  <= data;
        u_bench.note_sent(rec.head);
      end
      u_bench.scramble();
    end
  end

  // Run

  initial begin
    string path;
    int    fd;
    f64_misses = 0;
    fd = u_bench.open_plusarg(path);
    while (u_bench.next_item(
        fd, "B"
    )) begin
      read_node(fd);
    end
    $fclose(fd);
    u_bench.loaded(nodes.size(), path);

    u_bench.run_items(40 * (nodes.size() + u_bench.writes.size()) + 2000);
    u_bench.report($sformatf(
                   "%0d nodes, %0d child hits, %0d cycles, %0d result mismatches, %0d setup mismatches, %0d float64 hits culled",
                   u_bench.results,
                   u_bench.hits_seen,
                   u_bench.cycle,
                   u_bench.errors,
                   u_bench.setup_errors,
                   f64_misses
                   ), f64_misses);
    $finish;
  end

endmodule
