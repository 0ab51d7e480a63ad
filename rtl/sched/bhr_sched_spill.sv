// Stack spill writes
module bhr_sched_spill
  import bhr_pkg::*;
  import bhr_sched_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      spill_filled,
    input  logic        [ SLOT_W-1:0] spill_head,
    output logic                      spill_pop,
    input  slot_state_t               state       [NUM_SLOTS],
    input  addr_t                     spill_base,
    input  logic        [GROUP_W-1:0] spill_stride,

    // Parked spill groups
    output logic                           group_re,
    output logic [             SLOT_W-1:0] group_raddr,
    input  logic [GROUP_W+GROUP_ROW_W-1:0] group_rdata,

    // Slot bookkeeping
    output push_t              push,
    output logic               issue_valid,
    output logic  [SLOT_W-1:0] issue_slot,
    output logic               done_valid,
    output logic  [SLOT_W-1:0] done_slot,
    output logic               done_error,

    // Write channel and spill faults
           bhr_axi_wr_if.req axi,
    output logic             fault_pending,
    output fault_evt_t       fault,
    input  logic             fault_taken,
    output logic             perf_spill
);

  localparam int OUT_DEPTH = 2;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int FAULT_DEPTH = NUM_SPILL_IDS;
  localparam int FAULT_COUNT_W = $clog2(FAULT_DEPTH + 1);
  localparam int BEAT_W = $clog2(SPILL_BEATS);

  typedef struct packed {
    logic [SPILL_ID_W-1:0] id;
    addr_t                 addr;
    spill_group_t          data;
  } burst_t;

  // Write IDs, each held until its response

  logic  [NUM_SPILL_IDS-1:0]             id_busy;
  logic  [NUM_SPILL_IDS-1:0][SLOT_W-1:0] id_slot;
  addr_t [NUM_SPILL_IDS-1:0]             id_addr;
  logic                                  id_found;
  logic  [   SPILL_ID_W-1:0]             free_id;

  always_comb begin
    id_found = 1'b0;
    free_id  = '0;
    for (int i = NUM_SPILL_IDS - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_found = 1'b1;
        free_id  = SPILL_ID_W'(i);
      end
    end
  end

  // Take the oldest parked slot when an ID and a place in the output queue are free

  logic                   read_valid;
  logic [     SLOT_W-1:0] read_slot;
  logic [     AREA_W-1:0] read_area;
  logic [ SPILL_ID_W-1:0] read_id;
  logic [OUT_COUNT_W-1:0] out_free;

  assign spill_pop = spill_filled && id_found && (out_free > OUT_COUNT_W'(read_valid));
  assign group_re = spill_pop && rst_n;
  assign group_raddr = spill_head;
  assign issue_valid = spill_pop;
  assign issue_slot = spill_head;
  assign perf_spill = spill_pop;

  // The slot goes on to the step its box result chose, a cycle after it leaves the spill queue
  queue_e next_queue;

  always_ff @(posedge clk) begin
    if (spill_pop)
      next_queue <= queue_of(state[spill_head].step.work, state[spill_head].step.line[0]);
  end

  assign push = '{valid: read_valid, target: next_queue, slot: read_slot, fault: 1'b0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= spill_pop;
    end
  end

  // Register the slot's spill area with the pop, so that the group read leaves only two adds
  always_ff @(posedge clk) begin
    if (spill_pop) begin
      read_slot <= spill_head;
      read_area <= area_of(spill_stride, spill_head);
      read_id   <= free_id;
    end
  end

  // Form the burst from the parked group

  burst_t               burst;
  logic   [GROUP_W-1:0] read_group;

  assign read_group = group_rdata[GROUP_ROW_W+:GROUP_W];
  assign burst.id   = read_id;
  assign burst.addr = area_address(spill_base, read_area, read_group);
  assign burst.data = spill_group_t'(group_rdata[GROUP_ROW_W-1:0]);

  logic                     out_ready;
  logic                     out_valid;
  burst_t                   out_burst;
  logic                     out_pop;

  // Only the free count of the output queue is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [OUT_COUNT_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bhr_fifo #(
      .T    (burst_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid),
      .in_ready (out_ready),
      .in_data  (burst),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_burst),
      .count    (out_count),
      .free     (out_free)
  );

  // Send the address, then the two beats

  logic              aw_done;
  logic [BEAT_W-1:0] beat;
  logic              beat_taken;

  assign axi.aw_valid = out_valid && !aw_done;
  assign axi.aw_id    = AXI_ID_W'(AXI_WID_SPILL_BASE) + AXI_ID_W'(out_burst.id);
  assign axi.aw_addr  = out_burst.addr;
  assign axi.aw_len   = AXI_LEN_W'(SPILL_BEATS - 1);
  assign axi.w_valid  = out_valid && aw_done;
  assign axi.w_data   = out_burst.data[beat*(AXI_DATA_W/STACK_ENTRY_W)+:(AXI_DATA_W/STACK_ENTRY_W)];
  assign axi.w_strb   = '1;
  assign axi.w_last   = beat == BEAT_W'(SPILL_BEATS - 1);
  assign beat_taken   = axi.w_valid && axi.w_ready;
  assign out_pop      = beat_taken && axi.w_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_done <= 1'b0;
      beat    <= '0;
    end else begin
      if (axi.aw_valid && axi.aw_ready) begin
        aw_done <= 1'b1;
      end else if (out_pop) begin
        aw_done <= 1'b0;
      end
      if (beat_taken) begin
        beat <= axi.w_last ? '0 : beat + 1'b1;
      end
    end
  end

  // Register the response, and take it only for an ID in use, so that a response to a write issued
  // before a reset is dropped

  logic                       b_valid;
  logic      [SPILL_ID_W-1:0] b_index;
  axi_resp_e                  b_resp;
  logic                       b_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= axi.b_valid && axi.b_id < AXI_ID_W'(NUM_SPILL_IDS);
    end
  end

  always_ff @(posedge clk) begin
    b_index <= axi.b_id[SPILL_ID_W-1:0];
    b_resp  <= axi.b_resp;
  end

  // Free the ID on its response, and on an error mark the slot and record the fault
  assign b_error    = b_resp == AXI_SLVERR || b_resp == AXI_DECERR;
  assign done_valid = b_valid && id_busy[b_index];
  assign done_slot  = id_slot[b_index];
  assign done_error = b_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
    end else begin
      for (int i = 0; i < NUM_SPILL_IDS; i++) begin
        if (spill_pop && free_id == SPILL_ID_W'(i)) begin
          id_busy[i] <= 1'b1;
        end else if (done_valid && b_index == SPILL_ID_W'(i)) begin
          id_busy[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (spill_pop) id_slot[free_id] <= spill_head;
    if (read_valid) id_addr[read_id] <= burst.addr;
  end

  fault_evt_t                     spill_fault;
  logic                           fault_ready;

  // The queue holds one entry per write ID, so its occupancy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [FAULT_COUNT_W-1:0] fault_count;
  logic       [FAULT_COUNT_W-1:0] fault_free;
  /* verilator lint_on UNUSEDSIGNAL */

  assign spill_fault = '{
          ctx: state[done_slot].ctx,
          kind: FAULT_SPILL,
          resp: b_resp,
          addr: id_addr[b_index]
      };

  bhr_fifo #(
      .T    (fault_evt_t),
      .DEPTH(FAULT_DEPTH)
  ) u_faults (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid && b_error),
      .in_ready (fault_ready),
      .in_data  (spill_fault),
      .out_valid(fault_pending),
      .out_ready(fault_taken),
      .out_data (fault),
      .count    (fault_count),
      .free     (fault_free)
  );

endmodule
