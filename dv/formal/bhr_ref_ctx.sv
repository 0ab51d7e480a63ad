// Reference commit rule of one context
module bhr_ref_ctx
  import bhr_pkg::*;
#(
    localparam int RAYS_W = INFLIGHT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Register writes
    input logic        write_en,
    input logic [ 7:0] write_offset,
    input logic [31:0] write_data,
    input logic [ 3:0] write_strb,

    // Ray accounting
    input logic                   accept,
    input logic                   accept_epoch,
    input logic                   retire,
    input logic                   retire_epoch,
    input logic                   publish,
    input logic                   publish_epoch,
    input logic [PKT_COUNT_W-1:0] publish_count,

    // Ring pointers
    input logic [RING_PTR_W-1:0] ring_wptr,
    input logic [RING_PTR_W-1:0] ring_iptr,

    // Expected state
    output logic  [            1:0][RAYS_W-1:0] count,
    output logic  [            1:0][RAYS_W-1:0] count_next,
    output logic                                epoch,
    output logic                                pending,
    output logic                                abort,
    output logic                                fire,
    output logic                                retire_due,
    output addr_t                               ring_base,
    output logic  [RING_LOG2_W-1:0]             ring_log2,
    output logic  [ RING_PTR_W-1:0]             rptr
);

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    return result;
  endfunction

  logic commit_cmd;
  logic abort_cmd;
  logic [31:0] base_lo;
  logic [7:0] base_hi;
  logic [RING_LOG2_W-1:0] size;
  addr_t shadow_base;
  logic ring_change;
  logic idle;
  logic retire_wait;
  logic retire_old;

  assign commit_cmd = write_en && write_offset == CREG_CMD && write_strb[0] && write_data[CMD_COMMIT];
  assign abort_cmd = write_en && write_offset == CREG_CMD && write_strb[0] && write_data[CMD_ABORT];

  // Count rays per epoch: accepted, less retired and published
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      count_next[e] = count[e];
      if (accept && accept_epoch == e[0]) count_next[e] = count_next[e] + 1'b1;
      if (retire && retire_epoch == e[0]) count_next[e] = count_next[e] - 1'b1;
      if (publish && publish_epoch == e[0]) count_next[e] = count_next[e] - RAYS_W'(publish_count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) count <= '0;
    else count <= count_next;
  end

  // Shadow ring registers and the read pointer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_lo <= '0;
      base_hi <= '0;
      size <= '0;
      rptr <= '0;
    end else if (write_en) begin
      case (write_offset)
        CREG_RING_BASE_LO: base_lo <= merge(base_lo, write_data, write_strb);
        CREG_RING_BASE_HI: base_hi <= 8'(merge(32'(base_hi), write_data, write_strb));
        CREG_RING_SIZE: size <= RING_LOG2_W'(merge(32'(size), write_data, write_strb));
        CREG_RING_RPTR: rptr <= merge(rptr, write_data, write_strb);
        default: ;
      endcase
    end
  end

  // Fire when the other epoch has drained, no abort is busy, and a ring change finds the context idle
  assign shadow_base = {base_hi, base_lo[31:RING_ENTRY_OFFSET_W], RING_ENTRY_OFFSET_W'(0)};
  assign ring_change = (shadow_base != ring_base) || (size != ring_log2);
  // The ring counts as empty when it was empty in the cycle before, as the specification allows a commit
  // to fire a cycle after the ring empties
  logic ring_empty_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ring_empty_q <= 1'b1;
    else ring_empty_q <= ring_wptr == rptr && ring_iptr == ring_wptr;
  end

  assign idle = count[0] == '0 && count[1] == '0 && ring_empty_q;
  assign fire = pending && count[!epoch] == '0 && !abort && (!ring_change || idle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      epoch <= 1'b0;
      ring_base <= '0;
      ring_log2 <= '0;
    end else begin
      pending <= pending ? !fire : commit_cmd;
      if (fire) begin
        epoch <= !epoch;
        ring_base <= shadow_base;
        ring_log2 <= size;
      end
    end
  end

  // Hold the abort until both epochs are empty
  always_ff @(posedge clk) begin
    if (!rst_n) abort <= 1'b0;
    else if (abort_cmd) abort <= 1'b1;
    else if (count_next[0] == '0 && count_next[1] == '0) abort <= 1'b0;
  end

  // Retire the old epoch when it empties after a commit
  assign retire_due = (fire || retire_wait) && count_next[fire?epoch : retire_old] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_wait <= 1'b0;
      retire_old  <= 1'b0;
    end else begin
      retire_wait <= (fire || retire_wait) && !retire_due;
      if (fire) retire_old <= epoch;
    end
  end

endmodule
