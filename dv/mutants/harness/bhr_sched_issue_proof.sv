// Step issue proof harness
module bhr_sched_issue_proof
  import bhr_pkg::*;
  import bhr_sched_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic        [READY_QUEUES-1:0]               filled,
    input  logic        [READY_QUEUES-1:0][  SLOT_W-1:0] head,
    input  slot_state_t [   NUM_SLOTS-1:0]               state_flat,
    output logic        [READY_QUEUES-1:0]               pop,
    output logic        [             1:0]               lookup_valid,
    input  logic        [             1:0]               lookup_ready,
    output lookup_req_t [             1:0]               lookup_data
);

  slot_state_t state[NUM_SLOTS];

  bhr_vr_if #(.T(lookup_req_t)) lookup[2] ();

  // Unpack the slot states
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_state
    assign state[slot] = state_flat[slot];
  end

  // Flatten the bank ports
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign lookup_valid[bank] = lookup[bank].valid;
    assign lookup_data[bank]  = lookup[bank].data;
    assign lookup[bank].ready = lookup_ready[bank];
  end

  bhr_sched_issue u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .filled      (filled),
      .head        (head),
      .state       (state),
      .pop         (pop),
      .lookup_bank0(lookup[0]),
      .lookup_bank1(lookup[1])
  );

endmodule
