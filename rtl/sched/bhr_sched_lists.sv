// Slot queues linked through one next-slot array
module bhr_sched_lists
  import bhr_pkg::*;
  import bhr_sched_pkg::*;
#(
    localparam int QUEUE_COUNT_W = $clog2(NUM_SLOTS + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  push_t [  NUM_PUSH-1:0]                    push,
    input  logic  [NUM_QUEUES-1:0]                    pop,
    output logic  [NUM_QUEUES-1:0]                    filled,
    output logic  [NUM_QUEUES-1:0][       SLOT_W-1:0] head,
    output logic  [NUM_QUEUES-1:0][QUEUE_COUNT_W-1:0] count
);

  // A slot sits in at most one queue, so one next pointer per slot serves them all
  logic [SLOT_W-1:0] next_slot[NUM_SLOTS];
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] tail;

  logic [NUM_QUEUES-1:0][SLOT_W-1:0] head_next;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] tail_next;
  logic [NUM_QUEUES-1:0][QUEUE_COUNT_W-1:0] count_next;
  logic [NUM_PUSH-1:0] link_valid;
  logic [NUM_PUSH-1:0][SLOT_W-1:0] link_from;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_filled
    assign filled[q] = count[q] != '0;
  end

  // Take pops, then append the pushes in port order
  always_comb begin
    logic [NUM_QUEUES-1:0] empty;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic taken;
      taken         = pop[q] && filled[q];
      empty[q]      = !filled[q] || (taken && count[q] == QUEUE_COUNT_W'(1));
      head_next[q]  = taken ? next_slot[head[q]] : head[q];
      tail_next[q]  = tail[q];
      count_next[q] = count[q] - QUEUE_COUNT_W'(taken);
    end
    link_valid = '0;
    link_from  = '0;
    for (int p = 0; p < NUM_PUSH; p++) begin
      if (push[p].valid) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (push[p].target == queue_e'(q)) begin
            if (empty[q]) begin
              head_next[q] = push[p].slot;
              empty[q]     = 1'b0;
            end else begin
              link_valid[p] = 1'b1;
              link_from[p]  = tail_next[q];
            end
            tail_next[q]  = push[p].slot;
            count_next[q] = count_next[q] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    head <= head_next;
    tail <= tail_next;
  end

  // Link each push behind its predecessor, which is a different slot for every link of a cycle
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PUSH; p++) begin
      if (link_valid[p]) begin
        next_slot[link_from[p]] <= push[p].slot;
      end
    end
  end

endmodule
