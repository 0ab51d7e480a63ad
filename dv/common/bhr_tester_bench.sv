// Clock, ray setups, credits and verdict of the tester testbenches
module bhr_tester_bench
  import bhr_pkg::*;
  import bhr_ray_tb_pkg::*;
#(
    parameter string NAME         = "bench",
    parameter string ITEM         = "item",
    parameter int    QUEUE_DEPTH  = 16,
    parameter int    RESET_CYCLES = 5
) (
    output logic  clk,
    output logic  rst_n,
    output fp32_t closest_t   [NUM_SLOTS],
    bhr_pipe_if world_ray_wr,
    bhr_pipe_if inst_ray_wr
);

  logic       setup_valid           [        2];
  ray_in_t    setup_ray             [        2];
  write_rec_t writes                [        $];
  int         items = 0;
  int         cycle = 0;
  int         write_next = 0;
  int         sent = 0;
  int         landed = 0;
  int         results = 0;
  int         credits = QUEUE_DEPTH;
  int         inflight              [NUM_SLOTS];
  int         credit_due            [        $];
  int         phase = 0;
  int         phase_left = 0;
  int         errors = 0;
  int         setup_errors = 0;
  int         setups_seen = 0;
  int         perf_events = 0;
  int         hits_seen = 0;
  int         run = 0;
  int         longest_run = 0;
  int         busy_cycles = 0;

  // A testbench sets this to send every record as soon as its waits and a credit allow, and to take
  // every credit back at once
  logic       steady = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    setup_valid[0] = 1'b0;
    setup_valid[1] = 1'b0;
    foreach (inflight[slot]) inflight[slot] = 0;
    foreach (closest_t[slot]) closest_t[slot] = $urandom();
  end

  bhr_ray_setup_pair u_setups (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (setup_valid),
      .ray         (setup_ray),
      .world_ray_wr(world_ray_wr),
      .inst_ray_wr (inst_ray_wr)
  );

  // Open the vector file that +vectors= names
  function automatic int open_plusarg(output string path);
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors=FILE given");
    end
    return open_vectors(path);
  endfunction

  // Keep the ray writes up to the next record with the given tag, false at the end of the file
  function automatic logic next_item(int fd, string item_tag);
    string tag;
    if (next_any_item(fd, tag)) begin
      if (tag != item_tag) begin
        $fatal(1, "unknown record %s", tag);
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Keep the ray writes up to the next record of any other tag, false at the end of the file
  function automatic logic next_any_item(int fd, output string tag);
    while (next_record(
        fd, tag
    )) begin
      if (tag != "W") begin
        return 1'b1;
      end
      writes.push_back(read_ray_write(fd));
    end
    return 1'b0;
  endfunction

  function automatic void loaded(int count, string path);
    items = count;
    $display("%s: %0d ray writes and %0d %ss from %s", NAME, writes.size(), items, ITEM, path);
    if (items == 0) begin
      $fatal(1, "no %ss to test", ITEM);
    end
  endfunction

  // Observe the input and both ray setups, counting the longest run of back-to-back inputs
  function automatic void observe(logic in_valid);
    cycle++;
    count_run(in_valid, run, busy_cycles, longest_run);
    if (world_ray_wr.valid) begin
      check_setup(world_ray_wr.data, writes, setups_seen, setup_errors);
      landed++;
    end
    if (inst_ray_wr.valid) begin
      check_setup(inst_ray_wr.data, writes, setups_seen, setup_errors);
      landed++;
    end
  endfunction

  // Count an error for a result with nothing outstanding
  function automatic logic result_expected();
    if (results >= sent) begin
      $error("result with no %s outstanding", ITEM);
      errors++;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void note_result(int slot, int hits);
    hits_seen += hits;
    inflight[slot]--;
    results++;
  endfunction

  // Take back credits, change the pace now and then, and send the next ray setup once the rays
  // reading its slot are done
  function automatic void drive(logic credit, logic perf_event);
    if (perf_event) begin
      perf_events++;
    end
    if (steady && credit) begin
      credit_due.push_back(cycle);
    end
    return_credits(credit && !steady, cycle, credit_due, credits);
    change_pace(phase, phase_left);
    setup_valid[0] <= 1'b0;
    setup_valid[1] <= 1'b0;
    if (write_next < writes.size() && results >= writes[write_next].wait_res && gate(
            phase == 2 ? 1 : 0
        )) begin
      setup_valid[writes[write_next].level] <= 1'b1;
      setup_ray[writes[write_next].level]   <= writes[write_next].ray;
      write_next++;
    end
  endfunction

  // Send the next record with a credit, once the writes and results it waits for are in
  function automatic logic may_send(item_head_t head);
    return credits > 0 && waits_met(head) && gate(steady ? 0 : phase);
  endfunction

  function automatic logic waits_met(item_head_t head);
    return landed >= head.wait_wr && results >= head.wait_res;
  endfunction

  function automatic void note_sent(item_head_t head);
    closest_t[head.slot] <= head.tc;
    inflight[head.slot]++;
    credits--;
    sent++;
  endfunction

  // Scramble the closest distances of idle slots, which the tester must not read
  function automatic void scramble();
    for (int i = 0; i < 4; i++) begin
      int slot;
      slot = $urandom_range(0, NUM_SLOTS - 1);
      if (inflight[slot] == 0) begin
        closest_t[slot] <= $urandom();
      end
    end
  endfunction

  // Release the reset, wait for every result or the watchdog, then check that everything drained
  task automatic run_items(int watchdog);
    int reported;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    reported = 0;
    fork
      while (results < items) begin
        @(posedge clk);
        if (results - reported >= 1000) begin
          reported = results;
          $display("%s: %0d of %0d %ss checked at cycle %0d", NAME, results, items, ITEM, cycle);
        end
      end
      begin
        repeat (watchdog) @(posedge clk);
        $error("watchdog: %0d of %0d %ss returned after %0d cycles", results, items, ITEM,
               watchdog);
        errors++;
      end
    join_any
    disable fork;

    repeat (50) @(posedge clk);
    if (perf_events != items) begin
      $error("%0d %s events for %0d %ss", perf_events, ITEM, items, ITEM);
      errors++;
    end
    check_drained(setups_seen, writes.size(), credits, QUEUE_DEPTH, errors);
  endtask

  // Print the totals and the verdict, which also counts the testbench's own failures
  function automatic void report(string totals, int own_failures);
    $display("%s: %s", NAME, totals);
    if (errors == 0 && setup_errors == 0 && own_failures == 0) begin
      $display("%s: PASS", NAME);
    end else begin
      $error("%s: FAIL", NAME);
    end
    $display("%s: input valid in %0d of %0d cycles, longest back-to-back run %0d", NAME,
             busy_cycles, cycle, longest_run);
  endfunction

endmodule
