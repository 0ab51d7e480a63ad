// Context state checker
`ifndef SYNTHESIS
module bhr_ctx_context_chk
  import bhr_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       accept,
    input logic                                       accept_epoch,
    input logic                                       retire,
    input logic                                       retire_epoch,
    input logic                                       publish,
    input logic                                       publish_epoch,
    input logic     [PKT_COUNT_W-1:0]                 publish_count,
    input logic     [            1:0][INFLIGHT_W-1:0] inflight_q,
    input logic                                       epoch_q,
    input logic                                       pending_q,
    input logic                                       abort_q,
    input logic                                       commit,
    input logic                                       ring_change,
    input logic                                       idle,
    input logic                                       flush_q,
    input logic                                       store,
    input logic                                       invalid,
    input logic     [            7:0]                 intake_q,
    input logic     [      SEQ_W-1:0]                 epoch_seq_q,
    input logic     [      SEQ_W-1:0]                 retired_seq_q,
    input logic                                       retire_wait_q,
    input logic                                       retire_now,
    input logic     [           15:0]                 fault_count_q,
    input logic                                       fault_clear,
    input ctx_cfg_t [            1:0]                 bank_q
);

  // Signed change of each count, wide enough to see a wrap
  logic [1:0][INFLIGHT_W+1:0] rise;
  logic [1:0][INFLIGHT_W+1:0] fall;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      rise[e] = (INFLIGHT_W + 2)'(inflight_q[e]) + (INFLIGHT_W + 2)'(accept && accept_epoch == e[0]);
      fall[e] = (INFLIGHT_W + 2)'(retire && retire_epoch == e[0]) +
          ((publish && publish_epoch == e[0]) ? (INFLIGHT_W + 2)'(publish_count) : '0);
    end
  end

  // In-flight counts
  for (genvar e = 0; e < 2; e++) begin : g_epoch
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) fall[e] <= rise[e])
    else $error("in-flight count of epoch %0d would fall below zero", e);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        rise[e] - fall[e] < (INFLIGHT_W + 2)'(1 << INFLIGHT_W))
    else $error("in-flight count of epoch %0d would wrap", e);
  end

  // Commit conditions
  a_commit_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> pending_q)
  else $error("commit without a pending command");

  a_commit_drained :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> inflight_q[!epoch_q] == '0)
  else $error("commit while the other bank has rays in flight");

  a_commit_no_abort :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !abort_q)
  else $error("commit while the abort is busy");

  a_commit_ring_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit && ring_change |-> idle)
  else $error("ring change committed while the context is not idle");

  a_commit_single :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> !commit)
  else $error("commit pulse longer than one cycle");

  a_commit_clears_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> !pending_q)
  else $error("pending not cleared by the commit");

  a_pending_holds :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q && !commit |=> pending_q)
  else $error("pending commit dropped without firing");

  // Epoch flip and sequence
  a_epoch_flip :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (epoch_q != $past(
      epoch_q
  )) == $past(
      commit
  ))
  else $error("epoch changed without a commit, or a commit did not flip it");

  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> epoch_seq_q == $past(
      epoch_seq_q
  ) + 1'b1)
  else $error("EPOCH_SEQ did not step on the commit");

  a_seq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !commit |=> $stable(epoch_seq_q))
  else $error("EPOCH_SEQ changed without a commit");

  for (genvar e = 0; e < 2; e++) begin : g_bank
    a_current_bank_stable :
    assert property (@(posedge clk) disable iff (!rst_n) epoch_q == e[0] |=> bank_q[e] == $past(
        bank_q[e]
    ))
    else $error("bank %0d changed while it is the current epoch", e);
  end

  // Retire
  a_retire_before_commit :
  assert property (@(posedge clk) disable iff (!rst_n) retire_wait_q |-> !commit)
  else $error("second commit fired before the first retired");

  a_retired_seq :
  assert property (@(posedge clk) disable iff (!rst_n) !retire_now |=> $stable(retired_seq_q))
  else $error("RETIRED_SEQ changed without a retire");

  // Abort
  a_abort_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_q && (rise[0] != fall[0] || rise[1] != fall[1]) |=> abort_q)
  else $error("ABORT_BUSY cleared with rays in flight");

  // Flush
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush_q |=> !flush_q)
  else $error("flush pulse longer than one cycle");

  // Rays ahead of the store
  logic [9:0] intake_rise;
  logic [9:0] intake_fall;

  assign intake_rise = 10'(intake_q) + 10'(accept);
  assign intake_fall = 10'(store) + 10'(invalid);

  a_intake_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) intake_fall <= intake_rise)
  else $error("count of rays ahead of the store would fall below zero");

  a_intake_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) intake_rise - intake_fall < 10'(256))
  else $error("count of rays ahead of the store would wrap");

  // Fault count only grows until cleared
  a_fault_count :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_clear |=> fault_count_q >= $past(
      fault_count_q
  ))
  else $error("fault count fell without a clear");

endmodule

bind bhr_ctx_context bhr_ctx_context_chk u_context_chk (
    .clk(clk),
    .rst_n(rst_n),
    .accept(accept),
    .accept_epoch(accept_epoch),
    .retire(retire),
    .retire_epoch(retire_epoch),
    .publish(publish),
    .publish_epoch(publish_epoch),
    .publish_count(publish_count),
    .inflight_q(inflight_q),
    .epoch_q(epoch_q),
    .pending_q(pending_q),
    .abort_q(abort_q),
    .commit(commit),
    .ring_change(ring_change),
    .idle(idle),
    .flush_q(flush_q),
    .store(store),
    .invalid(invalid),
    .intake_q(intake_q),
    .epoch_seq_q(epoch_seq_q),
    .retired_seq_q(retired_seq_q),
    .retire_wait_q(retire_wait_q),
    .retire_now(retire_now),
    .fault_count_q(fault_count_q),
    .fault_clear(fault_clear),
    .bank_q(bank_q)
);
`endif
