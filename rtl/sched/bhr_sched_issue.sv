// Step issue to the two cache banks
module bhr_sched_issue
  import bhr_pkg::*;
  import bhr_sched_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic         [READY_QUEUES-1:0]             filled,
    input  logic         [READY_QUEUES-1:0][SLOT_W-1:0] head,
    input  slot_state_t                                 state       [NUM_SLOTS],
    output logic         [READY_QUEUES-1:0]             pop,
           bhr_vr_if.src                                lookup_bank0,
           bhr_vr_if.src                                lookup_bank1
);

  localparam int BOX0 = int'(QUEUE_BOX0);
  localparam int BOX1 = int'(QUEUE_BOX1);
  localparam int LEAF0 = int'(QUEUE_LEAF0);
  localparam int LEAF1 = int'(QUEUE_LEAF1);

  // Skid buffer per bank, so that no step waits on the ready of its own cycle

  logic        [1:0] in_ready;
  logic        [1:0] out_free;
  logic        [1:0] issue;
  lookup_req_t [1:0] request;

  bhr_skid #(
      .T(lookup_req_t)
  ) u_bank0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue[0]),
      .in_ready (in_ready[0]),
      .in_data  (request[0]),
      .out_valid(lookup_bank0.valid),
      .out_ready(lookup_bank0.ready),
      .out_data (lookup_bank0.data)
  );

  bhr_skid #(
      .T(lookup_req_t)
  ) u_bank1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue[1]),
      .in_ready (in_ready[1]),
      .in_data  (request[1]),
      .out_valid(lookup_bank1.valid),
      .out_ready(lookup_bank1.ready),
      .out_data (lookup_bank1.data)
  );

  assign out_free = in_ready;

  // Pair a box step with a leaf step of the other bank. The pairing that sends more steps wins and a
  // tie alternates, except that a queue passed over ISSUE_PASS_MAX times while it could issue wins next.
  // Without that rule the pairing of two busy queues could hold off the other two for good.

  localparam int PASS_W = $clog2(ISSUE_PASS_MAX + 1);

  logic                               pair_box0;
  logic                               prefer_box0;
  logic [             1:0]            box_ready;
  logic [             1:0]            leaf_ready;
  logic [             1:0]            pair_score;
  logic [             1:0]            other_score;
  logic [READY_QUEUES-1:0]            ready;
  logic [READY_QUEUES-1:0][PASS_W-1:0] passes;
  logic [READY_QUEUES-1:0]            due;
  logic                               pair_due;
  logic                               other_due;

  assign box_ready[0]  = filled[BOX0] && out_free[0];
  assign box_ready[1]  = filled[BOX1] && out_free[1];
  assign leaf_ready[0] = filled[LEAF0] && out_free[0];
  assign leaf_ready[1] = filled[LEAF1] && out_free[1];
  assign pair_score    = 2'(box_ready[0]) + 2'(leaf_ready[1]);
  assign other_score   = 2'(box_ready[1]) + 2'(leaf_ready[0]);

  assign ready[BOX0]   = box_ready[0];
  assign ready[BOX1]   = box_ready[1];
  assign ready[LEAF0]  = leaf_ready[0];
  assign ready[LEAF1]  = leaf_ready[1];

  for (genvar q = 0; q < READY_QUEUES; q++) begin : g_due
    assign due[q] = ready[q] && passes[q] == PASS_W'(ISSUE_PASS_MAX);
  end

  assign pair_due  = due[BOX0] || due[LEAF1];
  assign other_due = due[BOX1] || due[LEAF0];

  always_comb begin
    if (pair_due != other_due) begin
      pair_box0 = pair_due;
    end else if (!pair_due && pair_score != other_score) begin
      pair_box0 = pair_score > other_score;
    end else begin
      pair_box0 = prefer_box0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_box0 <= 1'b1;
    end else if ((pair_due && other_due) ||
                 (!pair_due && !other_due && pair_score == other_score && pair_score != '0)) begin
      prefer_box0 <= !prefer_box0;
    end
  end

  // Count the cycles in which each queue could issue and lost, until it issues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passes <= '0;
    end else begin
      for (int q = 0; q < READY_QUEUES; q++) begin
        if (pop[q] || !filled[q]) begin
          passes[q] <= '0;
        end else if (ready[q] && !due[q]) begin
          passes[q] <= passes[q] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    pop = '0;
    pop[BOX0] = pair_box0 && box_ready[0];
    pop[LEAF1] = pair_box0 && leaf_ready[1];
    pop[BOX1] = !pair_box0 && box_ready[1];
    pop[LEAF0] = !pair_box0 && leaf_ready[0];
  end

  // Build the requests from the steps of the head slots

  logic [1:0][SLOT_W-1:0] slot;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      int   box_queue;
      int   leaf_queue;
      logic box_turn;
      box_queue = (b == 0) ? BOX0 : BOX1;
      leaf_queue = (b == 0) ? LEAF0 : LEAF1;
      box_turn = pop[box_queue];
      issue[b] = pop[box_queue] || pop[leaf_queue];
      slot[b] = box_turn ? head[box_queue] : head[leaf_queue];
      request[b] = '{
          slot: slot[b],
          ctx: state[slot[b]].ctx,
          level: state[slot[b]].step.level,
          kind: step_kind_of(state[slot[b]].step.work),
          inst_line: inst_line_of(state[slot[b]].step.work),
          tri_pick: tri_pick_of(state[slot[b]].step.work, state[slot[b]].step.index),
          line: state[slot[b]].step.line
      };
    end
  end

endmodule
