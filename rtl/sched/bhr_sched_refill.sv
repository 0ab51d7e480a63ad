// Stack refill reads
module bhr_sched_refill
  import bhr_pkg::*;
  import bhr_sched_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      refill_filled,
    input  logic        [ SLOT_W-1:0] refill_head,
    output logic                      refill_pop,
    input  slot_state_t               state        [NUM_SLOTS],
    input  addr_t                     spill_base,
    input  logic        [GROUP_W-1:0] spill_stride,

    // Read channel
    bhr_axi_rd_if.req axi,

    // Refilled group, written beside the stack
    output logic                      stack_we,
    output logic         [SLOT_W-1:0] stack_waddr,
    output spill_group_t              stack_wdata,
    output slot_write_t               slot_write,
    output push_t                     push,
    output logic                      perf_refill
);

  localparam int DONE_DEPTH = NUM_REFILL_IDS;
  localparam int DONE_COUNT_W = $clog2(DONE_DEPTH + 1);
  localparam int BEAT_W = $clog2(SPILL_BEATS);

  // Read IDs, each held until its group is in the stack

  logic      [NUM_REFILL_IDS-1:0]             id_busy;
  logic      [NUM_REFILL_IDS-1:0][SLOT_W-1:0] id_slot;
  logic      [NUM_REFILL_IDS-1:0][BEAT_W-1:0] id_beat;
  logic      [NUM_REFILL_IDS-1:0]             id_error;
  axi_resp_e [NUM_REFILL_IDS-1:0]             id_resp;
  logic                                       id_found;
  logic      [   REFILL_ID_W-1:0]             free_id;
  logic                                       id_release;
  logic      [   REFILL_ID_W-1:0]             release_id;

  always_comb begin
    id_found = 1'b0;
    free_id  = '0;
    for (int i = NUM_REFILL_IDS - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_found = 1'b1;
        free_id  = REFILL_ID_W'(i);
      end
    end
  end

  // Issue the read once every earlier spill of the slot has its response

  typedef struct packed {
    axi_id_t id;
    addr_t   addr;
  } read_t;

  logic                    ar_free;
  logic                    issue_valid;
  logic                    issue_free;
  logic  [REFILL_ID_W-1:0] issue_id;
  logic  [     SLOT_W-1:0] issue_slot;
  logic  [    GROUP_W-1:0] issue_group;
  logic                    area_valid;
  logic                    area_free;
  logic  [REFILL_ID_W-1:0] area_id;
  logic  [     AREA_W-1:0] area_offset;
  read_t                   read_request;
  read_t                   ar_out;

  assign area_free  = !area_valid || ar_free;
  assign issue_free = !issue_valid || area_free;
  assign refill_pop = refill_filled && state[refill_head].spills == '0 && id_found && issue_free;

  // Register the pop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else if (issue_free) begin
      issue_valid <= refill_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (refill_pop) begin
      issue_id    <= free_id;
      issue_slot  <= refill_head;
      issue_group <= state[refill_head].groups - 1'b1;
    end
  end

  // Register the group's offset in the spill area, then add the base. The multiply and both adds do
  // not fit one cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      area_valid <= 1'b0;
    end else if (area_free) begin
      area_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid && area_free) begin
      area_id     <= issue_id;
      area_offset <= area_of(spill_stride, issue_slot) + AREA_W'(issue_group);
    end
  end

  assign read_request = '{
          id: AXI_ID_W'(AXI_RID_REFILL_BASE) + AXI_ID_W'(area_id),
          addr: offset_address(spill_base, area_offset)
      };

  // Skid buffer, so that the read address channel's ready reaches no further than a register
  bhr_skid #(
      .T(read_t)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (area_valid),
      .in_ready (ar_free),
      .in_data  (read_request),
      .out_valid(axi.ar_valid),
      .out_ready(axi.ar_ready),
      .out_data (ar_out)
  );

  assign axi.ar_id   = ar_out.id;
  assign axi.ar_addr = ar_out.addr;
  assign axi.ar_len  = AXI_LEN_W'(SPILL_BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf_refill <= 1'b0;
    end else begin
      perf_refill <= refill_pop;
    end
  end

  // Land the beats, two entries each, in per-ID buffers

  logic                        r_valid;
  logic      [REFILL_ID_W-1:0] r_index;
  axi_data_t                   r_data;
  axi_resp_e                   r_resp;
  logic                        r_last;
  logic                        r_take;
  logic                        r_error;

  // Register the beat, and take it only for an ID in use, so that data of a read issued before a
  // reset is dropped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= axi.r_valid && axi.r_id >= AXI_ID_W'(AXI_RID_REFILL_BASE) &&
          axi.r_id < AXI_ID_W'(AXI_RID_REFILL_BASE + NUM_REFILL_IDS);
    end
  end

  always_ff @(posedge clk) begin
    r_index <= axi.r_id[REFILL_ID_W-1:0];
    r_data  <= axi.r_data;
    r_resp  <= axi.r_resp;
    r_last  <= axi.r_last;
  end

  assign r_take  = r_valid && id_busy[r_index] && rst_n;
  assign r_error = r_resp == AXI_SLVERR || r_resp == AXI_DECERR;

  logic [SPILL_BEATS-1:0]                 buffer_we;
  logic [SPILL_BEATS-1:0][AXI_DATA_W-1:0] buffer_rdata;
  logic                                   buffer_re;
  logic [REFILL_ID_W-1:0]                 buffer_raddr;

  for (genvar b = 0; b < SPILL_BEATS; b++) begin : g_buffer
    assign buffer_we[b] = r_take && id_beat[r_index] == BEAT_W'(b);

    bhr_ram_1r1w #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(NUM_REFILL_IDS)
    ) u_buffer (
        .clk  (clk),
        .re   (buffer_re),
        .raddr(buffer_raddr),
        .rdata(buffer_rdata[b]),
        .we   (buffer_we[b]),
        .waddr(r_index),
        .wdata(r_data)
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
    end else begin
      for (int i = 0; i < NUM_REFILL_IDS; i++) begin
        if (refill_pop && free_id == REFILL_ID_W'(i)) begin
          id_busy[i] <= 1'b1;
        end else if (id_release && release_id == REFILL_ID_W'(i)) begin
          id_busy[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_REFILL_IDS; i++) begin
      if (refill_pop && free_id == REFILL_ID_W'(i)) begin
        id_slot[i]  <= refill_head;
        id_beat[i]  <= '0;
        id_error[i] <= 1'b0;
        id_resp[i]  <= AXI_OKAY;
      end else if (r_take && r_index == REFILL_ID_W'(i)) begin
        id_beat[i] <= id_beat[i] + 1'b1;
        if (r_error && !id_error[i]) begin
          id_error[i] <= 1'b1;
          id_resp[i]  <= r_resp;
        end
      end
    end
  end

  // Queue complete reads in order of their last beats

  logic                    done_valid;
  logic [ REFILL_ID_W-1:0] done_id;
  logic                    done_ready;
  logic                    done_pop;

  // The queue holds one entry per read ID, so its occupancy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DONE_COUNT_W-1:0] done_count;
  logic [DONE_COUNT_W-1:0] done_free;
  /* verilator lint_on UNUSEDSIGNAL */

  bhr_fifo #(
      .T    (logic [REFILL_ID_W-1:0]),
      .DEPTH(DONE_DEPTH)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_take && r_last),
      .in_ready (done_ready),
      .in_data  (r_index),
      .out_valid(done_valid),
      .out_ready(done_pop),
      .out_data (done_id),
      .count    (done_count),
      .free     (done_free)
  );

  // Read the buffers of the oldest complete refill into the write register

  logic                        hold_valid;
  logic                        hold_error;
  axi_resp_e                   hold_resp;
  logic      [     SLOT_W-1:0] hold_slot;
  logic      [REFILL_ID_W-1:0] hold_id;
  logic                        hold_go;
  logic                        fetch_valid;

  assign hold_go      = hold_valid;
  assign done_pop     = done_valid && !fetch_valid;
  assign buffer_re    = done_pop && rst_n;
  assign buffer_raddr = done_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      hold_valid  <= 1'b0;
    end else begin
      fetch_valid <= done_pop;
      if (fetch_valid) begin
        hold_valid <= 1'b1;
      end else if (hold_go) begin
        hold_valid <= 1'b0;
      end
    end
  end

  logic         [REFILL_ID_W-1:0] fetch_id;
  logic         [     SLOT_W-1:0] fetch_slot;
  logic         [    GROUP_W-1:0] hold_groups;
  spill_group_t                   hold_group;

  always_ff @(posedge clk) begin
    if (done_pop) begin
      fetch_id   <= done_id;
      fetch_slot <= id_slot[done_id];
    end
  end

  // Register the slot's remaining group count here rather than read it through the slot select in
  // the write cycle, where the select and the write to every slot do not fit one cycle. The slot
  // has no other operation while its refill is outstanding, so the count does not change meanwhile.
  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      hold_id     <= fetch_id;
      hold_slot   <= fetch_slot;
      hold_groups <= state[fetch_slot].groups - 1'b1;
      hold_error  <= id_error[fetch_id];
      hold_resp   <= id_resp[fetch_id];
      hold_group  <= spill_group_t'(buffer_rdata);
    end
  end

  // Write the group as the bottom of the empty stack and hand the slot to the leaf lane

  assign id_release  = hold_go;
  assign release_id  = hold_id;
  assign stack_we    = hold_go && !hold_error;
  assign stack_waddr = hold_slot;

  assign stack_wdata = hold_group;

  always_comb begin
    slot_write            = '0;
    slot_write.valid      = hold_go;
    slot_write.slot       = hold_slot;
    slot_write.set_depth  = !hold_error;
    slot_write.depth      = DEPTH_W'(SPILL_GROUP);
    slot_write.set_groups = !hold_error;
    slot_write.groups     = hold_groups;
    slot_write.set_event  = 1'b1;
    slot_write.event_kind = hold_error ? EVENT_REFILL_ERROR : EVENT_REFILL_DONE;
    slot_write.event_arg  = hold_resp;
  end

  assign push = '{valid: hold_go, target: QUEUE_EVENT, slot: hold_slot, fault: hold_error};

endmodule
