// Bharal-RTU context manager
module bhr_ctx
  import bhr_pkg::*;
#(
    parameter build_e BUILD = BUILD_FULL
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection is ignored
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq,

    bhr_cfg_if.ctx cfg,
    bhr_evt_if.ctx evt
);

  localparam int STORE_DEPTH = store_depth(BUILD);
  localparam int BINS = num_bins(BUILD);
  localparam logic [31:0] BUILD_VALUE = {8'(BINS), 16'(STORE_DEPTH), 7'b0, BUILD == BUILD_SORT};
  localparam logic [STORE_IDX_W:0] HWM_RESET = (STORE_IDX_W + 1)'(STORE_DEPTH * 7 / 8);
  localparam logic [15:0] STRIDE_RESET = 16'h0100;
  localparam int IRQ_BITS = 3 * NUM_CTX;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_PERF_LAST = REG_PERF_BASE + 12'(4 * (NUM_PERF - 1));

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    return result;
  endfunction

  // Wait for the store before accepting anything
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else if (evt.store_init_done) ready_q <= 1'b1;
  end

  // Access phases. A request is captured while psel is high and the access does not complete, decoded
  // from those flops in the next cycle, and completed from the decoded flops in the cycle after, so
  // every access has one wait state. Under the APB protocol a captured request stays on the port until
  // pready, so psel only enables the capture.
  logic captured_q;
  logic decoded_q;
  logic access;
  logic capture;
  logic decode;

  assign access  = decoded_q && ready_q;
  assign capture = psel && !access;
  assign decode  = captured_q && !access;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      captured_q <= 1'b0;
      decoded_q  <= 1'b0;
    end else begin
      if (capture) captured_q <= 1'b1;
      else if (access) captured_q <= 1'b0;
      decoded_q <= decode;
    end
  end

  // Capture the request
  logic [APB_ADDR_W-1:0] addr_q;
  logic [31:0] pwdata_q;
  logic [3:0] pstrb_q;
  logic pwrite_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_q   <= '0;
      pwdata_q <= '0;
      pstrb_q  <= '0;
      pwrite_q <= 1'b0;
    end else if (capture) begin
      addr_q   <= paddr;
      pwdata_q <= pwdata;
      pstrb_q  <= pstrb;
      pwrite_q <= pwrite;
    end
  end

  // Per-context state
  logic [NUM_CTX-1:0] ctx_write_en;
  logic [NUM_CTX-1:0][31:0] ctx_read_data;
  logic [NUM_CTX-1:0] commit_pending;
  logic [NUM_CTX-1:0] ring_level;
  logic [NUM_CTX-1:0] fault_pending;
  logic [NUM_CTX-1:0] retire_now;
  logic [NUM_CTX-1:0][QUOTA_W-1:0] quota;
  logic [7:0] offset;

  assign offset = addr_q[7:0];

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    bhr_ctx_context u_context (
        .clk(clk),
        .rst_n(rst_n),
        .write_en(ctx_write_en[c]),
        .write_offset(offset),
        .write_data(pwdata_q),
        .write_strb(pstrb_q),
        .read_offset(offset),
        .read_data(ctx_read_data[c]),
        .accept(evt.accept_valid && (evt.accept_ctx == CTX_W'(c))),
        .accept_epoch(evt.accept_epoch),
        .retire(evt.retire_valid && (evt.retire_ctx == CTX_W'(c))),
        .retire_epoch(evt.retire_epoch),
        .publish(evt.publish_valid && (evt.publish_ctx == CTX_W'(c))),
        .publish_epoch(evt.publish_epoch),
        .publish_count(evt.publish_count),
        .store(evt.store_valid && (evt.store_ctx == CTX_W'(c))),
        .invalid(evt.invalid_valid && (evt.invalid_ctx == CTX_W'(c))),
        .mem_fault_valid(evt.mem_fault_valid && (evt.mem_fault.ctx == CTX_W'(c))),
        .mem_fault(evt.mem_fault),
        .trav_fault_valid(evt.trav_fault_valid && (evt.trav_fault.ctx == CTX_W'(c))),
        .trav_fault(evt.trav_fault),
        .ring_wptr(evt.ring_wptr[c]),
        .ring_iptr(evt.ring_iptr[c]),
        .flush_busy(evt.flush_busy[c]),
        .bank(cfg.bank[c]),
        .ring(cfg.ring[c]),
        .quota(quota[c]),
        .epoch(cfg.epoch[c]),
        .abort_busy(cfg.abort[c]),
        .flush(cfg.flush[c]),
        .commit(cfg.commit[c]),
        .ring_rptr(cfg.ring_rptr[c]),
        .commit_pending(commit_pending[c]),
        .ring_level(ring_level[c]),
        .fault_pending(fault_pending[c]),
        .retire_now(retire_now[c])
    );
  end

  // Global registers
  logic [31:5] spill_base_lo_q;
  logic [7:0] spill_base_hi_q;
  logic [15:5] spill_stride_q;
  logic [STORE_IDX_W:0] store_hwm_q;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic [NUM_CTX-1:0] retired_q;
  logic freeze_q;
  logic [NUM_PERF-1:0][31:0] perf_counts;
  logic [IRQ_BITS-1:0] irq_status;

  assign irq_status = {retired_q, fault_pending, ring_level};

  // Decode the captured access
  logic [2:0] block;
  logic [1:0] ctx_index;
  logic in_global;
  logic in_ctx;
  logic misaligned;
  logic mapped;
  logic read_only;
  logic shadow;
  logic rptr_access;
  logic [31:0] read_value;
  logic [RING_PTR_W-1:0] rptr_now;
  logic [RING_PTR_W-1:0] wptr_now;
  logic [RING_PTR_W-1:0] rptr_new;

  assign block = addr_q[10:8];
  assign ctx_index = 2'(block - 3'd1);
  assign in_global = (addr_q[11:8] == 4'd0);
  assign in_ctx = !addr_q[11] && (block >= 3'd1) && (block <= 3'(NUM_CTX));
  assign misaligned = addr_q[1:0] != 2'b00;
  assign rptr_now = cfg.ring_rptr[ctx_index];
  assign wptr_now = evt.ring_wptr[ctx_index];
  assign rptr_new = merge(rptr_now, pwdata_q, pstrb_q);

  always_comb begin
    mapped = 1'b0;
    read_only = 1'b0;
    shadow = 1'b0;
    rptr_access = 1'b0;
    read_value = '0;
    if (in_global) begin
      mapped = 1'b1;
      case (addr_q)
        REG_ID: begin
          read_only  = 1'b1;
          read_value = BHR_ID_VALUE;
        end
        REG_BUILD: begin
          read_only  = 1'b1;
          read_value = BUILD_VALUE;
        end
        REG_SPILL_BASE_LO: read_value = {spill_base_lo_q, 5'b0};
        REG_SPILL_BASE_HI: read_value = 32'(spill_base_hi_q);
        REG_SPILL_STRIDE: read_value = 32'({spill_stride_q, 5'b0});
        REG_STORE_HWM: read_value = 32'(store_hwm_q);
        REG_IRQ_STATUS: read_value = 32'(irq_status);
        REG_IRQ_ENABLE: read_value = 32'(irq_enable_q);
        REG_PERF_CTRL: read_value = {30'b0, freeze_q, 1'b0};
        default: begin
          if ((addr_q >= REG_PERF_BASE) && (addr_q <= REG_PERF_LAST)) begin
            read_only = 1'b1;
            for (int i = 0; i < NUM_PERF; i++) begin
              if (addr_q == REG_PERF_BASE + 12'(4 * i)) read_value = perf_counts[i];
            end
          end else begin
            mapped = 1'b0;
          end
        end
      endcase
    end else if (in_ctx) begin
      mapped = 1'b1;
      read_value = ctx_read_data[ctx_index];
      case (addr_q[7:0])
        CREG_QUOTA, CREG_CMD, CREG_FAULT_INFO: ;
        CREG_RING_RPTR: rptr_access = 1'b1;
        CREG_STATUS, CREG_EPOCH_SEQ, CREG_RETIRED_SEQ, CREG_INFLIGHT0, CREG_INFLIGHT1,
        CREG_RING_WPTR, CREG_FAULT_ADDR_LO, CREG_FAULT_ADDR_HI:
        read_only = 1'b1;
        default: begin
          if (addr_q[7:0] <= CREG_RING_WATERMARK) shadow = 1'b1;
          else mapped = 1'b0;
        end
      endcase
    end
  end

  // Check a new read pointer. It must lie between the old one and the completion pointer, in ring
  // order, which two compares decide without a subtraction.
  logic rptr_in_range;

  always_comb begin
    if (rptr_now <= wptr_now) begin
      rptr_in_range = (rptr_new >= rptr_now) && (rptr_new <= wptr_now);
    end else begin
      rptr_in_range = (rptr_new >= rptr_now) || (rptr_new <= wptr_now);
    end
  end

  // Register the response and the write target in the cycle before completion. The port outputs and
  // the writes come from these flops alone.
  logic [31:0] read_data_q;
  logic error_q;
  logic global_q;
  logic [NUM_CTX-1:0] ctx_select_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data_q <= '0;
      error_q <= 1'b0;
      global_q <= 1'b0;
      ctx_select_q <= '0;
    end else if (decode) begin
      read_data_q <= misaligned ? '0 : read_value;
      error_q <= !mapped || misaligned || (pwrite_q && read_only) ||
          (pwrite_q && shadow && commit_pending[ctx_index]) ||
          (pwrite_q && rptr_access && !rptr_in_range);
      global_q <= in_global;
      ctx_select_q <= in_ctx ? NUM_CTX'(1) << ctx_index : '0;
    end else if (access) begin
      error_q <= 1'b0;
    end
  end

  // Complete the access
  logic write_ok;

  assign write_ok = access && pwrite_q && !error_q;
  assign ctx_write_en = write_ok ? ctx_select_q : '0;

  // Gate the port with the reset itself, so it is closed from the first cycle of a reset
  assign pready = rst_n && access;
  assign pslverr = error_q;
  assign prdata = read_data_q;

  // Global register writes
  logic global_write;
  logic perf_clear;
  logic [31:0] global_current;
  logic [31:0] global_new;

  assign global_write = write_ok && global_q;
  assign perf_clear   = global_write && (offset == REG_PERF_CTRL[7:0]) && pstrb_q[0] && pwdata_q[0];

  always_comb begin
    case (offset)
      REG_SPILL_BASE_LO[7:0]: global_current = {spill_base_lo_q, 5'b0};
      REG_SPILL_BASE_HI[7:0]: global_current = 32'(spill_base_hi_q);
      REG_SPILL_STRIDE[7:0]: global_current = 32'({spill_stride_q, 5'b0});
      REG_STORE_HWM[7:0]: global_current = 32'(store_hwm_q);
      REG_IRQ_ENABLE[7:0]: global_current = 32'(irq_enable_q);
      default: global_current = '0;
    endcase
  end

  assign global_new = merge(global_current, pwdata_q, pstrb_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spill_base_lo_q <= '0;
      spill_base_hi_q <= '0;
      spill_stride_q <= STRIDE_RESET[15:5];
      store_hwm_q <= HWM_RESET;
      irq_enable_q <= '0;
      freeze_q <= 1'b0;
    end else if (global_write) begin
      case (offset)
        REG_SPILL_BASE_LO[7:0]: spill_base_lo_q <= global_new[31:5];
        REG_SPILL_BASE_HI[7:0]: spill_base_hi_q <= global_new[7:0];
        REG_SPILL_STRIDE[7:0]: spill_stride_q <= global_new[15:5];
        REG_STORE_HWM[7:0]: store_hwm_q <= global_new[STORE_IDX_W:0];
        REG_IRQ_ENABLE[7:0]: irq_enable_q <= global_new[IRQ_BITS-1:0];
        REG_PERF_CTRL[7:0]: if (pstrb_q[0]) freeze_q <= pwdata_q[1];
        default: ;
      endcase
    end
  end

  // Retire bits are W1C; a retire in the same cycle wins
  logic [NUM_CTX-1:0] retire_clear;

  assign retire_clear = (global_write && (offset == REG_IRQ_STATUS[7:0]) && pstrb_q[1]) ?
      pwdata_q[8+:NUM_CTX] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) retired_q <= '0;
    else retired_q <= (retired_q & ~retire_clear) | retire_now;
  end

  // Register the interrupt, so only the reset gate lies between rst_n and the port
  logic irq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) irq_q <= 1'b0;
    else irq_q <= |(irq_status & irq_enable_q);
  end

  assign irq = rst_n && irq_q;

  // Performance counters
  logic [NUM_PERF-1:0] perf_events;

  always_comb begin
    perf_events = '0;
    perf_events[PERF_RAYS_ACCEPTED] = evt.accept_valid;
    perf_events[PERF_RESULTS] = evt.retire_valid;
    perf_events[PERF_INTAKE_STALL] = evt.perf_intake_stall;
    perf_events[PERF_PACKETS] = evt.perf_packet;
    perf_events[PERF_NODE_FETCHES] = evt.perf_node_fetch;
    perf_events[PERF_BOX_NODES] = evt.perf_box_node;
    perf_events[PERF_TRI_TESTS] = evt.perf_tri_test;
    perf_events[PERF_CACHE_HITS] = evt.perf_cache_hit;
    perf_events[PERF_CACHE_MISSES] = evt.perf_cache_miss;
    perf_events[PERF_SPILLS] = evt.perf_spill;
    perf_events[PERF_REFILLS] = evt.perf_refill;
    perf_events[PERF_AGE_RELEASES] = evt.perf_age_release;
  end

  bhr_ctx_perf u_perf (
      .clk(clk),
      .rst_n(rst_n),
      .events(perf_events),
      .clear(perf_clear),
      .freeze(freeze_q),
      .counts(perf_counts)
  );

  // Unbanked configuration
  always_comb begin
    cfg.global_cfg.spill_base = {spill_base_hi_q, spill_base_lo_q, 5'b0};
    cfg.global_cfg.spill_stride = {spill_stride_q, 5'b0};
    cfg.global_cfg.store_hwm = store_hwm_q;
    cfg.global_cfg.quota = quota;
  end

  // Release the intake in the same cycle as the APB port
  assign cfg.init_done = {NUM_CTX{ready_q}};

endmodule
