// Box tester testbench
module bhr_box_tb;
  import bhr_pkg::*;
  import bhr_ray_tb_pkg::*;

  localparam int QUEUE_DEPTH = 16;
  localparam int RESET_CYCLES = 5;

  typedef struct {
    int         level;
    int         slot;
    int         wait_wr;
    int         wait_res;
    fp32_t      tc;
    box_node_t  node;
    box_res_t   expected;
    logic [3:0] mask64;
  } node_rec_t;

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Design under test and the two ray setups feeding its RAMs

  bhr_credit_if #(.T(box_in_t)) node_in ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) world_ray_wr ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) inst_ray_wr ();
  bhr_pipe_if #(.T(box_res_t)) result ();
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

  // Vectors

  write_rec_t writes[$];
  node_rec_t  nodes [$];

  task automatic load_vectors(string path);
    int    fd;
    string tag;
    fd = open_vectors(path);
    while (next_record(
        fd, tag
    )) begin
      if (tag == "W") begin
        writes.push_back(read_ray_write(fd));
      end else if (tag == "B") begin
        read_node(fd);
      end else begin
        $fatal(1, "unknown record %s in %s", tag, path);
      end
    end
    $fclose(fd);
  endtask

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
    code = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h",
        rec.level,
        rec.slot,
        rec.wait_wr,
        rec.wait_res,
        rec.tc,
        rec.node.org.x,
        rec.node.org.y,
        rec.node.org.z,
        exp_field[0],
        exp_field[1],
        exp_field[2]
    );
    if (code != 11) begin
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
    rec.expected.slot    = SLOT_W'(rec.slot);
    rec.expected.level   = rec.level[0];
    rec.expected.num_hit = num_hit[2:0];
    for (int c = 0; c < CHILDREN; c++) begin
      rec.expected.child[c] = out_child[c];
      rec.expected.entry[c] = out_entry[c];
    end
    rec.mask64 = mask64[3:0];
    nodes.push_back(rec);
  endtask

  // Stimulus and checking state

  int write_next;
  int node_next;
  int landed;
  int results;
  int credits;
  int inflight[NUM_SLOTS];
  int credit_due[$];
  int phase;
  int phase_left;
  int errors;
  int setup_errors;
  int f64_misses;
  int perf_nodes;
  int setups_seen;
  int hits_seen;
  int run;
  int longest_run;
  int busy_cycles;

  // Dependencies of the next ray write and the next request, as the vectors give them
  function automatic logic write_ready();
    return write_next < writes.size() && results >= writes[write_next].wait_res;
  endfunction

  function automatic logic request_ready();
    return node_next < nodes.size() && credits > 0 && landed >= nodes[node_next].wait_wr &&
        results >= nodes[node_next].wait_res;
  endfunction

  task automatic check_result(box_res_t actual);
    node_rec_t rec;
    logic      found;
    rec = nodes[results];
    if (actual !== rec.expected) begin
      errors++;
      if (errors <= SHOW_ERRORS) begin
        $error("node %0d slot %0d level %0d: got %0d hits %h %h, expected %0d hits %h %h", results,
               rec.slot, rec.level, actual.num_hit, actual.child, actual.entry,
               rec.expected.num_hit, rec.expected.child, rec.expected.entry);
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
          $error("node %0d: child %0d hit by the float64 slab test was culled", results, c);
        end
      end
    end
    hits_seen += int'(actual.num_hit);
    inflight[rec.slot]--;
    results++;
  endtask

  // Drive the ray setups, nodes and credits, and check every output as it appears
  always @(posedge clk) begin
    if (!rst_n) begin
      setup_valid[0] <= 1'b0;
      setup_valid[1] <= 1'b0;
      node_in.valid  <= 1'b0;
    end else begin
      cycle++;

      // Observe, counting the longest run of back-to-back inputs
      count_run(node_in.valid, run, busy_cycles, longest_run);
      if (world_ray_wr.valid) begin
        check_setup(world_ray_wr.data, writes, setups_seen, setup_errors);
        landed++;
      end
      if (inst_ray_wr.valid) begin
        check_setup(inst_ray_wr.data, writes, setups_seen, setup_errors);
        landed++;
      end
      if (result.valid) begin
        if (results >= node_next) begin
          $error("result with no node outstanding");
          errors++;
        end else begin
          check_result(result.data);
        end
      end
      if (evt.perf_box_node) begin
        perf_nodes++;
      end
      return_credits(node_in.credit, cycle, credit_due, credits);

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

      // Send the next node with a credit, once its ray is written
      node_in.valid <= 1'b0;
      if (request_ready() && gate(phase)) begin
        node_rec_t rec;
        box_in_t   data;
        rec        = nodes[node_next];
        data.slot  = SLOT_W'(rec.slot);
        data.level = rec.level[0];
        data.node  = rec.node;
        node_in.valid <= 1'b1;
        node_in.data <= data;
        closest_t[rec.slot] <= rec.tc;
        inflight[rec.slot]++;
        credits--;
        node_next++;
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
    node_next    = 0;
    landed       = 0;
    results      = 0;
    credits      = QUEUE_DEPTH;
    phase        = 0;
    phase_left   = 0;
    errors       = 0;
    setup_errors = 0;
    f64_misses   = 0;
    perf_nodes   = 0;
    setups_seen  = 0;
    hits_seen    = 0;
    run          = 0;
    longest_run  = 0;
    busy_cycles  = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      inflight[s]  = 0;
      closest_t[s] = $urandom();
    end
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors=FILE given");
    end
    load_vectors(path);
    $display("bhr_box_tb: %0d ray writes and %0d nodes from %s", writes.size(), nodes.size(), path);
    if (nodes.size() == 0) begin
      $fatal(1, "no nodes to test");
    end
    watchdog = 40 * (nodes.size() + writes.size()) + 2000;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    fork
      begin
        int reported;
        reported = 0;
        while (results < nodes.size()) begin
          @(posedge clk);
          if (results - reported >= 1000) begin
            reported = results;
            $display("bhr_box_tb: %0d of %0d nodes checked at cycle %0d", results, nodes.size(),
                     cycle);
          end
        end
      end
      begin
        repeat (watchdog) @(posedge clk);
        $error("watchdog: %0d of %0d nodes returned after %0d cycles", results, nodes.size(),
               watchdog);
        errors++;
      end
    join_any
    disable fork;

    repeat (50) @(posedge clk);
    if (perf_nodes != nodes.size()) begin
      $error("%0d node events for %0d nodes", perf_nodes, nodes.size());
      errors++;
    end
    check_drained(setups_seen, writes.size(), credits, QUEUE_DEPTH, errors);
    $display(
        "bhr_box_tb: %0d nodes, %0d child hits, %0d cycles, %0d result mismatches, %0d setup mismatches, %0d float64 hits culled",
        results, hits_seen, cycle, errors, setup_errors, f64_misses);
    if (errors == 0 && setup_errors == 0 && f64_misses == 0) begin
      $display("bhr_box_tb: PASS");
    end else begin
      $error("bhr_box_tb: FAIL");
    end
    $display("bhr_box_tb: input valid in %0d of %0d cycles, longest back-to-back run %0d",
             busy_cycles, cycle, longest_run);
    $finish;
  end

endmodule
