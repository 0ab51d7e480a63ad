// Candidates, verdicts and aborts
module bhr_hit_cand
  import bhr_pkg::*;
  import bhr_hit_pkg::*;
#(
    parameter int TRI_LATENCY = TRI_LAT
) (
    input logic clk,
    input logic rst_n,

    // Slot admission
    input logic       init_valid,
    input slot_init_t init_data,

    // Non-opaque triangle hits, stored at once and queued by the update path
    input  logic                  tri_valid,
    input  tri_res_t              tri_data,
    input  logic                  queue_valid,
    input  logic     [SLOT_W-1:0] queue_slot,
    output logic                  tri_hold,

    // Procedural leaves
    input logic      proc_valid,
    input proc_req_t proc_data,

    // Ports open after initialization, aborts per context
    input logic               open,
    input logic [NUM_CTX-1:0] ctx_abort,

    // Candidate port
    output logic  cand_valid,
    input  logic  cand_ready,
    output cand_t cand_data,

    // Verdict port
    input  logic     verdict_valid,
    output logic     verdict_ready,
    input  verdict_t verdict_data,

    // Verdicts to the update path, with the candidate one cycle later
    output logic                       update_valid,
    output logic          [SLOT_W-1:0] update_slot,
    output verdict_kind_e              update_kind,
    output fp32_t                      update_t,
    output logic                       update_proc,
    output hit_entry_t                 cand_tri,
    output proc_entry_t                cand_proc,
    output fp32_t                      cand_tmin,

    // Rays ended by an abort
    output logic              abort_valid,
    output logic [SLOT_W-1:0] abort_slot,

    // Traversal results taken on the hit port
    input logic              taken_valid,
    input logic [SLOT_W-1:0] taken_slot,

    output logic [NUM_SLOTS-1:0] aborted,

    // Slots released, and a release waiting for its turn
    output logic              free_valid,
    output logic [SLOT_W-1:0] free_slot,
    output logic              release_wait
);

  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Per-slot state
  cand_state_e                     state_q           [NUM_SLOTS];
  logic          [  NUM_SLOTS-1:0] proc_q;
  logic          [  NUM_SLOTS-1:0] aborted_q;
  logic          [  NUM_SLOTS-1:0] taken_q;
  logic          [      CTX_W-1:0] ctx_q             [NUM_SLOTS];
  logic          [    NUM_CTX-1:0] abort_q;
  logic          [  NUM_SLOTS-1:0] queued;
  logic          [  NUM_SLOTS-1:0] waiting;
  logic          [  NUM_SLOTS-1:0] sent;
  logic          [  NUM_SLOTS-1:0] under_abort;

  // Verdict register
  logic                            verdict_q_valid;
  logic          [     SLOT_W-1:0] verdict_q_slot;
  verdict_kind_e                   verdict_q_kind;
  fp32_t                           verdict_q_t;
  logic                            verdict_q_matched;
  logic                            verdict_q_fresh;
  logic                            verdict_q_repeat;
  logic          [  NUM_SLOTS-1:0] outstanding_q;
  logic                            verdict_matched;
  logic                            verdict_take;
  logic                            verdict_advance;
  logic                            verdict_claim;
  logic                            verdict_resolve;
  logic                            verdict_blocked;
  logic                            tri_hold_q;
  logic                            tri_held_q;

  // Presentation
  logic          [  NUM_SLOTS-1:0] present_request;
  logic                            present_valid;
  logic          [     SLOT_W-1:0] present_slot;
  logic                            present_q_valid;
  logic          [     SLOT_W-1:0] present_q_slot;
  logic                            present_kept;
  logic                            present_read;
  logic                            present_done;
  logic                            present_load;
  logic                            read_q_valid;
  logic          [     SLOT_W-1:0] read_q_slot;
  logic                            read_q_proc;
  logic          [      CTX_W-1:0] read_q_ctx;
  cand_t                           read_cand;
  logic                            out_valid;
  logic          [OUT_COUNT_W-1:0] out_free;
  logic                            presented;
  logic          [OUT_COUNT_W-1:0] out_count;
  logic                            out_ready;
  logic                            unused_out;

  // Aborts
  logic          [  NUM_SLOTS-1:0] abort_request;
  logic                            abort_pick_valid;
  logic          [     SLOT_W-1:0] abort_pick_slot;
  logic                            abort_q_valid;
  logic          [     SLOT_W-1:0] abort_q_slot;
  logic                            abort_ok;
  logic                            abort_done;
  logic                            abort_load;

  // Slot release
  logic                            taken_owed;
  logic                            free_now;
  logic                            hold_valid;
  logic          [     SLOT_W-1:0] hold_slot;

  // Candidate RAMs
  logic                            ram_re;
  logic          [     SLOT_W-1:0] ram_raddr;
  cand_info_t                      info_rdata;

  // Register the abort levels, so that every decision of a cycle sees the same value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_q <= '0;
    end else begin
      abort_q <= ctx_abort;
    end
  end

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      queued[slot] = (state_q[slot] == CAND_QUEUED);
      waiting[slot] = (state_q[slot] != CAND_IDLE);
      sent[slot] = (state_q[slot] == CAND_SENT) || (state_q[slot] == CAND_OUTSTANDING);
      under_abort[slot] = abort_q[ctx_q[slot]];
    end
  end

  assign aborted = aborted_q;

  // Take a verdict and note whether its slot had a candidate outstanding at that time. Only a
  // matched verdict needs the update stages, so any other verdict leaves at once. The port's ready
  // takes a verdict still being looked up as matched, so that it comes from registers, and a verdict
  // that leaves in that cycle only keeps the register closed for one cycle.
  logic verdict_room;

  assign verdict_advance = verdict_q_valid && (!verdict_matched || (!tri_valid && !hold_valid));
  assign verdict_room = !verdict_q_valid ||
      (!verdict_q_fresh && !verdict_q_matched) || (!tri_valid && !hold_valid);
  assign verdict_ready = open && verdict_room;
  assign verdict_take = verdict_valid && verdict_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_q_valid <= 1'b0;
      verdict_q_fresh <= 1'b0;
    end else begin
      if (verdict_take) begin
        verdict_q_valid <= 1'b1;
      end else if (verdict_advance) begin
        verdict_q_valid <= 1'b0;
      end
      verdict_q_fresh <= verdict_take;
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_take) begin
      verdict_q_slot   <= verdict_data.slot;
      verdict_q_kind   <= verdict_data.kind;
      verdict_q_t      <= verdict_data.t;
      verdict_q_repeat <= verdict_q_valid && verdict_matched && (verdict_q_slot == verdict_data.slot);
    end
    if (verdict_q_fresh) begin
      verdict_q_matched <= verdict_matched;
    end
  end

  // Look the slot up in the cycle after the take, in a copy of the outstanding bits of the take's
  // cycle. The slot arrives late from the port, and a select over every slot behind it does not fit
  // the port's share of the cycle.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      outstanding_q[slot] <= state_q[slot] == CAND_OUTSTANDING;
    end
  end

  assign verdict_matched = verdict_q_fresh ? outstanding_q[verdict_q_slot] && !verdict_q_repeat :
      verdict_q_matched;

  // Hold the triangle tester's pop for one cycle when a matched verdict waits behind a triangle
  // result. The missed pop reaches the update stages as a free cycle exactly the tester's latency
  // plus the input register later, and the verdict enters then. A free cycle that passes while a
  // slot release still blocks the verdict allows one more hold.
  assign verdict_blocked = verdict_q_valid && verdict_matched && tri_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tri_hold_q <= 1'b0;
      tri_held_q <= 1'b0;
    end else begin
      tri_hold_q <= verdict_blocked && !tri_held_q;
      if (verdict_take || !tri_valid) begin
        tri_held_q <= 1'b0;
      end else if (verdict_blocked) begin
        tri_held_q <= 1'b1;
      end
    end
  end

  assign tri_hold = tri_hold_q;

  // Act on the verdict, or settle the one owed to an aborted ray, or drop it
  assign verdict_claim = verdict_advance && verdict_matched;
  assign verdict_resolve = verdict_claim && aborted_q[verdict_q_slot];
  assign update_valid = verdict_claim && !aborted_q[verdict_q_slot];
  assign update_slot = verdict_q_slot;
  assign update_kind = verdict_q_kind;
  assign update_t = verdict_q_t;
  assign update_proc = proc_q[verdict_q_slot];

  // Pick the next candidate to present, skipping contexts under abort
  assign present_request = queued & ~under_abort;

  bhr_hit_pick #(
      .N(NUM_SLOTS)
  ) u_present_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(present_request),
      .advance(present_load),
      .valid  (present_valid),
      .index  (present_slot)
  );

  // Read the candidate once the RAMs and the output buffer have room for it. A picked candidate of a
  // context under abort waits here until the abort drops it.
  assign present_kept = (state_q[present_q_slot] == CAND_PICKED);
  assign present_read = present_q_valid && present_kept && !under_abort[present_q_slot] &&
      !verdict_advance && (out_free > OUT_COUNT_W'(read_q_valid));
  assign present_done = present_read || (present_q_valid && !present_kept);
  assign present_load = (!present_q_valid || present_done) && present_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present_q_valid <= 1'b0;
      read_q_valid    <= 1'b0;
    end else begin
      if (present_load) begin
        present_q_valid <= 1'b1;
      end else if (present_done) begin
        present_q_valid <= 1'b0;
      end
      read_q_valid <= present_read;
    end
  end

  always_ff @(posedge clk) begin
    if (present_load) begin
      present_q_slot <= present_slot;
    end
    if (present_read) begin
      read_q_slot <= present_q_slot;
      read_q_proc <= proc_q[present_q_slot];
      read_q_ctx  <= ctx_q[present_q_slot];
    end
  end

  // Candidate RAMs, read by verdicts first and idle in reset
  assign ram_re = rst_n && (verdict_advance || present_read);
  assign ram_raddr = verdict_advance ? verdict_q_slot : present_q_slot;

  bhr_ram_1r1w #(
      .WIDTH($bits(hit_entry_t)),
      .DEPTH(NUM_SLOTS)
  ) u_tri_ram (
      .clk(clk),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata(cand_tri),
      .we(rst_n && tri_valid && tri_data.hit && !tri_data.opaque),
      .waddr(tri_data.slot),
      .wdata({
        tri_data.front_face, tri_data.inst_id, tri_data.prim_id, tri_data.v, tri_data.u, tri_data.t
      })
  );

  bhr_ram_1r1w #(
      .WIDTH($bits(proc_entry_t)),
      .DEPTH(NUM_SLOTS)
  ) u_proc_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(cand_proc),
      .we   (rst_n && proc_valid),
      .waddr(proc_data.slot),
      .wdata({proc_data.inst_id, proc_data.prim_id})
  );

  bhr_ram_1r1w #(
      .WIDTH($bits(cand_info_t)),
      .DEPTH(NUM_SLOTS)
  ) u_info_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(info_rdata),
      .we   (rst_n && init_valid),
      .waddr(init_data.slot),
      .wdata({init_data.tag, init_data.tmin})
  );

  assign cand_tmin = info_rdata.tmin;

  // Format the candidate
  always_comb begin
    read_cand = '0;
    read_cand.slot = read_q_slot;
    read_cand.ctx = read_q_ctx;
    read_cand.tag = info_rdata.tag;
    if (read_q_proc) begin
      read_cand.kind = CAND_PROCEDURAL;
      read_cand.inst_id = cand_proc.inst_id;
      read_cand.prim_id = cand_proc.prim_id;
    end else begin
      read_cand.kind = CAND_TRIANGLE;
      read_cand.front_face = cand_tri.front_face;
      read_cand.inst_id = cand_tri.inst_id;
      read_cand.prim_id = cand_tri.prim_id;
      read_cand.v = cand_tri.v;
      read_cand.u = cand_tri.u;
      read_cand.t = cand_tri.t;
    end
  end

  bhr_hit_out_queue #(
      .T    (cand_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_q_valid),
      .in_ready (out_ready),
      .in_data  (read_cand),
      .out_valid(out_valid),
      .out_ready(cand_ready),
      .out_data (cand_data),
      .count    (out_count),
      .free     (out_free)
  );

  // The reservation above keeps room for every read, so the buffer is never full on a push
  assign unused_out = ^{out_ready, out_count, init_data.epoch, init_data.flags, init_data.tmax, verdict_data.rsvd};
  assign cand_valid = rst_n && out_valid;
  assign presented = cand_valid && cand_ready;

  // Pick a waiting ray of a context under abort
  assign abort_request = waiting & ~aborted_q & under_abort;

  bhr_hit_pick #(
      .N(NUM_SLOTS)
  ) u_abort_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(abort_request),
      .advance(abort_load),
      .valid  (abort_pick_valid),
      .index  (abort_pick_slot)
  );

  // End it, unless its verdict is being claimed
  assign abort_ok = waiting[abort_q_slot] && !aborted_q[abort_q_slot] && under_abort[abort_q_slot];
  assign abort_valid = abort_q_valid && abort_ok &&
      !(verdict_advance && (verdict_q_slot == abort_q_slot));
  assign abort_slot = abort_q_slot;
  assign abort_done = abort_valid || (abort_q_valid && !abort_ok);
  assign abort_load = (!abort_q_valid || abort_done) && abort_pick_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_q_valid <= 1'b0;
    end else if (abort_load) begin
      abort_q_valid <= 1'b1;
    end else if (abort_done) begin
      abort_q_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (abort_load) begin
      abort_q_slot <= abort_pick_slot;
    end
  end

  // Move the candidate state of each slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        state_q[slot] <= CAND_IDLE;
      end
      aborted_q <= '0;
      taken_q   <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (init_valid && (init_data.slot == SLOT_W'(slot))) begin
          state_q[slot] <= CAND_IDLE;
        end else if ((queue_valid && (queue_slot == SLOT_W'(slot))) ||
                     (proc_valid && (proc_data.slot == SLOT_W'(slot)))) begin
          state_q[slot] <= CAND_QUEUED;
        end else if (present_load && (present_slot == SLOT_W'(slot))) begin
          state_q[slot] <= CAND_PICKED;
        end else if (present_read && (present_q_slot == SLOT_W'(slot))) begin
          state_q[slot] <= CAND_SENT;
        end else if (presented && (cand_data.slot == SLOT_W'(slot))) begin
          state_q[slot] <= CAND_OUTSTANDING;
        end else if (verdict_claim && (verdict_q_slot == SLOT_W'(slot))) begin
          state_q[slot] <= CAND_IDLE;
        end else if (abort_valid && (abort_q_slot == SLOT_W'(slot)) && !sent[slot]) begin
          state_q[slot] <= CAND_IDLE;
        end

        if (init_valid && (init_data.slot == SLOT_W'(slot))) begin
          aborted_q[slot] <= 1'b0;
        end else if (abort_valid && (abort_q_slot == SLOT_W'(slot))) begin
          aborted_q[slot] <= 1'b1;
        end

        if (init_valid && (init_data.slot == SLOT_W'(slot))) begin
          taken_q[slot] <= 1'b0;
        end else if (taken_owed && (taken_slot == SLOT_W'(slot))) begin
          taken_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (init_valid && (init_data.slot == SLOT_W'(slot))) begin
        ctx_q[slot] <= init_data.ctx;
      end
      if (queue_valid && (queue_slot == SLOT_W'(slot))) begin
        proc_q[slot] <= 1'b0;
      end else if (proc_valid && (proc_data.slot == SLOT_W'(slot))) begin
        proc_q[slot] <= 1'b1;
      end
    end
  end

  // Release a slot once its result is taken and no verdict is owed to it. A release that settles an
  // owed verdict waits in a register for a cycle without a taken result, and the result path stops
  // reading while it waits, so that cycle comes once the results already read have left.
  assign release_wait = hold_valid;
  assign taken_owed = taken_valid && aborted_q[taken_slot] && sent[taken_slot] &&
      !(verdict_resolve && (verdict_q_slot == taken_slot));
  assign free_now = taken_valid && !taken_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      free_valid <= 1'b0;
    end else begin
      if (verdict_resolve && taken_q[verdict_q_slot]) begin
        hold_valid <= 1'b1;
      end else if (!free_now) begin
        hold_valid <= 1'b0;
      end
      free_valid <= free_now || hold_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_resolve) begin
      hold_slot <= verdict_q_slot;
    end
    if (free_now) begin
      free_slot <= taken_slot;
    end else if (hold_valid) begin
      free_slot <= hold_slot;
    end
  end

endmodule
