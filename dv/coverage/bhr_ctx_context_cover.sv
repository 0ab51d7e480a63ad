// Cover points of one context
module bhr_ctx_context_cover
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        write_en,
    input logic [ 7:0] write_offset,
    input logic [31:0] write_data,
    input logic [ 3:0] write_strb,
    input logic        accept,
    input logic        commit,
    input logic        commit_pending,
    input logic        retire_now,
    input logic        abort_busy,
    input logic        mem_fault_valid,
    input logic        trav_fault_valid,
    input logic        fault_pending,
    input logic        ring_level
);

  logic commit_written;

  assign commit_written = write_en && write_offset == CREG_CMD && write_strb[0] &&
      write_data[CMD_COMMIT];

  ctx_commit_held :
  cover property (@(posedge clk) disable iff (!rst_n) commit_pending && !commit ##1 commit);

  ctx_commit_meets_ray :
  cover property (@(posedge clk) disable iff (!rst_n) commit && accept);

  ctx_second_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_written && commit_pending);

  ctx_retire_late :
  cover property (@(posedge clk) disable iff (!rst_n) retire_now && !commit);

  ctx_abort_commit_held :
  cover property (@(posedge clk) disable iff (!rst_n) abort_busy && commit_pending);

  ctx_fault_repeat :
  cover property (@(posedge clk) disable iff (!rst_n)
      (mem_fault_valid || trav_fault_valid) && fault_pending);

  ctx_ring_watermark :
  cover property (@(posedge clk) disable iff (!rst_n) !ring_level ##1 ring_level);

endmodule

bind bhr_ctx_context bhr_ctx_context_cover u_context_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .write_en        (write_en),
    .write_offset    (write_offset),
    .write_data      (write_data),
    .write_strb      (write_strb),
    .accept          (accept),
    .commit          (commit),
    .commit_pending  (commit_pending),
    .retire_now      (retire_now),
    .abort_busy      (abort_busy),
    .mem_fault_valid (mem_fault_valid),
    .trav_fault_valid(trav_fault_valid),
    .fault_pending   (fault_pending),
    .ring_level      (ring_level)
);
