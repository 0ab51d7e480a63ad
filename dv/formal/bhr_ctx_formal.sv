// Context commit proof harness
module bhr_ctx_formal
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        write_en,
    input logic [ 7:0] write_offset,
    input logic [31:0] write_data,
    input logic [ 3:0] write_strb,
    input logic [ 7:0] read_offset,

    input logic                   accept,
    input logic                   accept_epoch,
    input logic                   retire,
    input logic                   retire_epoch,
    input logic                   publish,
    input logic                   publish_epoch,
    input logic [PKT_COUNT_W-1:0] publish_count,
    input logic                   store,
    input logic                   invalid,

    input logic       mem_fault_valid,
    input fault_evt_t mem_fault,
    input logic       trav_fault_valid,
    input fault_evt_t trav_fault,

    input logic [RING_PTR_W-1:0] ring_wptr,
    input logic [RING_PTR_W-1:0] ring_iptr,
    input logic                  flush_busy
);

  localparam int RAYS_W = INFLIGHT_W + 1;

  logic epoch;
  logic abort_busy;
  logic commit;
  logic [RING_PTR_W-1:0] ring_rptr;
  logic commit_pending;
  logic retire_now;

  // Outputs outside the commit rule stay open, and so does the ring watermark
  /* verilator lint_off UNUSEDSIGNAL */
  ring_cfg_t ring;
  logic [31:0] read_data;
  ctx_cfg_t [1:0] bank;
  logic [QUOTA_W-1:0] quota;
  logic flush;
  logic ring_level;
  logic fault_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  bhr_ctx_context u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_en        (write_en),
      .write_offset    (write_offset),
      .write_data      (write_data),
      .write_strb      (write_strb),
      .read_offset     (read_offset),
      .read_data       (read_data),
      .accept          (accept),
      .accept_epoch    (accept_epoch),
      .retire          (retire),
      .retire_epoch    (retire_epoch),
      .publish         (publish),
      .publish_epoch   (publish_epoch),
      .publish_count   (publish_count),
      .store           (store),
      .invalid         (invalid),
      .mem_fault_valid (mem_fault_valid),
      .mem_fault       (mem_fault),
      .trav_fault_valid(trav_fault_valid),
      .trav_fault      (trav_fault),
      .ring_wptr       (ring_wptr),
      .ring_iptr       (ring_iptr),
      .flush_busy      (flush_busy),
      .bank            (bank),
      .ring            (ring),
      .quota           (quota),
      .epoch           (epoch),
      .abort_busy      (abort_busy),
      .flush           (flush),
      .commit          (commit),
      .ring_rptr       (ring_rptr),
      .commit_pending  (commit_pending),
      .ring_level      (ring_level),
      .fault_pending   (fault_pending),
      .retire_now      (retire_now)
  );

  logic [1:0][RAYS_W-1:0] count;
  logic [1:0][RAYS_W-1:0] count_next;
  logic ref_epoch;
  logic ref_pending;
  logic ref_abort;
  logic ref_fire;
  logic ref_retire;
  addr_t ref_ring_base;
  logic [RING_LOG2_W-1:0] ref_ring_log2;
  logic [RING_PTR_W-1:0] ref_rptr;

  // Proofs start from the declared value, which Yosys honours
  // verilator lint_off PROCASSINIT
  logic started = 1'b0;
  // verilator lint_on PROCASSINIT

  bhr_ref_ctx u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_en     (write_en),
      .write_offset (write_offset),
      .write_data   (write_data),
      .write_strb   (write_strb),
      .accept       (accept),
      .accept_epoch (accept_epoch),
      .retire       (retire),
      .retire_epoch (retire_epoch),
      .publish      (publish),
      .publish_epoch(publish_epoch),
      .publish_count(publish_count),
      .ring_wptr    (ring_wptr),
      .ring_iptr    (ring_iptr),
      .count        (count),
      .count_next   (count_next),
      .epoch        (ref_epoch),
      .pending      (ref_pending),
      .abort        (ref_abort),
      .fire         (ref_fire),
      .retire_due   (ref_retire),
      .ring_base    (ref_ring_base),
      .ring_log2    (ref_ring_log2),
      .rptr         (ref_rptr)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // The register block writes aligned offsets, and no count leaves 0 to 4095
  always_comb begin
    if (rst_n) begin
      if (write_en) assume (write_offset[1:0] == 2'b00);
      // The register block refuses a RING_RPTR write that moves it backward or past RING_WPTR
      if (write_en && write_offset == CREG_RING_RPTR) begin
        assume (write_data - ring_rptr <= ring_wptr - ring_rptr);
      end
      assume (!count_next[0][INFLIGHT_W] && !count_next[1][INFLIGHT_W]);
      // A ray leaves only after it was counted in, never in the cycle of its own acceptance
      for (int e = 0; e < 2; e++) begin
        assume (RAYS_W'(retire && retire_epoch == e) +
                RAYS_W'((publish && publish_epoch == e) ? publish_count : '0) <= count[e]);
      end
    end
  end

  // Pointer rules of the memory port
  logic                  was_reset;
  logic [RING_PTR_W-1:0] last_iptr;
  logic [RING_PTR_W-1:0] last_wptr;
  logic                  iptr_start;

  always_ff @(posedge clk) begin
    was_reset <= !rst_n;
    last_iptr <= ring_iptr;
    last_wptr <= ring_wptr;
  end

  assign iptr_start = ring_iptr == last_iptr + 1'b1 && ring_iptr != ring_wptr;

  always_comb begin
    if (rst_n && was_reset) begin
      // Leave reset with both pointers at zero (a_wptr, a_iptr of bhr_mem_writer)
      assume (ring_wptr == '0 && ring_iptr == '0);
    end else if (rst_n) begin
      // RING_WPTR moves by one in exactly the cycles of a publication (a_wptr)
      assume (ring_wptr == last_wptr + RING_PTR_W'(publish));
      // RING_IPTR moves forward by one after a start, and a rewind takes it back to RING_WPTR
      // (a_iptr, a_rewind)
      assume (ring_iptr == last_iptr || iptr_start || ring_iptr == ring_wptr);
      // The entry that a forward move shows was started a cycle before and is not yet published
      // (a_publish_order), and its rays were counted in flight before the bin manager released
      // them, so the context has rays in flight. The counting side is the bin manager's and this
      // unit's rule, not a property of the memory port.
      if (iptr_start) assume (count[0] != '0 || count[1] != '0);
    end
    // A publication carries the ray count of its entry, never zero (a_publish_order)
    if (rst_n && publish) assume (publish_count != '0);
  end

  // Helper invariants, so that induction needs no more than three cycles
  logic [RING_PTR_W-1:0] last_rptr;

  always_ff @(posedge clk) last_rptr <= ring_rptr;

  h_ring_empty :
  assert property (@(posedge clk) !rst_n || u_dut.ring_empty_q == u_ref.ring_empty_q);

  h_ring_history :
  assert property (@(posedge clk) !rst_n || was_reset ||
                   u_ref.ring_empty_q == (last_wptr == last_rptr && last_iptr == last_wptr));

  h_shadow :
  assert property (@(posedge clk) !rst_n || (u_dut.shadow_ring.base == u_ref.shadow_base &&
                                             u_dut.shadow_ring.log2_entries == u_ref.size));

  h_retire :
  assert property (@(posedge clk) !rst_n || (u_dut.retire_wait_q == u_ref.retire_wait &&
                   (!u_ref.retire_wait || u_dut.retire_epoch_q == u_ref.retire_old)));

  h_counts :
  assert property (@(posedge clk) !rst_n || (!count[0][INFLIGHT_W] && !count[1][INFLIGHT_W]));

  // A commit that moves the ring finds it empty in the cycle of the commit
  a_commit_ring_empty :
  assert property (@(posedge clk) !rst_n || !commit || !u_dut.ring_change ||
                   (ring_wptr == ring_rptr && ring_iptr == ring_wptr));

  // In-flight counts
  a_count0 :
  assert property (@(posedge clk) !rst_n || RAYS_W'(u_dut.inflight_q[0]) == count[0]);

  a_count1 :
  assert property (@(posedge clk) !rst_n || RAYS_W'(u_dut.inflight_q[1]) == count[1]);

  // A commit fires only when the other bank has no ray in flight, and then at once
  a_commit_drained :
  assert property (@(posedge clk) !rst_n || !commit || count[!ref_epoch] == '0);

  a_commit_rule :
  assert property (@(posedge clk) !rst_n || commit == ref_fire);

  // Epoch, pending commit, abort and retire
  a_epoch :
  assert property (@(posedge clk) !rst_n || epoch == ref_epoch);

  a_pending :
  assert property (@(posedge clk) !rst_n || commit_pending == ref_pending);

  a_abort :
  assert property (@(posedge clk) !rst_n || abort_busy == ref_abort);

  a_retire :
  assert property (@(posedge clk) !rst_n || retire_now == ref_retire);

  // Ring registers and read pointer
  a_ring :
  assert property (@(posedge clk) !rst_n ||
                   (ring.base == ref_ring_base && ring.log2_entries == ref_ring_log2));

  a_rptr :
  assert property (@(posedge clk) !rst_n || ring_rptr == ref_rptr);

  // Reach a commit held by rays of the other bank, then fired, with a retire still waiting
  c_commit_held :
  cover property (@(posedge clk) rst_n && ref_pending && !ref_fire && count[!ref_epoch] != '0);

  c_retire_late :
  cover property (@(posedge clk) rst_n && ref_retire && !ref_fire);

endmodule
