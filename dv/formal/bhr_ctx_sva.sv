// Context commit proof properties in simulation
`ifndef SYNTHESIS
module bhr_ctx_sva
  import bhr_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        write_en,
    input logic      [            7:0]                 write_offset,
    input logic      [           31:0]                 write_data,
    input logic      [            3:0]                 write_strb,
    input logic                                        accept,
    input logic                                        accept_epoch,
    input logic                                        retire,
    input logic                                        retire_epoch,
    input logic                                        publish,
    input logic                                        publish_epoch,
    input logic      [PKT_COUNT_W-1:0]                 publish_count,
    input logic      [ RING_PTR_W-1:0]                 ring_wptr,
    input logic      [ RING_PTR_W-1:0]                 ring_iptr,
    input logic      [            1:0][INFLIGHT_W-1:0] inflight_q,
    input ring_cfg_t                                   ring,
    input logic                                        epoch,
    input logic                                        abort_busy,
    input logic                                        commit,
    input logic      [ RING_PTR_W-1:0]                 ring_rptr,
    input logic                                        commit_pending,
    input logic                                        retire_now
);

  localparam int RAYS_W = INFLIGHT_W + 1;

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

  // The register block writes aligned offsets, and no count leaves 0 to 4095
  m_aligned :
  assume property (@(posedge clk) disable iff (!rst_n) write_en |-> write_offset[1:0] == 2'b00)
  else $error("context write at misaligned offset %h", write_offset);

  m_count_range :
  assume property (@(posedge clk) disable iff (!rst_n)
      !count_next[0][INFLIGHT_W] && !count_next[1][INFLIGHT_W])
  else $error("in-flight count leaves its range");

  // In-flight counts
  a_count0 :
  assert property (@(posedge clk) disable iff (!rst_n) RAYS_W'(inflight_q[0]) == count[0])
  else $error("INFLIGHT0 %0d, expected %0d", inflight_q[0], count[0]);

  a_count1 :
  assert property (@(posedge clk) disable iff (!rst_n) RAYS_W'(inflight_q[1]) == count[1])
  else $error("INFLIGHT1 %0d, expected %0d", inflight_q[1], count[1]);

  // A commit fires only when the other bank has no ray in flight, and then at once
  a_commit_drained :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> count[!ref_epoch] == '0)
  else $error("commit with %0d rays in the other bank", count[!ref_epoch]);

  a_commit_rule :
  assert property (@(posedge clk) disable iff (!rst_n) commit == ref_fire)
  else $error("commit %b, the rule gives %b", commit, ref_fire);

  // Epoch, pending commit, abort and retire
  a_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) epoch == ref_epoch)
  else $error("EPOCH %b, expected %b", epoch, ref_epoch);

  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending == ref_pending)
  else $error("COMMIT_PENDING %b, expected %b", commit_pending, ref_pending);

  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort_busy == ref_abort)
  else $error("ABORT_BUSY %b, expected %b", abort_busy, ref_abort);

  a_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retire_now == ref_retire)
  else $error("retire %b, expected %b", retire_now, ref_retire);

  // Ring registers and read pointer
  a_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring.base == ref_ring_base && ring.log2_entries == ref_ring_log2)
  else
    $error(
        "active ring %h/%0d, expected %h/%0d",
        ring.base,
        ring.log2_entries,
        ref_ring_base,
        ref_ring_log2
    );

  a_rptr :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rptr == ref_rptr)
  else $error("RING_RPTR %h, expected %h", ring_rptr, ref_rptr);

endmodule

bind bhr_ctx_context bhr_ctx_sva u_ctx_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .write_en      (write_en),
    .write_offset  (write_offset),
    .write_data    (write_data),
    .write_strb    (write_strb),
    .accept        (accept),
    .accept_epoch  (accept_epoch),
    .retire        (retire),
    .retire_epoch  (retire_epoch),
    .publish       (publish),
    .publish_epoch (publish_epoch),
    .publish_count (publish_count),
    .ring_wptr     (ring_wptr),
    .ring_iptr     (ring_iptr),
    .inflight_q    (inflight_q),
    .ring          (ring),
    .epoch         (epoch),
    .abort_busy    (abort_busy),
    .commit        (commit),
    .ring_rptr     (ring_rptr),
    .commit_pending(commit_pending),
    .retire_now    (retire_now)
);
`endif
