// Context manager testbench
module bhr_ctx_tb;
  import bhr_pkg::*;

  parameter int BUILD_SEL = 0;
  localparam build_e BUILD = build_e'(BUILD_SEL);
  localparam int CTXS = NUM_CTX;
  localparam int WORDS = 17;
  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  // Register kinds of the map
  typedef enum int {
    K_RO,
    K_RW,
    K_WO,
    K_W1C,
    K_SHADOW,
    K_RPTR,
    K_CLEAR
  } kind_e;

  // Clock, reset and ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  bhr_cfg_if cfg ();
  bhr_evt_if evt ();

  always #(HALF_PERIOD) clk = !clk;

  bhr_ctx #(
      .BUILD(BUILD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg.ctx),
      .evt(evt.ctx)
  );

  // Cycle count and error tally
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic expect_equal(input string what, input logic [63:0] got, input logic [63:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, got, want));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Register map as written in the interface specification
  // ---------------------------------------------------------------------------------------------

  function automatic logic [31:0] build_reset();
    if (BUILD == BUILD_SORT) return 32'h8008_0001;
    return 32'h4004_0000;
  endfunction

  function automatic logic [31:0] hwm_reset();
    if (BUILD == BUILD_SORT) return 32'd1792;
    return 32'd896;
  endfunction

  // Kind, reset and writable bits of a global offset; returns 0 when unmapped
  function automatic bit global_reg(input logic [11:0] addr, output kind_e kind,
                                    output logic [31:0] reset_value, output logic [31:0] mask);
    kind = K_RO;
    reset_value = '0;
    mask = '0;
    if (addr[1:0] != 2'b00) return 0;
    case (addr)
      12'h000: reset_value = 32'h4248_5201;
      12'h004: reset_value = build_reset();
      12'h010: begin
        kind = K_RW;
        mask = 32'hffff_ffe0;
      end
      12'h014: begin
        kind = K_RW;
        mask = 32'h0000_00ff;
      end
      12'h018: begin
        kind = K_RW;
        reset_value = 32'h100;
        mask = 32'h0000_ffe0;
      end
      12'h01c: begin
        kind = K_RW;
        reset_value = hwm_reset();
        mask = 32'h0000_0fff;
      end
      12'h020: begin
        kind = K_W1C;
        mask = 32'h0000_0f00;
      end
      12'h024: begin
        kind = K_RW;
        mask = 32'h0000_0fff;
      end
      12'h03c: begin
        kind = K_RW;
        mask = 32'h0000_0002;
      end
      default: begin
        if (addr >= 12'h040 && addr <= 12'h06c) return 1;
        return 0;
      end
    endcase
    return 1;
  endfunction

  // Kind, reset and writable bits of a context offset; returns 0 when unmapped
  function automatic bit context_reg(input logic [7:0] offset, output kind_e kind,
                                     output logic [31:0] reset_value, output logic [31:0] mask);
    kind = K_SHADOW;
    reset_value = '0;
    mask = 32'hffff_ffff;
    if (offset[1:0] != 2'b00) return 0;
    case (offset)
      8'h00, 8'h04, 8'h08: ;
      8'h0c, 8'h10, 8'h14: reset_value = 32'h3f80_0000;
      8'h18: begin
        reset_value = 32'h444;
        mask = 32'h777;
      end
      8'h1c: begin
        reset_value = 32'h1f_ffff;
        mask = 32'h1f_ffff;
      end
      8'h20: begin
        reset_value = 32'h600;
        mask = 32'h7ff;
      end
      8'h24: mask = 32'h3;
      8'h28: begin
        reset_value = 32'h400;
        mask = 32'hffff;
      end
      8'h2c: ;
      8'h30: mask = 32'hff;
      8'h34: ;
      8'h38: mask = 32'hff;
      8'h3c: mask = 32'h1f;
      8'h40: ;
      8'h50: begin
        kind = K_RW;
        reset_value = 32'd64;
        mask = 32'h1ff;
      end
      8'h60: begin
        kind = K_WO;
        mask = '0;
      end
      8'h64: begin
        kind = K_RO;
        reset_value = 32'h10;
        mask = '0;
      end
      8'h68, 8'h70, 8'h74, 8'h78, 8'h80, 8'h84: begin
        kind = K_RO;
        mask = '0;
      end
      8'h6c: begin
        kind = K_RO;
        reset_value = 32'hffff;
        mask = '0;
      end
      8'h7c: kind = K_RPTR;
      8'h88: begin
        kind = K_CLEAR;
        mask = '0;
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  function automatic bit decode(input logic [11:0] addr, output bit is_context, output int ctx,
                                output kind_e kind, output logic [31:0] reset_value,
                                output logic [31:0] mask);
    is_context = 0;
    ctx = 0;
    if (addr[11:8] == 4'h0) return global_reg(addr, kind, reset_value, mask);
    if (addr[11:8] >= 4'h1 && addr[11:8] <= 4'h4) begin
      is_context = 1;
      ctx = int'(addr[11:8]) - 1;
      return context_reg(addr[7:0], kind, reset_value, mask);
    end
    kind = K_RO;
    reset_value = '0;
    mask = '0;
    return 0;
  endfunction

  function automatic logic [31:0] apply_strobes(input logic [31:0] old_value,
                                                input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] result = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) result[b*8+:8] = data[b*8+:8];
    return result;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference model of the registers and the context state
  // ---------------------------------------------------------------------------------------------

  logic [31:0] m_shadow[CTXS][WORDS];
  logic [31:0] m_bank[CTXS][2][WORDS];
  logic [31:0] m_ring[CTXS][WORDS];
  logic [31:0] m_quota[CTXS];
  logic [31:0] m_rptr[CTXS];
  bit m_epoch[CTXS];
  bit m_pending[CTXS];
  bit m_abort[CTXS];
  bit m_flush[CTXS];
  bit m_flush_hold[CTXS];
  int m_inflight[CTXS][2];
  logic [15:0] m_epoch_seq[CTXS];
  logic [15:0] m_bank_seq[CTXS][2];
  logic [15:0] m_retired_seq[CTXS];
  bit m_retire_wait[CTXS];
  bit m_retire_epoch[CTXS];
  logic [39:0] m_fault_addr[CTXS];
  logic [2:0] m_fault_kind[CTXS];
  logic [1:0] m_fault_resp[CTXS];
  int m_fault_count[CTXS];
  logic [31:0] m_gap[CTXS];
  bit m_empty[CTXS];
  bit m_level[CTXS];
  bit m_retired_irq[CTXS];
  logic [31:0] m_global[12'h40];
  logic [31:0] m_perf[NUM_PERF];
  logic [NUM_PERF-1:0] m_perf_events;
  bit m_ready;
  int m_held;
  bit m_irq;

  // Counters of model events, used by the directed checks
  int commits_seen[CTXS];
  longint last_commit_cycle[CTXS];
  longint last_flush_cycle[CTXS];
  longint last_retire_cycle[CTXS];

  function automatic void model_reset();
    kind_e kind;
    logic [31:0] reset_value;
    logic [31:0] mask;
    for (int c = 0; c < CTXS; c++) begin
      for (int w = 0; w < WORDS; w++) begin
        void'(context_reg(8'(4 * w), kind, reset_value, mask));
        m_shadow[c][w] = reset_value;
        m_bank[c][0][w] = reset_value;
        m_bank[c][1][w] = reset_value;
        m_ring[c][w] = reset_value;
      end
      m_quota[c] = 64;
      m_rptr[c] = 0;
      m_epoch[c] = 0;
      m_pending[c] = 0;
      m_abort[c] = 0;
      m_flush[c] = 0;
      m_flush_hold[c] = 0;
      m_inflight[c][0] = 0;
      m_inflight[c][1] = 0;
      m_epoch_seq[c] = 0;
      m_bank_seq[c][0] = 0;
      m_bank_seq[c][1] = 16'hffff;
      m_retired_seq[c] = 16'hffff;
      m_retire_wait[c] = 0;
      m_retire_epoch[c] = 0;
      m_fault_addr[c] = 0;
      m_fault_kind[c] = 0;
      m_fault_resp[c] = 0;
      m_fault_count[c] = 0;
      m_gap[c] = 0;
      m_empty[c] = 1;
      m_level[c] = 0;
      m_retired_irq[c] = 0;
      commits_seen[c] = 0;
    end
    for (int a = 0; a < 12'h40; a++) begin
      void'(global_reg(12'(4 * a), kind, reset_value, mask));
      m_global[a] = reset_value;
    end
    for (int i = 0; i < NUM_PERF; i++) m_perf[i] = 0;
    m_perf_events = '0;
    m_ready = 0;
    m_held = 0;
    m_irq = 0;
  endfunction

  function automatic bit ring_differs(input int c);
    return (m_shadow[c][13][31:10] != m_ring[c][13][31:10]) || (m_shadow[c][14][7:0] != m_ring[c][14][7:0]) ||
        (m_shadow[c][15][4:0] != m_ring[c][15][4:0]);
  endfunction

  function automatic bit ring_empty(input int c);
    return (evt.ring_wptr[c] == m_rptr[c]) && (evt.ring_iptr[c] == evt.ring_wptr[c]);
  endfunction

  function automatic bit model_fire(input int c);
    bit idle;
    idle = (m_inflight[c][0] == 0) && (m_inflight[c][1] == 0) && m_empty[c];
    return m_pending[c] && (m_inflight[c][!m_epoch[c]] == 0) && !m_abort[c] && (!ring_differs(
        c
    ) || idle);
  endfunction

  function automatic logic [11:0] model_irq_status();
    logic [11:0] status;
    for (int c = 0; c < CTXS; c++) begin
      status[c]   = m_level[c];
      status[4+c] = m_fault_count[c] != 0;
      status[8+c] = m_retired_irq[c];
    end
    return status;
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] addr);
    bit is_context;
    int c;
    kind_e kind;
    logic [31:0] reset_value;
    logic [31:0] mask;
    if (!decode(addr, is_context, c, kind, reset_value, mask)) return '0;
    if (!is_context) begin
      if (addr >= 12'h040 && addr <= 12'h06c) return m_perf[(addr-12'h040)>>2];
      if (addr == 12'h020) return 32'(model_irq_status());
      return m_global[addr>>2];
    end
    case (addr[7:0])
      8'h50: return m_quota[c];
      8'h60: return 0;
      8'h64:
      return {
        27'b0,
        m_empty[c],
        m_epoch[c],
        m_flush[c] || m_flush_hold[c] || evt.flush_busy[c],
        m_abort[c],
        m_pending[c]
      };
      8'h68: return 32'(m_epoch_seq[c]);
      8'h6c: return 32'(m_retired_seq[c]);
      8'h70: return m_inflight[c][0];
      8'h74: return m_inflight[c][1];
      8'h78: return evt.ring_wptr[c];
      8'h7c: return m_rptr[c];
      8'h80: return m_fault_addr[c][31:0];
      8'h84: return 32'(m_fault_addr[c][39:32]);
      8'h88: return {16'(m_fault_count[c]), 11'b0, m_fault_resp[c], m_fault_kind[c]};
      default: return m_shadow[c][addr[7:2]];
    endcase
  endfunction

  function automatic bit model_error(input logic [11:0] addr, input bit write,
                                     input logic [31:0] data, input logic [3:0] strb);
    bit is_context;
    int c;
    kind_e kind;
    logic [31:0] reset_value;
    logic [31:0] mask;
    logic [31:0] next_rptr;
    if (!decode(addr, is_context, c, kind, reset_value, mask)) return 1;
    if (!write) return 0;
    if (kind == K_RO) return 1;
    if (kind == K_SHADOW && m_pending[c]) return 1;
    if (kind == K_RPTR) begin
      next_rptr = apply_strobes(m_rptr[c], data, strb);
      return (next_rptr - m_rptr[c]) > (evt.ring_wptr[c] - m_rptr[c]);
    end
    return 0;
  endfunction

  // Expected active bank and ring from the spec's field layout
  function automatic ctx_cfg_t model_bank(input int c, input int e);
    ctx_cfg_t b;
    b.scene_min.x = m_bank[c][e][0];
    b.scene_min.y = m_bank[c][e][1];
    b.scene_min.z = m_bank[c][e][2];
    b.rcp_extent.x = m_bank[c][e][3];
    b.rcp_extent.y = m_bank[c][e][4];
    b.rcp_extent.z = m_bank[c][e][5];
    b.grid_bits[0] = m_bank[c][e][6][2:0];
    b.grid_bits[1] = m_bank[c][e][6][6:4];
    b.grid_bits[2] = m_bank[c][e][6][10:8];
    b.hash_mask = m_bank[c][e][7][KEY_W-1:0];
    b.bin_base = m_bank[c][e][8][7:0];
    b.bin_log2 = m_bank[c][e][8][10:8];
    b.threshold16 = m_bank[c][e][9][0];
    b.bypass = m_bank[c][e][9][1];
    b.age_limit = m_bank[c][e][10][15:0];
    b.tlas_root = {m_bank[c][e][12][7:0], m_bank[c][e][11][31:6]};
    return b;
  endfunction

  function automatic ring_cfg_t model_ring(input int c);
    ring_cfg_t r;
    r.base = {m_ring[c][14][7:0], m_ring[c][13][31:10], 10'b0};
    r.log2_entries = m_ring[c][15][4:0];
    r.watermark = m_ring[c][16];
    return r;
  endfunction

  // Compare every output with the model, then step the model, at each rising edge
  logic [31:0] expected_read;
  bit expected_error;

  always @(posedge clk) begin
    bit access;
    bit write_done;
    bit is_context;
    int wc;
    kind_e kind;
    logic [31:0] reset_value;
    logic [31:0] mask;
    bit fire[CTXS];
    bit cmd_commit[CTXS];
    bit cmd_abort[CTXS];
    bit cmd_flush[CTXS];
    bit clear_fault[CTXS];
    bit retire_clear[CTXS];
    bit perf_clear;
    int next[2];
    int events;
    int old_epoch;
    logic [11:0] irq_status;

    if (!rst_n) begin
      model_reset();
      expected_read  = '0;
      expected_error = 0;
      checks++;
      if (pready !== 1'b0 || irq !== 1'b0) fail("pready or irq high in reset");
    end else begin
      access = psel && penable && pready;

      // Outputs against the model
      checks++;
      // An access completes after one wait state, once the port is open
      if (pready !== (m_ready && m_held >= 2))
        fail($sformatf("pready %b, model %b after %0d cycles held", pready, m_ready, m_held));
      if (cfg.init_done !== {CTXS{m_ready}}) fail("init_done differs from the model");

      // The interrupt follows the status of the cycle before
      irq_status = model_irq_status();
      if (irq !== m_irq) fail($sformatf("irq %b, model %b", irq, m_irq));
      m_irq = |(irq_status & m_global[9][11:0]);
      for (int c = 0; c < CTXS; c++) begin
        fire[c] = model_fire(c);
        if (fire[c]) begin
          commits_seen[c]++;
          last_commit_cycle[c] = cycle;
        end
        if (m_flush[c]) last_flush_cycle[c] = cycle;
        if (cfg.commit[c] !== fire[c])
          fail($sformatf("ctx %0d commit %b, model %b", c, cfg.commit[c], fire[c]));
        if (cfg.epoch[c] !== m_epoch[c])
          fail($sformatf("ctx %0d epoch %b, model %b", c, cfg.epoch[c], m_epoch[c]));
        if (cfg.abort[c] !== m_abort[c])
          fail($sformatf("ctx %0d abort %b, model %b", c, cfg.abort[c], m_abort[c]));
        if (cfg.flush[c] !== m_flush[c])
          fail($sformatf("ctx %0d flush %b, model %b", c, cfg.flush[c], m_flush[c]));
        if (cfg.ring_rptr[c] !== m_rptr[c]) fail($sformatf("ctx %0d ring_rptr differs", c));
        if (cfg.ring[c] !== model_ring(c)) fail($sformatf("ctx %0d active ring differs", c));
        if (cfg.global_cfg.quota[c] !== m_quota[c][8:0])
          fail($sformatf("ctx %0d quota differs", c));
        for (int e = 0; e < 2; e++) begin
          if (cfg.bank[c][e] !== model_bank(c, e))
            fail($sformatf("ctx %0d bank %0d differs", c, e));
        end
      end
      if (cfg.global_cfg.spill_base !== {m_global[5][7:0], m_global[4][31:5], 5'b0})
        fail("spill_base differs");
      if (cfg.global_cfg.spill_stride !== m_global[6][15:0]) fail("spill_stride differs");
      if (cfg.global_cfg.store_hwm !== m_global[7][11:0]) fail("store_hwm differs");

      // APB: sample in the cycles before completion, compare at completion
      if (psel && !access) begin
        expected_read  = model_read(paddr);
        expected_error = model_error(paddr, pwrite, pwdata, pstrb);
      end
      if (access) begin
        checks++;
        if (pslverr !== expected_error) begin
          fail($sformatf(
               "pslverr %b at 0x%03h (write %b), model %b", pslverr, paddr, pwrite, expected_error
               ));
        end
        if (!pwrite && prdata !== expected_read) begin
          fail($sformatf("read 0x%03h gave 0x%08h, model 0x%08h", paddr, prdata, expected_read));
        end
      end

      // Decode a write that completes now
      write_done = access && pwrite && !expected_error;
      void'(decode(paddr, is_context, wc, kind, reset_value, mask));
      perf_clear = write_done && !is_context && paddr == 12'h03c && pstrb[0] && pwdata[0];
      for (int c = 0; c < CTXS; c++) begin
        bit here;
        here = write_done && is_context && wc == c;
        cmd_commit[c] = here && kind == K_WO && pstrb[0] && pwdata[0];
        cmd_abort[c] = here && kind == K_WO && pstrb[0] && pwdata[1];
        cmd_flush[c] = here && kind == K_WO && pstrb[0] && pwdata[2];
        clear_fault[c] = here && kind == K_CLEAR;
        retire_clear[c] = write_done && !is_context && paddr == 12'h020 && pstrb[1] && pwdata[8+c];
      end

      // Performance counters count the events of the cycle before; a clear in the same cycle wins
      if (perf_clear) begin
        for (int i = 0; i < NUM_PERF; i++) m_perf[i] = 0;
      end else begin
        for (int i = 0; i < NUM_PERF; i++) if (m_perf_events[i]) m_perf[i]++;
      end
      m_perf_events = '0;
      if (!perf_clear && !m_global[15][1]) begin
        m_perf_events[0] = evt.accept_valid;
        m_perf_events[1] = evt.retire_valid;
        m_perf_events[2] = evt.perf_intake_stall;
        m_perf_events[3] = evt.perf_packet;
        m_perf_events[4] = evt.perf_node_fetch;
        m_perf_events[5] = evt.perf_box_node;
        m_perf_events[6] = evt.perf_tri_test;
        m_perf_events[7] = evt.perf_cache_hit;
        m_perf_events[8] = evt.perf_cache_miss;
        m_perf_events[9] = evt.perf_spill;
        m_perf_events[10] = evt.perf_refill;
        m_perf_events[11] = evt.perf_age_release;
      end

      // Context state from the state before this edge
      for (int c = 0; c < CTXS; c++) begin
        for (int e = 0; e < 2; e++) begin
          next[e] = m_inflight[c][e];
          if (evt.accept_valid && evt.accept_ctx == c && evt.accept_epoch == e) next[e]++;
          if (evt.retire_valid && evt.retire_ctx == c && evt.retire_epoch == e) next[e]--;
          if (evt.publish_valid && evt.publish_ctx == c && evt.publish_epoch == e)
            next[e] -= evt.publish_count;
          if (next[e] < 0) fail($sformatf("testbench drove ctx %0d epoch %0d below zero", c, e));
        end

        // Ring level from the active watermark and the gap of the last cycle
        m_level[c] = (m_ring[c][16] != 0) && (m_gap[c] >= m_ring[c][16]);
        m_gap[c]   = evt.ring_wptr[c] - m_rptr[c];
        // Ring state of the last cycle, as commit sees it
        m_empty[c] = ring_empty(c);

        // Commit: copy, flip, count; COMMIT written while pending does nothing
        if (fire[c]) begin
          old_epoch = m_epoch[c];
          for (int w = 0; w < WORDS; w++) begin
            m_bank[c][!old_epoch][w] = m_shadow[c][w];
            m_ring[c][w] = m_shadow[c][w];
          end
          m_epoch_seq[c] = m_epoch_seq[c] + 1;
          m_bank_seq[c][!old_epoch] = m_epoch_seq[c];
          m_epoch[c] = !old_epoch;
          m_retire_wait[c] = 1;
          m_retire_epoch[c] = old_epoch;
          m_pending[c] = 0;
        end else if (cmd_commit[c]) begin
          m_pending[c] = 1;
        end

        // Retire as soon as the old epoch's count is zero; a new retire beats the clear
        if (m_retire_wait[c] && next[m_retire_epoch[c]] == 0) begin
          m_retire_wait[c] = 0;
          m_retired_seq[c] = m_bank_seq[c][m_retire_epoch[c]];
          m_retired_irq[c] = 1;
          last_retire_cycle[c] = cycle;
        end else if (retire_clear[c]) begin
          m_retired_irq[c] = 0;
        end

        // Abort until both counts are zero, flush pulse and its hold cycle
        if (cmd_abort[c]) m_abort[c] = 1;
        else if (next[0] == 0 && next[1] == 0) m_abort[c] = 0;
        m_flush_hold[c] = m_flush[c];
        m_flush[c] = cmd_flush[c];

        m_inflight[c][0] = next[0];
        m_inflight[c][1] = next[1];

        // Fault record; the memory port's fault is the first of a shared cycle
        events = 0;
        if (evt.mem_fault_valid && evt.mem_fault.ctx == c) events++;
        if (evt.trav_fault_valid && evt.trav_fault.ctx == c) events++;
        if (clear_fault[c]) begin
          m_fault_count[c] = 0;
          m_fault_addr[c]  = 0;
          m_fault_kind[c]  = 0;
          m_fault_resp[c]  = 0;
        end
        if (events != 0) begin
          if (m_fault_count[c] == 0) begin
            if (evt.mem_fault_valid && evt.mem_fault.ctx == c) begin
              m_fault_addr[c] = evt.mem_fault.addr;
              m_fault_kind[c] = evt.mem_fault.kind;
              m_fault_resp[c] = evt.mem_fault.resp;
            end else begin
              m_fault_addr[c] = evt.trav_fault.addr;
              m_fault_kind[c] = evt.trav_fault.kind;
              m_fault_resp[c] = evt.trav_fault.resp;
            end
            if (m_fault_kind[c] == FAULT_OVERFLOW) m_fault_resp[c] = 0;
          end
          m_fault_count[c] = m_fault_count[c] + events;
          if (m_fault_count[c] > 16'hffff) m_fault_count[c] = 16'hffff;
        end
      end

      // Register writes land last
      if (write_done) begin
        if (!is_context) begin
          if (kind == K_RW)
            m_global[paddr>>2] = apply_strobes(m_global[paddr>>2], pwdata, pstrb) & mask;
        end else begin
          case (kind)
            K_SHADOW:
            m_shadow[wc][paddr[7:2]] = apply_strobes(m_shadow[wc][paddr[7:2]], pwdata, pstrb) &
                mask;
            K_RW: m_quota[wc] = apply_strobes(m_quota[wc], pwdata, pstrb) & mask;
            K_RPTR: m_rptr[wc] = apply_strobes(m_rptr[wc], pwdata, pstrb);
            default: ;
          endcase
        end
      end

      if (evt.store_init_done) m_ready = 1;
      if (access) expected_error = 0;
      m_held = (psel && !access) ? m_held + 1 : 0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------

  task automatic clear_events();
    evt.accept_valid = 0;
    evt.accept_ctx = 0;
    evt.accept_epoch = 0;
    evt.retire_valid = 0;
    evt.retire_ctx = 0;
    evt.retire_epoch = 0;
    evt.publish_valid = 0;
    evt.publish_ctx = 0;
    evt.publish_epoch = 0;
    evt.publish_count = 0;
    evt.trav_fault_valid = 0;
    evt.trav_fault = '0;
    evt.mem_fault_valid = 0;
    evt.mem_fault = '0;
    evt.perf_intake_stall = 0;
    evt.perf_packet = 0;
    evt.perf_node_fetch = 0;
    evt.perf_box_node = 0;
    evt.perf_tri_test = 0;
    evt.perf_cache_hit = 0;
    evt.perf_cache_miss = 0;
    evt.perf_spill = 0;
    evt.perf_refill = 0;
    evt.perf_age_release = 0;
  endtask

  // Events to drive in the completion cycle of the next APB access
  bit hook_accept = 0;
  bit hook_retire = 0;
  bit hook_fault = 0;
  bit hook_perf = 0;
  int hook_ctx = 0;
  bit hook_epoch = 0;

  task automatic apply_hooks();
    if (hook_accept) begin
      evt.accept_valid = 1;
      evt.accept_ctx   = 2'(hook_ctx);
      evt.accept_epoch = hook_epoch;
    end
    if (hook_retire) begin
      evt.retire_valid = 1;
      evt.retire_ctx   = 2'(hook_ctx);
      evt.retire_epoch = hook_epoch;
    end
    if (hook_fault) begin
      evt.mem_fault_valid = 1;
      evt.mem_fault.ctx   = 2'(hook_ctx);
      evt.mem_fault.kind  = FAULT_FILL;
      evt.mem_fault.resp  = AXI_DECERR;
      evt.mem_fault.addr  = 40'h12_3456_7890;
    end
    if (hook_perf) evt.perf_packet = 1;
  endtask

  // One APB access; starts and ends just after a falling edge
  longint done_cycle;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    bit hooked;
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom());
    @(negedge clk);
    penable = 1;
    #1;
    while (pready !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    hooked = hook_accept || hook_retire || hook_fault || hook_perf;
    if (hooked) apply_hooks();
    rdata = prdata;
    error = pslverr;
    done_cycle = cycle;
    @(negedge clk);
    psel = 0;
    penable = 0;
    pwrite = 0;
    if (hooked) begin
      clear_events();
      hook_accept = 0;
      hook_retire = 0;
      hook_fault  = 0;
      hook_perf   = 0;
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb(0, addr, '0, '0, data, error);
    if (error) fail($sformatf("read of 0x%03h failed", addr));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    read_reg(addr, data);
    expect_equal($sformatf("register 0x%03h", addr), data, want);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    bit error;
    apb(1, addr, data, strb, unused, error);
    if (error) fail($sformatf("write of 0x%03h failed", addr));
  endtask

  task automatic expect_write_error(input logic [11:0] addr, input logic [31:0] data,
                                    input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    bit error;
    apb(1, addr, data, strb, unused, error);
    checks++;
    if (!error) fail($sformatf("write of 0x%03h did not fail", addr));
  endtask

  task automatic expect_read_error(input logic [11:0] addr);
    logic [31:0] data;
    bit error;
    apb(0, addr, '0, '0, data, error);
    checks++;
    if (!error || data !== '0)
      fail($sformatf("read of 0x%03h gave 0x%0h, error %b", addr, data, error));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // One cycle of ray events
  task automatic ray_events(input int accept_ctx = -1, input bit accept_epoch = 0,
                            input int retire_ctx = -1, input bit retire_epoch = 0,
                            input int publish_ctx = -1, input bit publish_epoch = 0,
                            input int publish_count = 0);
    if (accept_ctx >= 0) begin
      evt.accept_valid = 1;
      evt.accept_ctx   = 2'(accept_ctx);
      evt.accept_epoch = accept_epoch;
    end
    if (retire_ctx >= 0) begin
      evt.retire_valid = 1;
      evt.retire_ctx   = 2'(retire_ctx);
      evt.retire_epoch = retire_epoch;
    end
    if (publish_ctx >= 0) begin
      evt.publish_valid = 1;
      evt.publish_ctx   = 2'(publish_ctx);
      evt.publish_epoch = publish_epoch;
      evt.publish_count = 5'(publish_count);
    end
    @(negedge clk);
    clear_events();
  endtask

  task automatic accept_rays(input int c, input bit e, input int count);
    repeat (count) ray_events(.accept_ctx(c), .accept_epoch(e));
  endtask

  task automatic retire_rays(input int c, input bit e, input int count);
    repeat (count) ray_events(.retire_ctx(c), .retire_epoch(e));
  endtask

  function automatic logic [11:0] creg(input int c, input logic [7:0] offset);
    return 12'(12'h100 * (c + 1)) + 12'(offset);
  endfunction

  task automatic do_reset(input int init_cycles);
    @(negedge clk);
    rst_n = 0;
    evt.store_init_done = 0;
    psel = 0;
    penable = 0;
    clear_events();
    evt.flush_busy = '0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    fork
      begin
        repeat (init_cycles) @(negedge clk);
        evt.store_init_done = 1;
      end
    join_none
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed sections
  // ---------------------------------------------------------------------------------------------

  task automatic check_reset_and_init();
    logic [31:0] data;
    longint start;
    $display("[ctx] reset and initialization");
    do_reset(25);

    // Start an access in the first cycle after reset; it must wait for initialization
    start = cycle;
    read_reg(12'h000, data);
    expect_equal("ID read across initialization", data, 32'h4248_5201);
    checks++;
    if (done_cycle - start < 25)
      fail($sformatf("access completed %0d cycles after reset", done_cycle - start));
  endtask

  task automatic check_reset_values();
    bit is_context;
    int c;
    kind_e kind;
    logic [31:0] reset_value;
    logic [31:0] mask;
    $display("[ctx] reset values of every register");
    for (int a = 0; a < 12'h500; a += 4) begin
      if (decode(12'(a), is_context, c, kind, reset_value, mask)) begin
        expect_read(12'(a), reset_value);
      end
    end
  endtask

  task automatic check_access_types();
    bit is_context;
    int c;
    kind_e kind;
    logic [31:0] reset_value;
    logic [31:0] mask;
    logic [31:0] data;
    $display("[ctx] access types and byte strobes");
    for (int a = 0; a < 12'h500; a += 4) begin
      if (!decode(12'(a), is_context, c, kind, reset_value, mask)) continue;
      case (kind)
        K_RO: begin
          expect_write_error(12'(a), 32'hffff_ffff);
          expect_read(12'(a), reset_value);
        end
        K_RW, K_SHADOW: begin
          write_reg(12'(a), 32'hffff_ffff);
          expect_read(12'(a), mask);
          write_reg(12'(a), 32'h0000_0000, 4'b0101);
          expect_read(12'(a), mask & 32'hff00_ff00);
          write_reg(12'(a), 32'h5aa5_c33c, 4'b1010);
          expect_read(12'(a), mask & 32'h5a00_c300);
          write_reg(12'(a), reset_value);
          expect_read(12'(a), reset_value);
        end
        K_WO: begin
          expect_read(12'(a), 32'h0);
        end
        default: ;
      endcase
    end

    // PERF_CTRL bit 0 reads as zero
    write_reg(12'h03c, 32'h0000_0001);
    expect_read(12'h03c, 32'h0);
  endtask

  task automatic check_unmapped();
    logic [11:0] holes[$];
    $display("[ctx] unmapped addresses");
    holes = '{
        12'h008,
        12'h00c,
        12'h028,
        12'h02c,
        12'h030,
        12'h034,
        12'h038,
        12'h070,
        12'h0fc,
        12'h001,
        12'h002,
        12'h003,
        12'h101,
        12'h144,
        12'h148,
        12'h14c,
        12'h154,
        12'h15c,
        12'h18c,
        12'h1fc,
        12'h244,
        12'h3fc,
        12'h48c,
        12'h500,
        12'h504,
        12'h564,
        12'h800,
        12'hffc
    };
    foreach (holes[i]) begin
      expect_read_error(holes[i]);
      expect_write_error(holes[i], 32'hffff_ffff);
    end
  endtask

  // Random shadow contents for one context, keeping the ring fields as they are
  task automatic fill_shadow(input int c);
    for (int w = 0; w < 13; w++) write_reg(creg(c, 8'(4 * w)), $urandom());
  endtask

  task automatic check_commit_timing();
    longint t;
    logic [31:0] data;
    ctx_cfg_t old_bank;
    $display("[ctx] commit timing and bank copy");
    for (int c = 0; c < CTXS; c++) begin
      fill_shadow(c);
      old_bank = cfg.bank[c][0];
      write_reg(creg(c, 8'h60), 32'h1);
      t = done_cycle;

      // Fire in T + 1, epoch and bank visible from T + 2
      expect_equal("commit pulse in T + 1", cfg.commit[c], 1);
      expect_equal("epoch in T + 1", cfg.epoch[c], 0);
      idle(1);
      checks++;
      if (last_commit_cycle[c] != t + 1)
        fail($sformatf("commit fired in %0d, write done in %0d", last_commit_cycle[c], t));
      expect_equal("commit pulse in T + 2", cfg.commit[c], 0);
      expect_equal("epoch in T + 2", cfg.epoch[c], 1);
      expect_equal("old bank unchanged", cfg.bank[c][0], old_bank);
      expect_equal("new bank scene_min.x", cfg.bank[c][1].scene_min.x, m_shadow[c][0]);
      expect_read(creg(c, 8'h68), 32'h1);
      expect_read(creg(c, 8'h6c), 32'h0);
      expect_read(creg(c, 8'h64), 32'h18);
      read_reg(12'h020, data);
      expect_equal("retire bit", data[8+c], 1);
    end
    write_reg(12'h020, 32'h0000_0f00);
    expect_read(12'h020, 32'h0);
  endtask

  task automatic check_commit_held();
    longint drained;
    logic [31:0] data;
    int c = 2;
    $display("[ctx] commit held while the other bank drains");

    // Rays under the current epoch, then a commit that fires at once
    accept_rays(c, cfg.epoch[c], 3);
    expect_read(creg(c, cfg.epoch[c] ? 8'h74 : 8'h70), 32'd3);
    write_reg(creg(c, 8'h60), 32'h1);
    idle(1);
    expect_read(creg(c, 8'h68), 32'h2);
    checks++;
    if (m_retire_wait[c] != 1) fail("retire should wait for the old epoch");

    // The second commit waits for the three rays
    write_reg(creg(c, 8'h60), 32'h1);
    expect_read(creg(c, 8'h64), 32'h11 | (32'(cfg.epoch[c]) << 3));
    expect_write_error(creg(c, 8'h00), 32'h1234_5678);
    expect_write_error(creg(c, 8'h40), 32'h1);
    write_reg(creg(c, 8'h60), 32'h1);
    write_reg(creg(c, 8'h50), 32'd100);
    retire_rays(c, !cfg.epoch[c], 2);
    idle(5);
    expect_equal("second commit held", cfg.commit[c], 0);
    expect_read(creg(c, 8'h6c), 32'h0);
    write_reg(12'h020, 32'h0000_0f00);
    write_reg(12'h024, 32'(1 << (8 + c)));
    expect_equal("irq before the drain", irq, 0);
    retire_rays(c, !cfg.epoch[c], 1);
    drained = cycle - 1;

    // Retire at the edge where the count reaches zero, commit in the next cycle, irq one cycle later
    expect_equal("irq in the cycle after the drain", irq, 0);
    expect_equal("commit in the cycle after the drain", cfg.commit[c], 1);
    checks++;
    if (last_retire_cycle[c] != drained) fail("retire not in the drain cycle");
    idle(1);
    expect_equal("irq two cycles after the drain", irq, 1);
    idle(1);
    checks++;
    if (last_commit_cycle[c] != drained + 1) fail("second commit not in the cycle after the drain");

    // The third commit found its old bank empty and retired at once
    expect_read(creg(c, 8'h6c), 32'h2);
    expect_read(creg(c, 8'h68), 32'h3);
    read_reg(12'h020, data);
    expect_equal("retire bit after drain", data[8+c], 1);
    write_reg(12'h020, 32'(1 << (8 + c)));
    write_reg(12'h024, 32'h0);
  endtask

  task automatic check_abort();
    int c = 1;
    bit e;
    $display("[ctx] abort");
    e = cfg.epoch[c];
    accept_rays(c, e, 4);
    write_reg(creg(c, 8'h60), 32'h2);
    expect_equal("abort level", cfg.abort[c], 1);
    expect_read(creg(c, 8'h64), 32'h12 | (32'(e) << 3));

    // A commit is held while the abort is busy, even with the other bank empty
    write_reg(creg(c, 8'h60), 32'h1);
    idle(3);
    expect_equal("commit held by abort", cfg.commit[c], 0);
    accept_rays(c, e, 1);
    retire_rays(c, e, 4);
    expect_equal("abort busy with one ray left", cfg.abort[c], 1);

    // A ray arriving as the last one leaves keeps it busy
    ray_events(.accept_ctx(c), .accept_epoch(e), .retire_ctx(c), .retire_epoch(e));
    expect_equal("abort busy after swap", cfg.abort[c], 1);
    retire_rays(c, e, 1);
    expect_equal("abort cleared", cfg.abort[c], 0);
    idle(1);
    checks++;
    if (last_commit_cycle[c] != cycle - 1)
      fail("commit did not fire right after the abort cleared");

    // An abort with nothing in flight is busy for one cycle
    write_reg(creg(c, 8'h60), 32'h2);
    expect_equal("empty abort busy", cfg.abort[c], 1);
    idle(1);
    expect_equal("empty abort cleared", cfg.abort[c], 0);
    write_reg(12'h020, 32'h0000_0f00);
  endtask

  task automatic check_flush();
    int c = 3;
    longint t;
    $display("[ctx] flush");
    write_reg(creg(c, 8'h60), 32'h4);
    t = done_cycle;
    idle(1);
    checks++;
    if (last_flush_cycle[c] != t + 1) fail("flush pulse not in the cycle after the write");
    evt.flush_busy[c] = 1;
    expect_read(creg(c, 8'h64), 32'h14 | (32'(cfg.epoch[c]) << 3));
    idle(4);
    expect_read(creg(c, 8'h64), 32'h14 | (32'(cfg.epoch[c]) << 3));
    evt.flush_busy[c] = 0;
    idle(1);
    expect_read(creg(c, 8'h64), 32'h10 | (32'(cfg.epoch[c]) << 3));

    // Flush and commit written together
    write_reg(creg(c, 8'h60), 32'h5);
  endtask

  task automatic set_ring_pointers(input int c, input logic [31:0] wptr, input logic [31:0] iptr);
    evt.ring_wptr[c] = wptr;
    evt.ring_iptr[c] = iptr;
  endtask

  task automatic check_ring();
    int c = 0;
    bit e;
    $display("[ctx] ring pointers and ring commits");

    // Read pointer moves only forward and never past RING_WPTR
    set_ring_pointers(c, 32'd10, 32'd12);
    expect_read(creg(c, 8'h78), 32'd10);
    expect_write_error(creg(c, 8'h7c), 32'd11);
    write_reg(creg(c, 8'h7c), 32'd5);
    expect_write_error(creg(c, 8'h7c), 32'd4);
    write_reg(creg(c, 8'h7c), 32'd5);
    write_reg(creg(c, 8'h7c), 32'h0000_000a, 4'b0001);
    expect_read(creg(c, 8'h7c), 32'd10);
    expect_write_error(creg(c, 8'h7c), 32'hffff_ffff, 4'b1000);

    // Wrap of the free-running pointers
    set_ring_pointers(c, 32'hffff_fff0, 32'hffff_fff0);
    write_reg(creg(c, 8'h7c), 32'hffff_ffe0);
    set_ring_pointers(c, 32'h0000_0005, 32'h0000_0008);
    write_reg(creg(c, 8'h7c), 32'h0000_0002);
    expect_write_error(creg(c, 8'h7c), 32'h0000_0006);
    expect_write_error(creg(c, 8'h7c), 32'hffff_fff0);

    // A ring change waits for the idle context; the watermark alone does not
    write_reg(creg(c, 8'h40), 32'd3);
    write_reg(creg(c, 8'h60), 32'h1);
    idle(1);
    expect_equal("watermark committed", cfg.ring[c].watermark, 32'd3);
    write_reg(creg(c, 8'h3c), 32'd4);
    write_reg(creg(c, 8'h34), 32'h1234_5400);
    e = cfg.epoch[c];
    accept_rays(c, e, 1);
    write_reg(creg(c, 8'h60), 32'h1);
    idle(3);
    expect_equal("ring commit held by rays", m_pending[c], 1);
    retire_rays(c, e, 1);
    idle(3);
    expect_equal("ring commit held by unread entries", m_pending[c], 1);
    write_reg(creg(c, 8'h7c), 32'h0000_0005);
    idle(3);
    expect_equal("ring commit held by entries in flight", m_pending[c], 1);
    set_ring_pointers(c, 32'h0000_0008, 32'h0000_0008);
    idle(2);
    expect_equal("ring commit held by unread entries", m_pending[c], 1);
    write_reg(creg(c, 8'h7c), 32'h0000_0008);
    idle(2);
    expect_equal("ring commit fired", m_pending[c], 0);
    expect_equal("ring size active", cfg.ring[c].log2_entries, 5'd4);
    expect_equal("ring base active", cfg.ring[c].base, 40'h00_1234_5400);

    // Watermark interrupt level
    write_reg(12'h020, 32'h0000_0f00);
    write_reg(12'h024, 32'h0000_0001);
    set_ring_pointers(c, 32'h0000_000a, 32'h0000_000b);
    idle(3);
    expect_equal("ring below watermark", irq, 0);
    set_ring_pointers(c, 32'h0000_000b, 32'h0000_000b);
    idle(3);
    expect_equal("ring at watermark", irq, 1);
    expect_read(12'h020, 32'h1);
    write_reg(creg(c, 8'h7c), 32'h0000_0009);
    idle(3);
    expect_equal("ring below watermark after read", irq, 0);
    write_reg(creg(c, 8'h7c), 32'h0000_000b);
    write_reg(12'h024, 32'h0);
  endtask

  task automatic fault_event(input bit mem, input int c, input fault_kind_e kind,
                             input axi_resp_e resp, input logic [39:0] addr);
    fault_evt_t f;
    f.ctx  = 2'(c);
    f.kind = kind;
    f.resp = resp;
    f.addr = addr;
    if (mem) begin
      evt.mem_fault_valid = 1;
      evt.mem_fault = f;
    end else begin
      evt.trav_fault_valid = 1;
      evt.trav_fault = f;
    end
  endtask

  task automatic check_faults();
    int c = 1;
    $display("[ctx] fault records");
    write_reg(12'h024, 32'h0000_00f0);

    fault_event(0, c, FAULT_SPILL, AXI_SLVERR, 40'hab_cdef_0120);
    @(negedge clk);
    clear_events();
    expect_equal("irq in the cycle after the fault", irq, 0);
    idle(1);
    expect_equal("irq two cycles after the fault", irq, 1);
    expect_read(creg(c, 8'h80), 32'hcdef_0120);
    expect_read(creg(c, 8'h84), 32'h0000_00ab);
    expect_read(creg(c, 8'h88), 32'h0001_0013);

    // Later faults only count
    fault_event(1, c, FAULT_FILL, AXI_DECERR, 40'h00_0000_0040);
    @(negedge clk);
    clear_events();
    expect_read(creg(c, 8'h88), 32'h0002_0013);

    // Clear with any write, then two faults of one cycle
    write_reg(creg(c, 8'h88), 32'h0, 4'h0);
    idle(1);
    expect_equal("irq after clear", irq, 0);
    expect_read(creg(c, 8'h88), 32'h0);
    expect_read(creg(c, 8'h80), 32'h0);
    fault_event(0, c, FAULT_REFILL, AXI_SLVERR, 40'h00_0000_1000);
    fault_event(1, c, FAULT_PACKET, AXI_DECERR, 40'h00_0000_2000);
    @(negedge clk);
    clear_events();
    expect_read(creg(c, 8'h88), 32'h0002_001c);
    expect_read(creg(c, 8'h80), 32'h0000_2000);

    // Clearing and a new fault in one cycle
    hook_fault = 1;
    hook_ctx   = c;
    write_reg(creg(c, 8'h88), 32'hffff_ffff);
    expect_read(creg(c, 8'h88), 32'h0001_0019);
    expect_read(creg(c, 8'h80), 32'h3456_7890);

    // Every memory fault kind keeps the response as received, literal FAULT_INFO values
    write_reg(creg(c, 8'h88), 32'h0);
    fault_event(0, c, FAULT_FILL, AXI_DECERR, 40'h00_0000_4000);
    @(negedge clk);
    clear_events();
    expect_read(creg(c, 8'h88), 32'h0001_0019);
    write_reg(creg(c, 8'h88), 32'h0);
    fault_event(0, c, FAULT_FILL, AXI_SLVERR, 40'h00_0000_4040);
    @(negedge clk);
    clear_events();
    expect_read(creg(c, 8'h88), 32'h0001_0011);
    write_reg(creg(c, 8'h88), 32'h0);
    fault_event(0, c, FAULT_REFILL, AXI_DECERR, 40'h00_0000_5000);
    @(negedge clk);
    clear_events();
    expect_read(creg(c, 8'h88), 32'h0001_001a);
    write_reg(creg(c, 8'h88), 32'h0);
    fault_event(0, c, FAULT_SPILL, AXI_DECERR, 40'h00_0000_6000);
    @(negedge clk);
    clear_events();
    expect_read(creg(c, 8'h88), 32'h0001_001b);
    write_reg(creg(c, 8'h88), 32'h0);
    fault_event(1, c, FAULT_PACKET, AXI_SLVERR, 40'h00_0000_7000);
    @(negedge clk);
    clear_events();
    expect_read(creg(c, 8'h88), 32'h0001_0014);

    // Overflow records a zero response
    write_reg(creg(c, 8'h88), 32'h0);
    fault_event(0, c, FAULT_OVERFLOW, AXI_SLVERR, 40'h00_0000_3000);
    @(negedge clk);
    clear_events();
    expect_read(creg(c, 8'h88), 32'h0001_0005);

    // The count saturates
    for (int i = 0; i < 32'h1_0004; i++) begin
      fault_event(i[0], c, FAULT_FILL, AXI_SLVERR, 40'h0);
      @(negedge clk);
    end
    clear_events();
    expect_read(creg(c, 8'h88), 32'hffff_0005);
    write_reg(creg(c, 8'h88), 32'h0);
    write_reg(12'h024, 32'h0);
  endtask

  task automatic check_counters();
    logic [31:0] data;
    $display("[ctx] performance counters");
    write_reg(12'h03c, 32'h1);
    for (int i = 0; i < NUM_PERF; i++) expect_read(12'(12'h040 + 4 * i), 32'h0);

    // Three rays in and out, then pulse counter i exactly i + 1 times
    accept_rays(0, 0, 3);
    retire_rays(0, 0, 3);
    for (int i = 2; i < NUM_PERF; i++) begin
      repeat (i + 1) begin
        case (i)
          2: evt.perf_intake_stall = 1;
          3: evt.perf_packet = 1;
          4: evt.perf_node_fetch = 1;
          5: evt.perf_box_node = 1;
          6: evt.perf_tri_test = 1;
          7: evt.perf_cache_hit = 1;
          8: evt.perf_cache_miss = 1;
          9: evt.perf_spill = 1;
          10: evt.perf_refill = 1;
          default: evt.perf_age_release = 1;
        endcase
        @(negedge clk);
        clear_events();
      end
    end
    for (int i = 0; i < NUM_PERF; i++) expect_read(12'(12'h040 + 4 * i), 32'(i < 2 ? 3 : i + 1));

    // Freeze holds them
    write_reg(12'h03c, 32'h2);
    expect_read(12'h03c, 32'h2);
    evt.perf_packet = 1;
    idle(3);
    clear_events();
    expect_read(12'h04c, 32'd4);
    write_reg(12'h03c, 32'h0);

    // Clearing and a count in one cycle reads zero
    hook_perf = 1;
    write_reg(12'h03c, 32'h1);
    expect_read(12'h04c, 32'd0);
    read_reg(12'h040, data);
    expect_equal("counter 0 after clear", data, 32'd0);
  endtask

  task automatic check_retire_clear_race();
    int c = 3;
    bit e;
    $display("[ctx] retire bit cleared and set in one cycle");
    write_reg(12'h020, 32'h0000_0f00);
    e = cfg.epoch[c];
    accept_rays(c, e, 1);
    write_reg(creg(c, 8'h60), 32'h1);
    expect_read(12'h020, 32'h0);
    hook_retire = 1;
    hook_ctx = c;
    hook_epoch = e;
    write_reg(12'h020, 32'h0000_0f00);
    expect_read(12'h020, 32'(1 << (8 + c)));
    write_reg(12'h020, 32'h0000_0f00);
    expect_read(12'h020, 32'h0);
  endtask

  task automatic check_accept_in_fire_cycle();
    int c = 0;
    bit e;
    $display("[ctx] ray accepted in the commit cycle");
    e = cfg.epoch[c];
    write_reg(creg(c, 8'h60), 32'h1);
    accept_rays(c, e, 1);
    checks++;
    if (last_commit_cycle[c] != done_cycle + 1) fail("commit not in T + 1");
    expect_equal("old epoch count holds the fire-cycle ray", m_inflight[c][e], 1);
    ray_events(.retire_ctx(c), .retire_epoch(e));
    idle(1);
  endtask

  // Sequence numbers wrap at 16 bits
  task automatic check_sequence_wrap();
    int c = 1;
    int start;
    logic [31:0] data;
    $display("[ctx] sequence numbers across the 16-bit wrap");
    read_reg(creg(c, 8'h68), data);
    start = int'(data);
    for (int i = start; i < 32'h1_0001; i++) write_reg(creg(c, 8'h60), 32'h1);
    idle(2);
    expect_read(creg(c, 8'h68), 32'h0001);
    expect_read(creg(c, 8'h6c), 32'h0000);
    write_reg(creg(c, 8'h60), 32'h1);
    idle(2);
    expect_read(creg(c, 8'h68), 32'h0002);
    expect_read(creg(c, 8'h6c), 32'h0001);
    write_reg(12'h020, 32'h0000_0f00);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------------------------

  bit traffic_on = 0;

  always @(negedge clk) begin
    if (traffic_on && rst_n) begin
      int c;
      int e;
      clear_events();
      if ($urandom_range(0, 2) == 0) begin
        c = $urandom_range(0, CTXS - 1);
        evt.accept_valid = 1;
        evt.accept_ctx = 2'(c);
        evt.accept_epoch = m_epoch[c];
      end
      if ($urandom_range(0, 2) == 0) begin
        c = $urandom_range(0, CTXS - 1);
        e = $urandom_range(0, 1);
        if (m_inflight[c][e] > 0) begin
          evt.retire_valid = 1;
          evt.retire_ctx   = 2'(c);
          evt.retire_epoch = e[0];
        end
      end
      if ($urandom_range(0, 7) == 0) begin
        int room;
        c = $urandom_range(0, CTXS - 1);
        e = $urandom_range(0, 1);
        room = m_inflight[c][e];
        if (evt.retire_valid && evt.retire_ctx == c && evt.retire_epoch == e) room--;
        if (room > 0) begin
          evt.publish_valid = 1;
          evt.publish_ctx   = 2'(c);
          evt.publish_epoch = e[0];
          evt.publish_count = 5'($urandom_range(1, room > 16 ? 16 : room));
        end
      end
      if ($urandom_range(0, 31) == 0)
        fault_event(1, $urandom_range(0, 3), FAULT_FILL, AXI_SLVERR, 40'($urandom()));
      if ($urandom_range(0, 31) == 0)
        fault_event(0, $urandom_range(0, 3), FAULT_SPILL, AXI_DECERR, 40'($urandom()));
      evt.perf_packet = $urandom_range(0, 1);
      evt.perf_cache_hit = $urandom_range(0, 1);
      evt.perf_intake_stall = $urandom_range(0, 1);
      evt.flush_busy = 4'($urandom_range(0, 15));
    end
  end

  task automatic random_accesses(input int count);
    logic [31:0] data;
    bit error;
    logic [11:0] addr;
    int pick;
    for (int i = 0; i < count; i++) begin
      pick = $urandom_range(0, 9);
      addr = 12'($urandom_range(0, 12'h53f)) & 12'hffc;
      if (pick < 4) begin
        apb(0, addr, '0, '0, data, error);
      end else if (pick < 6) begin
        addr = creg($urandom_range(0, 3), 8'h60);
        apb(1, addr, 32'($urandom_range(0, 7)), 4'hf, data, error);
      end else if (pick < 8) begin
        addr = creg($urandom_range(0, 3), 8'(4 * $urandom_range(0, 12)));
        apb(1, addr, $urandom(), 4'($urandom()), data, error);
      end else begin
        apb(1, addr, $urandom(), 4'($urandom()), data, error);
      end
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 4));
    end
  endtask

  task automatic check_random(input int count);
    $display("[ctx] random traffic, %0d accesses", count);
    traffic_on = 1;
    random_accesses(count);
    // Stop and clear in the same time step, whichever order the driver runs in
    traffic_on = 0;
    clear_events();
    evt.flush_busy = '0;
  endtask

  task automatic check_reset_in_traffic();
    logic [31:0] data;
    $display("[ctx] reset in mid-traffic");
    traffic_on = 1;
    random_accesses(40);
    traffic_on = 0;
    clear_events();
    for (int c = 0; c < CTXS; c++) set_ring_pointers(c, 0, 0);
    do_reset(12);
    read_reg(creg(2, 8'h64), data);
    expect_equal("STATUS after reset", data, 32'h10);
    check_reset_values();
  endtask

  // Register header, dumped by a C program built from it, against the map above
  task automatic check_header();
    string path;
    int fd;
    int fields;
    int lines;
    string scope;
    logic [31:0] offset;
    logic [31:0] header_mask;
    int has_reset;
    logic [31:0] header_reset;
    bit is_context;
    int c;
    kind_e kind;
    logic [31:0] reset_value;
    logic [31:0] mask;
    int mapped_count;
    if (!$value$plusargs("regs=%s", path)) begin
      $display("[ctx] register header: no dump given, not checked in this run");
      return;
    end
    $display("[ctx] register header against the map");
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open header dump %s", path));
      return;
    end
    lines = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%s", scope);
      if (fields != 1) break;
      checks++;
      if (scope == "g" || scope == "c") begin
        fields = $fscanf(fd, "%h %h %d %h", offset, header_mask, has_reset, header_reset);
        if (fields != 4) fail("unreadable header dump line");
        if (scope == "c") offset = offset + 12'h100;
        lines++;
        if (!decode(12'(offset), is_context, c, kind, reset_value, mask)) begin
          fail($sformatf("header names unmapped offset 0x%03h", offset));
        end else begin
          if (header_mask != 0 && header_mask !== mask) begin
            fail($sformatf("header bits 0x%08h at 0x%03h, map has 0x%08h", header_mask, offset, mask
                 ));
          end
          if (has_reset != 0 && header_reset !== reset_value) begin
            fail($sformatf(
                 "header reset 0x%08h at 0x%03h, map has 0x%08h", header_reset, offset, reset_value
                 ));
          end
        end
      end else if (scope == "b" || scope == "h") begin
        int build_index;
        fields = $fscanf(fd, "%d %h", build_index, header_reset);
        if (fields != 2) fail("unreadable header dump line");
        if (build_index == BUILD_SEL) begin
          if (scope == "b" && header_reset !== build_reset()) fail("header BUILD value differs");
          if (scope == "h" && header_reset !== hwm_reset()) fail("header STORE_HWM reset differs");
        end
      end else if (scope == "p") begin
        fields = $fscanf(fd, "%d %h", c, offset);
        if (fields != 2) fail("unreadable header dump line");
        if (offset !== 32'(12'h160 + 12'h100 * c))
          fail($sformatf("header places context %0d wrongly", c));
      end else begin
        fail($sformatf("unknown header dump line '%s'", scope));
      end
    end
    $fclose(fd);

    // Every mapped register appears once
    mapped_count = 0;
    for (int a = 0; a < 12'h200; a += 4) begin
      if (decode(12'(a), is_context, c, kind, reset_value, mask)) mapped_count++;
    end
    checks++;
    if (lines != mapped_count)
      fail($sformatf("header lists %0d registers, map has %0d", lines, mapped_count));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("[ctx] build %0d, first draw 0x%08h", BUILD_SEL, $urandom());
    clear_events();
    evt.flush_busy = '0;
    evt.store_init_done = 0;
    for (int c = 0; c < CTXS; c++) set_ring_pointers(c, 0, 0);
    for (int c = 0; c < CTXS; c++) begin
      commits_seen[c] = 0;
      last_commit_cycle[c] = -1;
      last_flush_cycle[c] = -1;
      last_retire_cycle[c] = -1;
    end

    check_header();
    check_reset_and_init();
    check_reset_values();
    check_access_types();
    check_unmapped();
    check_commit_timing();
    check_commit_held();
    check_abort();
    check_flush();
    check_ring();
    check_faults();
    check_counters();
    check_retire_clear_race();
    check_accept_in_fire_cycle();
    check_sequence_wrap();
    check_random(3000);
    check_reset_in_traffic();
    check_random(500);

    idle(5);
    $display("[ctx] commits since the last reset: %0d %0d %0d %0d", commits_seen[0],
             commits_seen[1], commits_seen[2], commits_seen[3]);
    $display("[ctx] %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS bhr_ctx_tb");
    else $fatal(1, "FAIL bhr_ctx_tb");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
