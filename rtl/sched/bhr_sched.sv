// Traversal scheduler
module bhr_sched
  import bhr_pkg::*;
  import bhr_sched_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          bhr_pkt_if.dst    pkt,
          bhr_vr_if.src     lookup     [        2],
          bhr_pipe_if.dst   box_res,
          bhr_pipe_if.dst   leaf_done,
          bhr_pipe_if.dst   inst_res,
          bhr_pipe_if.dst   fill_fault,
          bhr_pipe_if.src   slot_init,
          bhr_pipe_if.src   proc_req,
          bhr_pipe_if.src   finish,
          bhr_pipe_if.dst   slot_free,
          bhr_pipe_if.src   world_setup,
          bhr_pipe_if.src   world_ray,
    input fp32_t            closest_t  [NUM_SLOTS],
          bhr_axi_rd_if.req refill_rd,
          bhr_axi_wr_if.req spill_wr,
          bhr_cfg_if.unit   cfg,
          bhr_evt_if.sched  evt
);

  localparam int QUEUE_COUNT_W = $clog2(NUM_SLOTS + 1);
  localparam int GROUP_DATA_W = GROUP_W + GROUP_ROW_W;

  // Register the spill area settings, which feed address arithmetic

  addr_t               spill_base;
  logic  [GROUP_W-1:0] spill_stride;

  always_ff @(posedge clk) begin
    spill_base   <= cfg.global_cfg.spill_base;
    spill_stride <= cfg.global_cfg.spill_stride[15:GROUP_BYTES_W];
  end

  // Register the result inputs, and drop any that arrive before the slots are set up after reset

  logic                     accepting;
  logic                     done_valid;
  leaf_done_t               done_data;
  logic                     inst_valid;
  logic        [SLOT_W-1:0] inst_slot;
  inst_note_t               inst_note;
  logic                     fault_in_valid;
  fill_fault_t              fault_in;
  logic                     free_valid;
  logic        [SLOT_W-1:0] free_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid     <= 1'b0;
      inst_valid     <= 1'b0;
      fault_in_valid <= 1'b0;
      free_valid     <= 1'b0;
    end else begin
      done_valid     <= leaf_done.valid && accepting;
      inst_valid     <= inst_res.valid && accepting;
      fault_in_valid <= fill_fault.valid && accepting;
      free_valid     <= slot_free.valid && accepting;
    end
  end

  always_ff @(posedge clk) begin
    done_data <= leaf_done.data;
    inst_slot <= inst_res.data.slot;
    inst_note <= '{
        more: inst_res.data.more,
        enter: inst_res.data.enter,
        inst_id: inst_res.data.inst_id,
        blas_root: inst_res.data.blas_root
    };
    fault_in <= fill_fault.data;
    free_slot <= slot_free.data;
  end

  // Slot state

  slot_state_t              state             [NUM_SLOTS];

  logic                     admit_valid;
  logic        [SLOT_W-1:0] admit_slot;
  logic        [ CTX_W-1:0] admit_ctx;
  logic                     admit_skip_proc;
  step_t                    admit_step;
  slot_write_t              box_write;
  slot_write_t              leaf_write;
  slot_write_t              refill_write;
  slot_write_t              arrival_write     [        3];
  logic                     spill_issue_valid;
  logic        [SLOT_W-1:0] spill_issue_slot;
  logic                     spill_done_valid;
  logic        [SLOT_W-1:0] spill_done_slot;
  logic                     spill_done_error;

  // Arrivals only note the event for the leaf lane
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      arrival_write[a]           = '0;
      arrival_write[a].set_event = 1'b1;
    end
    arrival_write[0].valid      = done_valid;
    arrival_write[0].slot       = done_data.slot;
    arrival_write[0].event_kind = EVENT_LEAF_DONE;
    arrival_write[0].event_arg  = {1'b0, done_data.terminate};
    arrival_write[1].valid      = inst_valid;
    arrival_write[1].slot       = inst_slot;
    arrival_write[1].event_kind = EVENT_INST;
    arrival_write[2].valid      = fault_in_valid;
    arrival_write[2].slot       = fault_in.slot;
    arrival_write[2].event_kind = EVENT_FILL_FAULT;
    arrival_write[2].event_arg  = fault_in.resp;
  end

  function automatic slot_state_t apply_write(slot_state_t current, slot_write_t write,
                                              logic [SLOT_W-1:0] index);
    slot_state_t updated;
    logic        hit;
    updated = current;
    hit     = write.valid && write.slot == index;
    if (hit && write.set_step) updated.step = write.step;
    if (hit && write.set_depth) updated.depth = write.depth;
    if (hit && write.set_groups) updated.groups = write.groups;
    if (hit && write.set_cursor) updated.cursor = write.cursor;
    if (hit && write.set_event) begin
      updated.event_kind = write.event_kind;
      updated.event_arg  = write.event_arg;
    end
    return updated;
  endfunction

  // The writers of one cycle name different slots, because a slot has one operation at a time
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic        [SLOT_W-1:0] index;
    slot_state_t              updated;

    assign index = SLOT_W'(s);

    always_comb begin
      updated = state[s];
      updated = apply_write(updated, box_write, index);
      updated = apply_write(updated, leaf_write, index);
      updated = apply_write(updated, refill_write, index);
      for (int a = 0; a < 3; a++) begin
        updated = apply_write(updated, arrival_write[a], index);
      end
      if (admit_valid && admit_slot == index) begin
        updated.ctx         = admit_ctx;
        updated.skip_proc   = admit_skip_proc;
        updated.spill_error = 1'b0;
        updated.depth       = '0;
        updated.groups      = '0;
        updated.cursor      = 1'b0;
        updated.step        = admit_step;
      end
      if (spill_done_valid && spill_done_error && spill_done_slot == index) begin
        updated.spill_error = 1'b1;
      end
      updated.spills = state[s].spills +
          SPILLS_W'(spill_issue_valid && spill_issue_slot == index) -
          SPILLS_W'(spill_done_valid && spill_done_slot == index);
      if (admit_valid && admit_slot == index) begin
        updated.busy = 1'b1;
      end else if (free_valid && free_slot == index) begin
        updated.busy = 1'b0;
      end
    end

    // Reset only the control bits, because the rest is written at admission before it is read
    always_ff @(posedge clk) begin
      state[s] <= updated;
      if (!rst_n) begin
        state[s].busy   <= 1'b0;
        state[s].spills <= '0;
      end
    end
  end

  // A slot is free once its result is taken and its spill writes have their responses, and it is
  // handed to admission a cycle later from registers

  logic [1:0]             release_valid;
  logic [1:0][SLOT_W-1:0] release_slot;
  logic [1:0][ CTX_W-1:0] release_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid <= '0;
    end else begin
      release_valid[0] <= free_valid && state[free_slot].spills ==
          SPILLS_W'(spill_done_valid && spill_done_slot == free_slot);
      release_valid[1] <= spill_done_valid && !state[spill_done_slot].busy &&
          state[spill_done_slot].spills == SPILLS_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    release_slot[0] <= free_slot;
    release_ctx[0]  <= state[free_slot].ctx;
    release_slot[1] <= spill_done_slot;
    release_ctx[1]  <= state[spill_done_slot].ctx;
  end

  // Queues

  push_t [    NUM_PUSH-1:0]                    push;
  logic  [  NUM_QUEUES-1:0]                    pop;
  logic  [  NUM_QUEUES-1:0]                    filled;
  logic  [  NUM_QUEUES-1:0][       SLOT_W-1:0] head;
  logic  [  NUM_QUEUES-1:0][QUEUE_COUNT_W-1:0] queue_count;
  logic  [READY_QUEUES-1:0]                    issue_pop;
  logic                                        event_pop;
  logic                                        refill_pop;
  logic                                        spill_pop;
  logic                                        event_fault;

  assign push[PUSH_LEAF_DONE] = '{
          valid: done_valid,
          target: QUEUE_EVENT,
          slot: done_data.slot,
          fault: 1'b0
      };
  assign push[PUSH_INST] = '{
          valid: inst_valid,
          target: QUEUE_EVENT,
          slot: inst_slot,
          fault: 1'b0
      };
  assign push[PUSH_FILL_FAULT] = '{
          valid: fault_in_valid,
          target: QUEUE_EVENT,
          slot: fault_in.slot,
          fault: 1'b1
      };

  always_comb begin
    pop                         = '0;
    pop[QUEUE_LEAF1:QUEUE_BOX0] = issue_pop;
    pop[QUEUE_EVENT]            = event_pop;
    pop[QUEUE_REFILL]           = refill_pop;
    pop[QUEUE_SPILL]            = spill_pop;
  end

  bhr_sched_lists u_lists (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .pop        (pop),
      .filled     (filled),
      .head       (head),
      .count      (queue_count),
      .event_fault(event_fault)
  );

  // Admission

  bhr_sched_admit u_admit (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .pkt            (pkt),
      .world_ray_wr   (world_ray),
      .ray_wr         (world_setup),
      .slot_init      (slot_init),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .release_ctx    (release_ctx),
      .accepting      (accepting),
      .admit_valid    (admit_valid),
      .admit_slot     (admit_slot),
      .admit_ctx      (admit_ctx),
      .admit_skip_proc(admit_skip_proc),
      .admit_step     (admit_step),
      .push           (push[PUSH_ADMIT])
  );

  // Issue

  bhr_sched_issue u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .filled      (filled[QUEUE_LEAF1:QUEUE_BOX0]),
      .head        (head[QUEUE_LEAF1:QUEUE_BOX0]),
      .state       (state),
      .pop         (issue_pop),
      .lookup_bank0(lookup[0]),
      .lookup_bank1(lookup[1])
  );

  // Stack, two copies so that each lane has a read port of its own

  logic                    box_stack_re;
  logic       [SLOT_W-1:0] box_stack_raddr;
  stack_row_t              box_stack_rdata;
  logic                    leaf_stack_re;
  logic       [SLOT_W-1:0] leaf_stack_raddr;
  stack_row_t              leaf_stack_rdata;
  logic                    box_stack_we;
  logic       [SLOT_W-1:0] box_stack_waddr;
  stack_row_t              box_stack_wdata;
  logic                    refill_stack_we;
  logic       [SLOT_W-1:0] refill_stack_waddr;
  spill_group_t            refill_stack_wdata;
  logic                    stack_we;
  stack_row_t              box_stack_raw;
  stack_row_t              leaf_stack_raw;

  // Gate the RAM enables with the reset, because the enables must be known from the first edge
  assign stack_we = box_stack_we && rst_n;

  bhr_ram_1r1w #(
      .WIDTH(STACK_ROW_W),
      .DEPTH(NUM_SLOTS)
  ) u_stack_box (
      .clk  (clk),
      .re   (box_stack_re),
      .raddr(box_stack_raddr),
      .rdata(box_stack_raw),
      .we   (stack_we),
      .waddr(box_stack_waddr),
      .wdata(box_stack_wdata)
  );

  bhr_ram_1r1w #(
      .WIDTH(STACK_ROW_W),
      .DEPTH(NUM_SLOTS)
  ) u_stack_leaf (
      .clk  (clk),
      .re   (leaf_stack_re),
      .raddr(leaf_stack_raddr),
      .rdata(leaf_stack_raw),
      .we   (stack_we),
      .waddr(box_stack_waddr),
      .wdata(box_stack_wdata)
  );

  // Refilled groups go to RAMs of their own, so that a refill never waits for the box lane's
  // stack writes. A slot's bottom four entries come from them until the box lane rewrites its row.

  logic                          refill_group_we;
  spill_group_t                  box_group_raw;
  spill_group_t                  leaf_group_raw;
  logic         [ NUM_SLOTS-1:0] refilled;
  logic         [    SLOT_W-1:0] box_read_slot;
  logic         [    SLOT_W-1:0] leaf_read_slot;

  assign refill_group_we = refill_stack_we && rst_n;

  bhr_ram_1r1w #(
      .WIDTH(GROUP_ROW_W),
      .DEPTH(NUM_SLOTS)
  ) u_refill_box (
      .clk  (clk),
      .re   (box_stack_re),
      .raddr(box_stack_raddr),
      .rdata(box_group_raw),
      .we   (refill_group_we),
      .waddr(refill_stack_waddr),
      .wdata(refill_stack_wdata)
  );

  bhr_ram_1r1w #(
      .WIDTH(GROUP_ROW_W),
      .DEPTH(NUM_SLOTS)
  ) u_refill_leaf (
      .clk  (clk),
      .re   (leaf_stack_re),
      .raddr(leaf_stack_raddr),
      .rdata(leaf_group_raw),
      .we   (refill_group_we),
      .waddr(refill_stack_waddr),
      .wdata(refill_stack_wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refilled <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (refill_stack_we && refill_stack_waddr == SLOT_W'(s)) begin
          refilled[s] <= 1'b1;
        end else if ((box_stack_we && box_stack_waddr == SLOT_W'(s)) ||
                     (admit_valid && admit_slot == SLOT_W'(s))) begin
          refilled[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (box_stack_re) box_read_slot <= box_stack_raddr;
    if (leaf_stack_re) leaf_read_slot <= leaf_stack_raddr;
  end

  // Merge the refilled group into the row read for each lane
  always_comb begin
    box_stack_rdata  = box_stack_raw;
    leaf_stack_rdata = leaf_stack_raw;
    if (refilled[box_read_slot]) box_stack_rdata[SPILL_GROUP-1:0] = box_group_raw;
    if (refilled[leaf_read_slot]) leaf_stack_rdata[SPILL_GROUP-1:0] = leaf_group_raw;
  end

  // Instance cursors, written by the leaf lane and pushed by the box lane

  logic                          cursor_re;
  logic    [         SLOT_W-1:0] cursor_raddr;
  logic    [$bits(cursor_t)-1:0] cursor_rdata;
  logic                          cursor_we;
  logic                          leaf_cursor_we;
  logic    [         SLOT_W-1:0] cursor_waddr;
  cursor_t                       cursor_wdata;

  assign cursor_we = leaf_cursor_we && rst_n;

  bhr_ram_1r1w #(
      .WIDTH($bits(cursor_t)),
      .DEPTH(NUM_SLOTS)
  ) u_cursor (
      .clk  (clk),
      .re   (cursor_re),
      .raddr(cursor_raddr),
      .rdata(cursor_rdata),
      .we   (cursor_we),
      .waddr(cursor_waddr),
      .wdata(cursor_wdata)
  );

  // Instance results, kept until the leaf lane takes them

  logic                          note_re;
  logic [            SLOT_W-1:0] note_raddr;
  logic [$bits(inst_note_t)-1:0] note_rdata;
  logic                          note_we;

  assign note_we = inst_valid && rst_n;

  bhr_ram_1r1w #(
      .WIDTH($bits(inst_note_t)),
      .DEPTH(NUM_SLOTS)
  ) u_note (
      .clk  (clk),
      .re   (note_re),
      .raddr(note_raddr),
      .rdata(note_rdata),
      .we   (note_we),
      .waddr(inst_slot),
      .wdata(inst_note)
  );

  // Spill groups parked until a write ID is free

  logic                    group_re;
  logic [      SLOT_W-1:0] group_raddr;
  logic [GROUP_DATA_W-1:0] group_rdata;
  logic                    group_we;
  logic                    box_group_we;
  logic [      SLOT_W-1:0] group_waddr;
  logic [GROUP_DATA_W-1:0] group_wdata;

  assign group_we = box_group_we && rst_n;

  bhr_ram_1r1w #(
      .WIDTH(GROUP_DATA_W),
      .DEPTH(NUM_SLOTS)
  ) u_group (
      .clk  (clk),
      .re   (group_re),
      .raddr(group_raddr),
      .rdata(group_rdata),
      .we   (group_we),
      .waddr(group_waddr),
      .wdata(group_wdata)
  );

  // Box lane

  bhr_sched_box u_box (
      .clk         (clk),
      .rst_n       (rst_n),
      .box_res     (box_res),
      .accepting   (accepting),
      .state       (state),
      .closest_t   (closest_t),
      .ctx_abort   (cfg.abort),
      .capacity    (spill_stride),
      .stack_re    (box_stack_re),
      .stack_raddr (box_stack_raddr),
      .stack_rdata (box_stack_rdata),
      .cursor_re   (cursor_re),
      .cursor_raddr(cursor_raddr),
      .cursor_rdata(cursor_t'(cursor_rdata)),
      .stack_we    (box_stack_we),
      .stack_waddr (box_stack_waddr),
      .stack_wdata (box_stack_wdata),
      .spill_we    (box_group_we),
      .spill_waddr (group_waddr),
      .spill_wdata (group_wdata),
      .slot_write  (box_write),
      .push        (push[PUSH_BOX])
  );

  // Leaf lane

  logic       leaf_fault_valid;
  fault_evt_t leaf_fault;
  logic       spill_fault_pending;
  fault_evt_t spill_fault;

  bhr_sched_leaf u_leaf (
      .clk                (clk),
      .rst_n              (rst_n),
      .event_filled       (filled[QUEUE_EVENT]),
      .event_head         (head[QUEUE_EVENT]),
      .event_fault        (event_fault),
      .event_pop          (event_pop),
      .spill_fault_pending(spill_fault_pending),
      .state              (state),
      .closest_t          (closest_t),
      .ctx_abort          (cfg.abort),
      .spill_base         (spill_base),
      .spill_stride       (spill_stride),
      .stack_re           (leaf_stack_re),
      .stack_raddr        (leaf_stack_raddr),
      .stack_rdata        (leaf_stack_rdata),
      .note_re            (note_re),
      .note_raddr         (note_raddr),
      .note_rdata         (inst_note_t'(note_rdata)),
      .cursor_we          (leaf_cursor_we),
      .cursor_waddr       (cursor_waddr),
      .cursor_wdata       (cursor_wdata),
      .slot_write         (leaf_write),
      .push               (push[PUSH_LEAF]),
      .finish             (finish),
      .proc_req           (proc_req),
      .fault_valid        (leaf_fault_valid),
      .fault              (leaf_fault)
  );

  // Spills

  logic spill_fault_taken;

  bhr_sched_spill u_spill (
      .clk          (clk),
      .rst_n        (rst_n),
      .spill_filled (filled[QUEUE_SPILL]),
      .spill_head   (head[QUEUE_SPILL]),
      .spill_pop    (spill_pop),
      .state        (state),
      .spill_base   (spill_base),
      .spill_stride (spill_stride),
      .group_re     (group_re),
      .group_raddr  (group_raddr),
      .group_rdata  (group_rdata),
      .push         (push[PUSH_SPILL]),
      .issue_valid  (spill_issue_valid),
      .issue_slot   (spill_issue_slot),
      .done_valid   (spill_done_valid),
      .done_slot    (spill_done_slot),
      .done_error   (spill_done_error),
      .axi          (spill_wr),
      .fault_pending(spill_fault_pending),
      .fault        (spill_fault),
      .fault_taken  (spill_fault_taken),
      .perf_spill   (evt.perf_spill)
  );

  // Refills

  bhr_sched_refill u_refill (
      .clk          (clk),
      .rst_n        (rst_n),
      .refill_filled(filled[QUEUE_REFILL]),
      .refill_head  (head[QUEUE_REFILL]),
      .refill_pop   (refill_pop),
      .state        (state),
      .spill_base   (spill_base),
      .spill_stride (spill_stride),
      .axi          (refill_rd),
      .stack_we     (refill_stack_we),
      .stack_waddr  (refill_stack_waddr),
      .stack_wdata  (refill_stack_wdata),
      .slot_write   (refill_write),
      .push         (push[PUSH_REFILL]),
      .perf_refill  (evt.perf_refill)
  );

  // Send the fault records of the leaf lane first, and spill faults in the cycles it leaves free

  assign spill_fault_taken    = spill_fault_pending && !leaf_fault_valid;
  assign evt.trav_fault_valid = leaf_fault_valid || spill_fault_pending;
  assign evt.trav_fault       = leaf_fault_valid ? leaf_fault : spill_fault;

endmodule
