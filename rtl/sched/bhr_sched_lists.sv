// Slot queues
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
    output logic  [NUM_QUEUES-1:0][QUEUE_COUNT_W-1:0] count,
    output logic                                      event_fault
);

  // A slot sits in at most one queue, so every queue holds at most one entry per slot
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [NUM_PUSH-1:0] push_valid;

    always_comb begin
      for (int p = 0; p < NUM_PUSH; p++) begin
        push_valid[p] = push[p].valid && push[p].target == queue_e'(q);
      end
    end

    // The event queue keeps the fault mark beside each slot, so that its head needs no slot state
    if (q == int'(QUEUE_EVENT)) begin : g_marked
      logic [NUM_PUSH-1:0][SLOT_W:0] push_entry;
      logic [    SLOT_W:0]           head_entry;

      always_comb begin
        for (int p = 0; p < NUM_PUSH; p++) push_entry[p] = {push[p].fault, push[p].slot};
      end

      bhr_sched_queue #(
          .PORTS    (NUM_PUSH),
          .PORT_MASK(queue_ports(queue_e'(q))),
          .BANKS    (queue_banks(queue_e'(q))),
          .WIDTH    (SLOT_W + 1)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(push_valid),
          .push_slot (push_entry),
          .pop       (pop[q]),
          .filled    (filled[q]),
          .head      (head_entry),
          .count     (count[q])
      );

      assign head[q]     = head_entry[SLOT_W-1:0];
      assign event_fault = head_entry[SLOT_W];
    end else begin : g_plain
      logic [NUM_PUSH-1:0][SLOT_W-1:0] push_slot;

      always_comb begin
        for (int p = 0; p < NUM_PUSH; p++) push_slot[p] = push[p].slot;
      end

      bhr_sched_queue #(
          .PORTS    (NUM_PUSH),
          .PORT_MASK(queue_ports(queue_e'(q))),
          .BANKS    (queue_banks(queue_e'(q)))
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(push_valid),
          .push_slot (push_slot),
          .pop       (pop[q]),
          .filled    (filled[q]),
          .head      (head[q]),
          .count     (count[q])
      );
    end
  end

endmodule
