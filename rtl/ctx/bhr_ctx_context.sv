// Bharal-RTU context state
module bhr_ctx_context
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access, offsets inside the context block
    input  logic        write_en,
    input  logic [ 7:0] write_offset,
    input  logic [31:0] write_data,
    input  logic [ 3:0] write_strb,
    input  logic [ 7:0] read_offset,
    output logic [31:0] read_data,

    // Ray accounting
    input logic                   accept,
    input logic                   accept_epoch,
    input logic                   retire,
    input logic                   retire_epoch,
    input logic                   publish,
    input logic                   publish_epoch,
    input logic [PKT_COUNT_W-1:0] publish_count,

    // Faults of this context; the caller has matched the context field
    input logic       mem_fault_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input fault_evt_t mem_fault,
    input logic       trav_fault_valid,
    input fault_evt_t trav_fault,
    /* verilator lint_on UNUSEDSIGNAL */

    // Ring and bin state
    input logic [RING_PTR_W-1:0] ring_wptr,
    input logic [RING_PTR_W-1:0] ring_iptr,
    input logic                  flush_busy,

    // Configuration and commands
    output ctx_cfg_t  [           1:0] bank,
    output ring_cfg_t                  ring,
    output logic      [   QUOTA_W-1:0] quota,
    output logic                       epoch,
    output logic                       abort_busy,
    output logic                       flush,
    output logic                       commit,
    output logic      [RING_PTR_W-1:0] ring_rptr,

    // Status toward the register block
    output logic                  commit_pending,
    output logic                  ring_level,
    output logic                  fault_pending,
    output logic                  retire_now
);

  localparam int SHADOW_WORDS = 17;
  localparam int FAULT_COUNT_W = 16;

  typedef logic [SHADOW_WORDS-1:0][31:0] shadow_t;

  // Writable bits and reset values of the shadow words
  localparam shadow_t SHADOW_MASK = {
    32'hffff_ffff,  // RING_WATERMARK
    32'h0000_001f,  // RING_SIZE
    32'h0000_00ff,  // RING_BASE_HI
    32'hffff_ffff,  // RING_BASE_LO
    32'h0000_00ff,  // TLAS_ROOT_HI
    32'hffff_ffff,  // TLAS_ROOT_LO
    32'h0000_ffff,  // AGE_LIMIT
    32'h0000_0003,  // RELEASE
    32'h0000_07ff,  // BIN_RANGE
    32'h001f_ffff,  // HASH_MASK
    32'h0000_0777,  // GRID
    {3{32'hffff_ffff}},  // RCP_EXT
    {3{32'hffff_ffff}}  // SCENE_MIN
  };
  localparam shadow_t SHADOW_RESET = {
    32'h0000_0000,  // RING_WATERMARK
    32'h0000_0000,  // RING_SIZE
    32'h0000_0000,  // RING_BASE_HI
    32'h0000_0000,  // RING_BASE_LO
    32'h0000_0000,  // TLAS_ROOT_HI
    32'h0000_0000,  // TLAS_ROOT_LO
    32'h0000_0400,  // AGE_LIMIT
    32'h0000_0000,  // RELEASE
    32'h0000_0600,  // BIN_RANGE
    32'h001f_ffff,  // HASH_MASK
    32'h0000_0444,  // GRID
    {3{FP_ONE}},  // RCP_EXT
    {3{FP_POS_ZERO}}  // SCENE_MIN
  };

  localparam int W_SCENE_MIN = 0;
  localparam int W_RCP_EXT = 3;
  localparam int W_GRID = 6;
  localparam int W_HASH_MASK = 7;
  localparam int W_BIN_RANGE = 8;
  localparam int W_RELEASE = 9;
  localparam int W_AGE_LIMIT = 10;
  localparam int W_TLAS_LO = 11;
  localparam int W_TLAS_HI = 12;
  localparam int W_RING_BASE_LO = 13;
  localparam int W_RING_BASE_HI = 14;
  localparam int W_RING_SIZE = 15;
  localparam int W_RING_WATERMARK = 16;

  function automatic ctx_cfg_t to_bank(shadow_t words);
    ctx_cfg_t result;
    result.scene_min = {words[W_SCENE_MIN+2], words[W_SCENE_MIN+1], words[W_SCENE_MIN]};
    result.rcp_extent = {words[W_RCP_EXT+2], words[W_RCP_EXT+1], words[W_RCP_EXT]};
    result.grid_bits[0] = words[W_GRID][2:0];
    result.grid_bits[1] = words[W_GRID][6:4];
    result.grid_bits[2] = words[W_GRID][10:8];
    result.hash_mask = words[W_HASH_MASK][KEY_W-1:0];
    result.bin_base = words[W_BIN_RANGE][7:0];
    result.bin_log2 = words[W_BIN_RANGE][10:8];
    result.threshold16 = words[W_RELEASE][0];
    result.bypass = words[W_RELEASE][1];
    result.age_limit = words[W_AGE_LIMIT][AGE_W-1:0];
    result.tlas_root = {words[W_TLAS_HI][7:0], words[W_TLAS_LO][31:LINE_OFFSET_W]};
    return result;
  endfunction

  function automatic ring_cfg_t to_ring(shadow_t words);
    ring_cfg_t result;
    result.base = {
      words[W_RING_BASE_HI][7:0],
      words[W_RING_BASE_LO][31:RING_ENTRY_OFFSET_W],
      {RING_ENTRY_OFFSET_W{1'b0}}
    };
    result.log2_entries = words[W_RING_SIZE][RING_LOG2_W-1:0];
    result.watermark = words[W_RING_WATERMARK];
    return result;
  endfunction

  // Select a shadow word without reading past the set
  function automatic logic [31:0] shadow_word(shadow_t words, logic [4:0] index);
    logic [31:0] result;
    result = '0;
    for (int w = 0; w < SHADOW_WORDS; w++) if (index == 5'(w)) result = words[w];
    return result;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    return result;
  endfunction

  shadow_t shadow_q;
  ctx_cfg_t [1:0] bank_q;
  ring_cfg_t ring_q;
  logic [QUOTA_W-1:0] quota_q;
  logic [RING_PTR_W-1:0] rptr_q;
  logic epoch_q;
  logic pending_q;
  logic abort_q;
  logic flush_q;
  logic flush_hold_q;
  logic [1:0][INFLIGHT_W-1:0] inflight_q;
  logic [1:0][INFLIGHT_W-1:0] inflight_next;
  logic [SEQ_W-1:0] epoch_seq_q;
  logic [1:0][SEQ_W-1:0] bank_seq_q;
  logic [SEQ_W-1:0] retired_seq_q;
  logic retire_wait_q;
  logic retire_epoch_q;
  logic [RING_PTR_W-1:0] gap_q;
  logic level_q;
  addr_t fault_addr_q;
  fault_kind_e fault_kind_q;
  axi_resp_e fault_resp_q;
  logic [FAULT_COUNT_W-1:0] fault_count_q;

  // Decode register writes
  logic shadow_write;
  logic [4:0] shadow_index;
  logic cmd_write;
  logic commit_cmd;
  logic abort_cmd;
  logic flush_cmd;
  logic fault_clear;

  assign shadow_write = write_en && (write_offset <= CREG_RING_WATERMARK);
  assign shadow_index = write_offset[6:2];
  assign cmd_write = write_en && (write_offset == CREG_CMD) && write_strb[0];
  assign commit_cmd = cmd_write && write_data[CMD_COMMIT];
  assign abort_cmd = cmd_write && write_data[CMD_ABORT];
  assign flush_cmd = cmd_write && write_data[CMD_FLUSH];
  assign fault_clear = write_en && (write_offset == CREG_FAULT_INFO);

  // Merge the write with the current value
  logic [31:0] write_current;
  logic [31:0] write_value;

  always_comb begin
    if (write_offset <= CREG_RING_WATERMARK) write_current = shadow_word(shadow_q, shadow_index);
    else if (write_offset == CREG_QUOTA) write_current = 32'(quota_q);
    else write_current = rptr_q;
  end

  assign write_value = merge(write_current, write_data, write_strb);

  // Shadow set and quota
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= SHADOW_RESET;
      quota_q  <= QUOTA_W'(64);
    end else begin
      for (int w = 0; w < SHADOW_WORDS; w++) begin
        if (shadow_write && (shadow_index == 5'(w))) shadow_q[w] <= write_value & SHADOW_MASK[w];
      end
      if (write_en && (write_offset == CREG_QUOTA)) quota_q <= write_value[QUOTA_W-1:0];
    end
  end

  // Ring read pointer, checked by the register block before the write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rptr_q <= '0;
    end else if (write_en && (write_offset == CREG_RING_RPTR)) begin
      rptr_q <= write_value;
    end
  end

  // Count rays in flight per epoch. The acceptance selects between the count and its increment, both
  // formed beforehand, and the zero tests take it as a single gate, so that the intake's handshake,
  // which arrives late from the ray port, reaches no carry chain.
  logic [1:0][INFLIGHT_W-1:0] inflight_base;
  logic [1:0][INFLIGHT_W-1:0] inflight_plus;
  logic [1:0] accept_here;
  logic [1:0] next_zero;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      inflight_base[e] = inflight_q[e];
      if (retire && (retire_epoch == e[0])) inflight_base[e] = inflight_base[e] - 1'b1;
      if (publish && (publish_epoch == e[0])) begin
        inflight_base[e] = inflight_base[e] - INFLIGHT_W'(publish_count);
      end
      inflight_plus[e] = inflight_base[e] + 1'b1;
      accept_here[e] = accept && (accept_epoch == e[0]);
      inflight_next[e] = accept_here[e] ? inflight_plus[e] : inflight_base[e];
      next_zero[e] = (inflight_base[e] == '0) && !accept_here[e];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) inflight_q <= '0;
    else inflight_q <= inflight_next;
  end

  // Decide when a pending commit fires
  logic ring_change;
  logic ring_empty;
  logic ring_empty_q;
  logic idle;
  ring_cfg_t shadow_ring;

  assign shadow_ring = to_ring(shadow_q);
  assign ring_change = (shadow_ring.base != ring_q.base) ||
      (shadow_ring.log2_entries != ring_q.log2_entries);
  // Register the ring state, so that commit comes from flops. The counts are current, and while both
  // are zero no entry can be issued or completed, so the ring state of the cycle before is exact.
  always_ff @(posedge clk) begin
    if (!rst_n) ring_empty_q <= 1'b1;
    else ring_empty_q <= (ring_wptr == rptr_q) && (ring_iptr == ring_wptr);
  end

  assign ring_empty = ring_empty_q;
  assign idle = (inflight_q[0] == '0) && (inflight_q[1] == '0) && ring_empty;
  assign commit = pending_q && (inflight_q[!epoch_q] == '0) && !abort_q && (!ring_change || idle);

  // Copy the shadow set and flip the epoch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q <= {2{to_bank(SHADOW_RESET)}};
      ring_q <= to_ring(SHADOW_RESET);
      epoch_q <= 1'b0;
      epoch_seq_q <= '0;
      bank_seq_q <= {{SEQ_W{1'b1}}, {SEQ_W{1'b0}}};
    end else if (commit) begin
      bank_q[!epoch_q] <= to_bank(shadow_q);
      ring_q <= shadow_ring;
      epoch_q <= !epoch_q;
      epoch_seq_q <= epoch_seq_q + 1'b1;
      bank_seq_q[!epoch_q] <= epoch_seq_q + 1'b1;
    end
  end

  // Track the commit command; a repeated COMMIT while pending does nothing
  always_ff @(posedge clk) begin
    if (!rst_n) pending_q <= 1'b0;
    else if (pending_q) pending_q <= !commit;
    else pending_q <= commit_cmd;
  end

  // Retire the old epoch once its count is zero
  logic retire_epoch_sel;

  assign retire_epoch_sel = commit ? epoch_q : retire_epoch_q;
  assign retire_now = (commit || retire_wait_q) && next_zero[retire_epoch_sel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_wait_q  <= 1'b0;
      retire_epoch_q <= 1'b0;
      retired_seq_q  <= {SEQ_W{1'b1}};
    end else begin
      if (commit) retire_epoch_q <= epoch_q;
      retire_wait_q <= (commit || retire_wait_q) && !retire_now;
      if (retire_now) retired_seq_q <= bank_seq_q[retire_epoch_sel];
    end
  end

  // Hold ABORT_BUSY until both counts are zero; a new ABORT wins
  always_ff @(posedge clk) begin
    if (!rst_n) abort_q <= 1'b0;
    else if (abort_cmd) abort_q <= 1'b1;
    else if (next_zero[0] && next_zero[1]) abort_q <= 1'b0;
  end

  // Pulse flush and cover the cycle before the bin reports busy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
      flush_hold_q <= 1'b0;
    end else begin
      flush_q <= flush_cmd;
      flush_hold_q <= flush_q;
    end
  end

  // Record faults; the memory port's fault counts as first in a shared cycle
  addr_t first_addr;
  fault_kind_e first_kind;
  axi_resp_e first_resp;
  logic [1:0] fault_events;
  logic [FAULT_COUNT_W-1:0] count_base;
  logic [FAULT_COUNT_W:0] count_sum;

  assign first_addr = mem_fault_valid ? mem_fault.addr : trav_fault.addr;
  assign first_kind = mem_fault_valid ? mem_fault.kind : trav_fault.kind;
  assign first_resp = mem_fault_valid ? mem_fault.resp : trav_fault.resp;
  assign fault_events = 2'(mem_fault_valid) + 2'(trav_fault_valid);
  assign count_base = fault_clear ? '0 : fault_count_q;
  assign count_sum = {1'b0, count_base} + (FAULT_COUNT_W + 1)'(fault_events);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_addr_q  <= '0;
      fault_kind_q  <= FAULT_NONE;
      fault_resp_q  <= AXI_OKAY;
      fault_count_q <= '0;
    end else if (fault_events != '0) begin
      if (count_base == '0) begin
        fault_addr_q <= first_addr;
        fault_kind_q <= first_kind;
        fault_resp_q <= (first_kind == FAULT_OVERFLOW) ? AXI_OKAY : first_resp;
      end
      fault_count_q <= count_sum[FAULT_COUNT_W] ? '1 : count_sum[FAULT_COUNT_W-1:0];
    end else if (fault_clear) begin
      fault_addr_q  <= '0;
      fault_kind_q  <= FAULT_NONE;
      fault_resp_q  <= AXI_OKAY;
      fault_count_q <= '0;
    end
  end

  // Compare the ring level with the watermark over two registered steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q   <= '0;
      level_q <= 1'b0;
    end else begin
      gap_q   <= ring_wptr - rptr_q;
      level_q <= (ring_q.watermark != '0) && (gap_q >= ring_q.watermark);
    end
  end

  // Read back
  logic flush_status;

  assign flush_status = flush_q || flush_hold_q || flush_busy;

  always_comb begin
    read_data = '0;
    if (read_offset <= CREG_RING_WATERMARK) begin
      read_data = shadow_word(shadow_q, read_offset[6:2]);
    end else begin
      case (read_offset)
        CREG_QUOTA: read_data = 32'(quota_q);
        CREG_STATUS: begin
          read_data[STATUS_COMMIT_PENDING] = pending_q;
          read_data[STATUS_ABORT_BUSY] = abort_q;
          read_data[STATUS_FLUSH_BUSY] = flush_status;
          read_data[STATUS_EPOCH] = epoch_q;
          read_data[STATUS_RING_EMPTY] = ring_empty;
        end
        CREG_EPOCH_SEQ: read_data = 32'(epoch_seq_q);
        CREG_RETIRED_SEQ: read_data = 32'(retired_seq_q);
        CREG_INFLIGHT0: read_data = 32'(inflight_q[0]);
        CREG_INFLIGHT1: read_data = 32'(inflight_q[1]);
        CREG_RING_WPTR: read_data = ring_wptr;
        CREG_RING_RPTR: read_data = rptr_q;
        CREG_FAULT_ADDR_LO: read_data = fault_addr_q[31:0];
        CREG_FAULT_ADDR_HI: read_data = 32'(fault_addr_q[ADDR_W-1:32]);
        CREG_FAULT_INFO: read_data = {fault_count_q, 11'b0, fault_resp_q, fault_kind_q};
        default: read_data = '0;
      endcase
    end
  end

  // Outputs
  assign bank = bank_q;
  assign ring = ring_q;
  assign quota = quota_q;
  assign epoch = epoch_q;
  assign abort_busy = abort_q;
  assign flush = flush_q;
  assign ring_rptr = rptr_q;
  assign commit_pending = pending_q;
  assign ring_level = level_q;
  assign fault_pending = fault_count_q != '0;

endmodule
