// Step issue fairness testbench
module bhr_sched_issue_tb;
  import bhr_pkg::*;
  import bhr_sched_pkg::*;

  localparam int STARVE_CYCLES = 2000;
  localparam int RANDOM_CYCLES = 40000;
  localparam int BANK_OF[READY_QUEUES] = '{0, 1, 0, 1};
  localparam string NAME[READY_QUEUES] = '{"box0", "box1", "leaf0", "leaf1"};

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b0;
  logic        [READY_QUEUES-1:0]             filled;
  logic        [READY_QUEUES-1:0][SLOT_W-1:0] head;
  slot_state_t                              state  [NUM_SLOTS];
  logic        [READY_QUEUES-1:0]             pop;
  logic        [             1:0]             lookup_ready;

  bhr_vr_if #(.T(lookup_req_t)) lookup[2] ();

  always #5 clk = !clk;

  assign lookup[0].ready = lookup_ready[0];
  assign lookup[1].ready = lookup_ready[1];

  bhr_sched_issue u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .filled      (filled),
      .head        (head),
      .state       (state),
      .pop         (pop),
      .lookup_bank0(lookup[0]),
      .lookup_bank1(lookup[1])
  );

  // Queue contents: a length per queue, with the head slot fixed per queue
  int     length     [READY_QUEUES];
  int     ready_lost [READY_QUEUES];
  int     worst_lost [READY_QUEUES];
  int     errors = 0;
  int     issued = 0;
  longint cycle = 0;
  logic   starve_phase = 1'b0;
  logic   random_phase = 1'b0;
  int     push_percent = 0;

  always_comb begin
    for (int q = 0; q < READY_QUEUES; q++) begin
      filled[q] = length[q] != 0;
      head[q]   = SLOT_W'(16 * q + 1);
    end
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("sched_issue: ERROR cycle %0d: %s", cycle, text);
  endfunction

  // A queue is ready when it holds a slot and its bank's skid buffer has room. Each ready queue must
  // issue within ISSUE_PASS_MAX + 2 of its ready cycles, and no pop may go to a queue that is not ready.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int q = 0; q < READY_QUEUES; q++) begin
        logic ready;
        ready = filled[q] && u_dut.out_free[BANK_OF[q]];
        if (pop[q] && !ready) error($sformatf("%s popped while not ready", NAME[q]));
        if (pop[q]) begin
          ready_lost[q] <= 0;
        end else if (ready) begin
          ready_lost[q] <= ready_lost[q] + 1;
          if (ready_lost[q] + 1 > worst_lost[q]) worst_lost[q] <= ready_lost[q] + 1;
          if (ready_lost[q] + 1 >= ISSUE_PASS_MAX + 2) begin
            error($sformatf("%s ready for %0d cycles without a pop", NAME[q], ready_lost[q] + 1));
          end
        end else if (!filled[q]) begin
          ready_lost[q] <= 0;
        end
      end
      if ((pop[0] && pop[2]) || (pop[1] && pop[3])) error("two steps to one bank");
      if ((pop[0] && pop[1]) || (pop[2] && pop[3])) error("two box or two leaf steps in a cycle");
      check_pairing();
      issued <= issued + $countones(pop);
    end
  end

  // Check the pairing rule. A queue that has lost ISSUE_PASS_MAX times wins for its pairing unless the
  // other pairing holds one too, and without such a queue the pairing with more steps wins.
  int unequal_pairings = 0;
  int due_pairings = 0;

  function automatic void check_pairing();
    logic [READY_QUEUES-1:0] ready;
    logic [READY_QUEUES-1:0] due;
    int pair_steps;
    int other_steps;
    logic pair_due;
    logic other_due;

    for (int q = 0; q < READY_QUEUES; q++) begin
      ready[q] = filled[q] && u_dut.out_free[BANK_OF[q]];
      due[q]   = ready[q] && (ready_lost[q] >= ISSUE_PASS_MAX);
    end
    pair_steps  = int'(ready[0]) + int'(ready[3]);
    other_steps = int'(ready[1]) + int'(ready[2]);
    pair_due    = due[0] || due[3];
    other_due   = due[1] || due[2];

    if (pair_due && !other_due) begin
      due_pairings++;
      if (pop[1] || pop[2]) error("box0 or leaf1 lost the pairing after ISSUE_PASS_MAX passes");
    end else if (other_due && !pair_due) begin
      due_pairings++;
      if (pop[0] || pop[3]) error("box1 or leaf0 lost the pairing after ISSUE_PASS_MAX passes");
    end else if (!pair_due && !other_due && pair_steps != other_steps) begin
      unequal_pairings++;
      if ($countones(pop) != ((pair_steps > other_steps) ? pair_steps : other_steps)) begin
        error($sformatf("%0d steps issued where one pairing sends %0d and the other %0d",
                        $countones(pop), pair_steps, other_steps));
      end
    end
  endfunction

  // Each step becomes the request that the interface specification gives for it: a triangle step
  // names its triangle only on a quantized line, and only a motion record names a record line
  function automatic lookup_req_t expected_request(logic [SLOT_W-1:0] slot, slot_state_t slot_state);
    lookup_req_t request;
    request       = '0;
    request.slot  = slot;
    request.ctx   = slot_state.ctx;
    request.level = slot_state.step.level;
    request.line  = slot_state.step.line;
    case (slot_state.step.work)
      WORK_BOX: request.kind = STEP_BOX;
      WORK_TRI: request.kind = STEP_TRI;
      WORK_QTRI: begin
        request.kind           = STEP_TRI;
        request.tri_pick.quant = 1'b1;
        request.tri_pick.index = slot_state.step.index;
      end
      WORK_MOTION0: begin
        request.kind      = STEP_INST;
        request.inst_line = INST_LINE_MOTION0;
      end
      WORK_MOTION1: begin
        request.kind      = STEP_INST;
        request.inst_line = INST_LINE_MOTION1;
      end
      default: request.kind = STEP_INST;
    endcase
    return request;
  endfunction

  // A random step of a queue's kind on a line of the queue's bank
  function automatic slot_state_t random_state(int queue);
    slot_state_t slot_state;
    work_e       leaf_work[5] = '{WORK_TRI, WORK_QTRI, WORK_INST, WORK_MOTION0, WORK_MOTION1};
    slot_state            = '0;
    slot_state.busy       = 1'b1;
    slot_state.ctx        = CTX_W'($urandom());
    slot_state.step.level = 1'($urandom());
    slot_state.step.rest  = COUNT_W'($urandom());
    slot_state.step.line  = LINE_PTR_W'({$urandom(), $urandom()});
    slot_state.step.line[0] = 1'(BANK_OF[queue]);
    slot_state.step.work  = (queue < 2) ? WORK_BOX : leaf_work[$urandom_range(4)];
    if (slot_state.step.work == WORK_QTRI) slot_state.step.index = QTRI_INDEX_W'($urandom());
    return slot_state;
  endfunction

  // Check every lookup against the request of the step that was popped for its bank
  lookup_req_t expected_lookup[2][$];
  logic        [1:0] lookup_valid;
  lookup_req_t       lookup_data[2];
  int          lookups_checked = 0;
  int          picks_checked[4] = '{0, 0, 0, 0};

  assign lookup_valid   = {lookup[1].valid, lookup[0].valid};
  assign lookup_data[0] = lookup[0].data;
  assign lookup_data[1] = lookup[1].data;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_lookup[0].delete();
      expected_lookup[1].delete();
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (lookup_valid[b] && lookup_ready[b]) begin
          if (expected_lookup[b].size() == 0) begin
            error($sformatf("bank %0d lookup without a pop", b));
          end else begin
            lookup_req_t expected;
            expected = expected_lookup[b].pop_front();
            if (lookup_data[b] != expected) begin
              error($sformatf("bank %0d lookup %p, expected %p", b, lookup_data[b], expected));
            end
            lookups_checked++;
            if (expected.tri_pick.quant) picks_checked[expected.tri_pick.index]++;
          end
        end
      end
      for (int q = 0; q < READY_QUEUES; q++) begin
        if (pop[q]) expected_lookup[BANK_OF[q]].push_back(expected_request(head[q], state[head[q]]));
      end
    end
  end

  // Keep box 0, leaf 0 and leaf 1 filled in the starving phase, and fill the queues at random after it
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) state[s] <= '0;
    end else if (random_phase) begin
      for (int q = 0; q < READY_QUEUES; q++) state[16*q+1] <= random_state(q);
    end
    for (int q = 0; q < READY_QUEUES; q++) begin
      int next;
      next = length[q] - int'(pop[q]);
      if (random_phase && $urandom_range(99) < push_percent) next++;
      if (starve_phase && q != 1) next = 100;
      if (!rst_n) next = 0;
      length[q] <= next;
    end
    lookup_ready[0] <= !random_phase || ($urandom_range(99) < 70);
    lookup_ready[1] <= !random_phase || ($urandom_range(99) < 70);
  end

  initial begin
    for (int q = 0; q < READY_QUEUES; q++) begin
      ready_lost[q] = 0;
      worst_lost[q] = 0;
    end
    lookup_ready = 2'b11;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Box 0 and leaf 1 always filled, so their pairing sends two steps a cycle against one of leaf 0
    $display("sched_issue: box0, leaf0 and leaf1 filled for %0d cycles, both banks ready", STARVE_CYCLES);
    starve_phase = 1'b1;
    repeat (STARVE_CYCLES) @(posedge clk);
    starve_phase = 1'b0;
    $display("sched_issue: longest run of lost ready cycles box0 %0d, box1 %0d, leaf0 %0d, leaf1 %0d",
             worst_lost[0], worst_lost[1], worst_lost[2], worst_lost[3]);

    // Random occupancy and readiness
    $display("sched_issue: random queues and readiness for %0d cycles", RANDOM_CYCLES);
    random_phase = 1'b1;
    for (int round = 0; round < 4; round++) begin
      push_percent = 20 + 25 * round;
      repeat (RANDOM_CYCLES / 4) @(posedge clk);
      $display("sched_issue: cycle %0d, pushes at %0d%%, %0d steps issued, %0d errors", cycle,
               push_percent, issued, errors);
    end
    $display("sched_issue: longest run of lost ready cycles box0 %0d, box1 %0d, leaf0 %0d, leaf1 %0d (bound %0d)",
             worst_lost[0], worst_lost[1], worst_lost[2], worst_lost[3], ISSUE_PASS_MAX + 1);
    $display("sched_issue: %0d cycles with pairings of unequal steps, %0d with one pairing due",
             unequal_pairings, due_pairings);
    $display("sched_issue: %0d lookups checked, quantized steps at index 0 to 3: %0d %0d %0d %0d",
             lookups_checked, picks_checked[0], picks_checked[1], picks_checked[2],
             picks_checked[3]);
    if (issued == 0) error("no step issued");
    if (picks_checked[0] == 0 || picks_checked[1] == 0 || picks_checked[2] == 0 ||
        picks_checked[3] == 0) begin
      error("quantized steps were not issued at every index");
    end
    if (unequal_pairings == 0 || due_pairings == 0) error("the pairing checks saw no case");
    if (errors != 0) $error("sched_issue: %0d errors", errors);
    else $display("sched_issue: PASS");
    $finish;
  end

endmodule
