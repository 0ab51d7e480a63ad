// Top-level testbench
// verilator lint_off UNUSEDSIGNAL
// Records are read whole and used in part.
module tb_top;

  import bhr_pkg::*;
  import bhr_model_pkg::*;
  import bhr_bfm_pkg::*;

  parameter int BUILD_SEL = 0;
  localparam build_e BUILD = build_e'(BUILD_SEL);
  localparam logic SORT = (BUILD == BUILD_SORT);
  localparam int STORE_RAYS = store_depth(BUILD);
  localparam int BINS = num_bins(BUILD);
  localparam int INIT_LIMIT = SORT ? 2100 : 1100;
  localparam int AGE_SLACK = 40;
  localparam int COMMIT_FIRST_RAY_LIMIT = 8;
  localparam int RESET_MIN_CYCLES = 10;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam int NUM_SHADOW = 17;
  localparam addr_t RING_AREA = 40'h20_0000_0000;
  localparam addr_t RING_AREA_STRIDE = 40'h00_1000_0000;
  localparam addr_t SPILL_AREA = 40'h60_0000_0000;

  // ---------------------------------------------------------------------------
  // Clock, reset and the block
  // ---------------------------------------------------------------------------

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic ray_valid;
  logic ray_ready;
  logic [RAY_W-1:0] ray_data;
  logic hit_valid;
  logic hit_ready;
  logic [HIT_W-1:0] hit_data;
  logic cand_valid;
  logic cand_ready;
  logic [CAND_W-1:0] cand_data;
  logic verdict_valid;
  logic verdict_ready;
  logic [VERDICT_W-1:0] verdict_data;
  logic irq;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  // A synthesized netlist has the build fixed and no hierarchy to probe
`ifdef BHR_NETLIST
  localparam bit NETLIST = 1'b1;

  bhr_top u_dut (
`else
  localparam bit NETLIST = 1'b0;

  bhr_top #(
      .BUILD(BUILD)
  ) u_dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .ray_valid(ray_valid),
      .ray_ready(ray_ready),
      .ray_data(ray_data),
      .hit_valid(hit_valid),
      .hit_ready(hit_ready),
      .hit_data(hit_data),
      .cand_valid(cand_valid),
      .cand_ready(cand_ready),
      .cand_data(cand_data),
      .verdict_valid(verdict_valid),
      .verdict_ready(verdict_ready),
      .verdict_data(verdict_data),
      .irq(irq),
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
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  bhr_reset_mark #(
      .NAME("tb_top")
  ) u_reset_mark (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bhr_ray_bfm u_ray (
      .clk(clk),
      .rst_n(rst_n),
      .ray_valid(ray_valid),
      .ray_ready(ray_ready),
      .ray_data(ray_data)
  );

  bhr_hit_sink u_sink (
      .clk(clk),
      .rst_n(rst_n),
      .hit_valid(hit_valid),
      .hit_ready(hit_ready),
      .hit_data(hit_data),
      .cand_valid(cand_valid),
      .cand_ready(cand_ready),
      .cand_data(cand_data),
      .verdict_valid(verdict_valid),
      .verdict_ready(verdict_ready),
      .verdict_data(verdict_data)
  );

  bhr_axi_mem_bfm u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  bhr_apb_bfm u_apb (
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
      .pslverr(pslverr)
  );

  // ---------------------------------------------------------------------------
  // Errors and the watchdog
  // ---------------------------------------------------------------------------

  typedef struct {
    ray_t ray;
    longint serial;
    longint accept_cycle;
    int seq;
    logic valid_ray;
    int bin;
    int list;
    logic written;
    logic must_fault;
    logic must_abort;
  } track_t;

  track_t live[logic [TAG_W-1:0]];
  logic [31:0] sw_rptr[NUM_CTX];

  string test_name;
  int errors = 0;
  int error_limit = 30;
  longint max_cycles = 3_000_000;
  longint stall_limit = 30_000;
  longint last_progress = 0;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= error_limit) begin
      $display("FAIL %s: stopped after %0d errors", test_name, errors);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void note(string text);
    $display("tb %s: cycle %0d: %s", test_name, cycle, text);
  endfunction

  // Stop when nothing moves for stall_limit cycles while work is open, or at max_cycles
  always @(posedge clk) begin
    if ((ray_valid && ray_ready) || (hit_valid && hit_ready) || (cand_valid && cand_ready) ||
        (verdict_valid && verdict_ready) || (m_axi_awvalid && m_axi_awready) ||
        (m_axi_wvalid && m_axi_wready) || (m_axi_arvalid && m_axi_arready) || m_axi_rvalid ||
        m_axi_bvalid || (psel && penable && pready) || !rst_n) begin
      last_progress <= cycle;
    end
    if (cycle > max_cycles) begin
      $display("FAIL %s: watchdog, %0d cycles exceeded", test_name, max_cycles);
      $fatal(1, "cycle limit");
    end
    if ((live.size() != 0) && (cycle - last_progress > stall_limit)) begin
      $display("FAIL %s: watchdog, no transfer on any port for %0d cycles with %0d rays open",
               test_name, stall_limit, live.size());
      $fatal(1, "hang");
    end
  end

  // ---------------------------------------------------------------------------
  // Reset and initialization rules at the ports
  // ---------------------------------------------------------------------------

  logic init_done = 1'b0;
  logic reset_seen = 1'b0;
  longint reset_release = 0;
  longint init_cycle = 0;
  int resets = 0;
  int reset_length = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      reset_release <= cycle + 1;
    end else if (!init_done && (cycle - reset_release > INIT_LIMIT + 100)) begin
      $display("FAIL %s: watchdog, initialization still running %0d cycles after reset", test_name,
               cycle - reset_release);
      $fatal(1, "no end of initialization");
    end else if (!init_done && ray_ready) begin
      init_done  <= 1'b1;
      init_cycle <= cycle;
      if (cycle - reset_release > INIT_LIMIT) begin
        fail($sformatf("initialization took %0d cycles", cycle - reset_release));
      end
    end
    // initialization ends in the cycle in which ray_ready first rises; the first edge of a
    // synchronous reset is the one that clears the outputs
    reset_seen <= !rst_n;
    // Compare with 0 by identity, so that an unknown control in reset fails as a high one does
    if ((!rst_n && reset_seen) || (rst_n && !init_done && !ray_ready)) begin
      if (ray_ready !== 1'b0) fail($sformatf("ray_ready %b in reset", ray_ready));
      if (verdict_ready !== 1'b0)
        fail($sformatf("verdict_ready %b in reset or initialization", verdict_ready));
      if (pready !== 1'b0) fail($sformatf("pready %b in reset or initialization", pready));
      if (hit_valid !== 1'b0) fail($sformatf("hit_valid %b in reset or initialization", hit_valid));
      if (cand_valid !== 1'b0)
        fail($sformatf("cand_valid %b in reset or initialization", cand_valid));
      if (irq !== 1'b0) fail($sformatf("irq %b in reset or initialization", irq));
      if ({m_axi_awvalid, m_axi_wvalid, m_axi_arvalid} !== 3'b000)
        fail($sformatf("AXI valid %b%b%b in reset or initialization", m_axi_awvalid, m_axi_wvalid,
                       m_axi_arvalid));
      if ({m_axi_rready, m_axi_bready} !== 2'b00)
        fail($sformatf("AXI rready %b or bready %b in reset or initialization", m_axi_rready,
                       m_axi_bready));
    end
    // Count every reset against the specification's minimum length
    if (!rst_n) begin
      reset_length <= reset_length + 1;
    end else begin
      if ((reset_length != 0) && (reset_length < RESET_MIN_CYCLES)) begin
        fail($sformatf("rst_n held low for %0d cycles, the minimum is %0d", reset_length,
                       RESET_MIN_CYCLES));
      end
      reset_length <= 0;
    end

    // Every transfer control and pslverr must be known in each cycle after a reset ends. A netlist
    // started from unknown values shows here whether its reset reaches every output.
    if (rst_n && $isunknown(
            {
              ray_ready,
              hit_valid,
              cand_valid,
              verdict_ready,
              irq,
              pready,
              pslverr,
              m_axi_awvalid,
              m_axi_wvalid,
              m_axi_bready,
              m_axi_arvalid,
              m_axi_rready
            }
        )) begin
      fail($sformatf(
           "control output unknown after reset: ray_ready %b hit_valid %b cand_valid %b verdict_ready %b irq %b pready %b pslverr %b awvalid %b wvalid %b bready %b arvalid %b rready %b",
           ray_ready, hit_valid, cand_valid, verdict_ready, irq, pready, pslverr, m_axi_awvalid,
           m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready));
    end
    if (SORT && rst_n) begin
      if (cand_valid) fail("cand_valid in the sort-only build");
      if (verdict_ready) fail("verdict_ready in the sort-only build");
      if (m_axi_arvalid) fail("AXI read in the sort-only build");
    end
  end

  // ---------------------------------------------------------------------------
  // Software copy of the registers
  // ---------------------------------------------------------------------------

  logic [31:0] shadow[NUM_CTX][NUM_SHADOW];
  ctx_cfg_t cfg_hist[NUM_CTX][$];
  int cur_seq[NUM_CTX];
  longint seg_from[NUM_CTX][$];
  int seg_seq[NUM_CTX][$];
  addr_t ring_base[NUM_CTX];
  int ring_log2[NUM_CTX];
  logic [31:0] ring_mark[NUM_CTX];
  longint commit_cycle[NUM_CTX][$];
  longint abort_from[NUM_CTX][$];
  longint abort_to[NUM_CTX][$];

  function automatic logic [31:0] shadow_reset(int index);
    case (index)
      3, 4, 5: return FP_ONE;
      6: return 32'h444;
      7: return 32'h1f_ffff;
      8: return 32'h600;
      10: return 32'h400;
      default: return 32'h0;
    endcase
  endfunction

  function automatic ctx_cfg_t shadow_cfg(int ctx);
    return cfg_from_regs(
        shadow[ctx][0],
        shadow[ctx][1],
        shadow[ctx][2],
        shadow[ctx][3],
        shadow[ctx][4],
        shadow[ctx][5],
        shadow[ctx][6],
        shadow[ctx][7],
        shadow[ctx][8],
        shadow[ctx][9],
        shadow[ctx][10],
        shadow[ctx][11],
        shadow[ctx][12]
    );
  endfunction

  // Registers after a reset: both banks take the shadow reset values
  function automatic void software_reset();
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int i = 0; i < NUM_SHADOW; i++) shadow[c][i] = shadow_reset(i);
      cfg_hist[c].delete();
      cfg_hist[c].push_back(shadow_cfg(c));
      cur_seq[c] = 0;
      seg_from[c].delete();
      seg_seq[c].delete();
      seg_from[c].push_back(0);
      seg_seq[c].push_back(0);
      ring_base[c] = '0;
      ring_log2[c] = 0;
      ring_mark[c] = '0;
      commit_cycle[c].delete();
      abort_from[c].delete();
      abort_to[c].delete();
    end
  endfunction

  function automatic logic [APB_ADDR_W-1:0] creg(int ctx, logic [7:0] offset);
    return u_apb.ctx_reg(ctx, offset);
  endfunction

  function automatic int seq_at(int ctx, longint when);
    int seq;
    seq = seg_seq[ctx][0];
    for (int i = 0; i < seg_from[ctx].size(); i++)
    if (seg_from[ctx][i] <= when) seq = seg_seq[ctx][i];
    return seq;
  endfunction

  task automatic set_shadow(int ctx, logic [7:0] offset, logic [31:0] value);
    u_apb.write(creg(ctx, offset), value);
    shadow[ctx][offset/4] = value;
  endtask

  task automatic read_reg(logic [APB_ADDR_W-1:0] addr, output logic [31:0] value);
    u_apb.read(addr, value);
  endtask

  function automatic logic [31:0] fp_bits(real value);
    return sf_from_real(value);
  endfunction

  // Hash set-up of one context: scene box, grid, bin range, release and age
  task automatic set_hash(int ctx, real low, real extent, int grid, int bin_base, int bin_log2,
                          logic threshold16, logic bypass, int age_limit,
                          logic [20:0] hash_mask = '1);
    for (int axis = 0; axis < 3; axis++) begin
      set_shadow(ctx, 8'(CREG_SCENE_MIN_X + 4 * axis), fp_bits(low));
      set_shadow(ctx, 8'(CREG_RCP_EXT_X + 4 * axis), fp_bits(1.0 / extent));
    end
    set_shadow(ctx, CREG_GRID, {21'b0, 3'(grid), 1'b0, 3'(grid), 1'b0, 3'(grid)});
    set_shadow(ctx, CREG_HASH_MASK, {11'b0, hash_mask});
    set_shadow(ctx, CREG_BIN_RANGE, {21'b0, 3'(bin_log2), 8'(bin_base)});
    set_shadow(ctx, CREG_RELEASE, {30'b0, bypass, threshold16});
    set_shadow(ctx, CREG_AGE_LIMIT, 32'(age_limit));
  endtask

  task automatic set_ring(int ctx, int log2_entries, int watermark);
    addr_t base;
    base = RING_AREA + RING_AREA_STRIDE * addr_t'(ctx);
    set_shadow(ctx, CREG_RING_BASE_LO, base[31:0]);
    set_shadow(ctx, CREG_RING_BASE_HI, {24'b0, base[39:32]});
    set_shadow(ctx, CREG_RING_SIZE, 32'(log2_entries));
    set_shadow(ctx, CREG_RING_WATERMARK, 32'(watermark));
  endtask

  task automatic set_root(int ctx, addr_t root);
    set_shadow(ctx, CREG_TLAS_ROOT_LO, root[31:0]);
    set_shadow(ctx, CREG_TLAS_ROOT_HI, {24'b0, root[39:32]});
  endtask

  // Record a commit that fires at fire_cycle; rays from fire_cycle + 1 on carry the new epoch
  function automatic void commit_fired(int ctx, longint fire_cycle);
    addr_t base;
    cur_seq[ctx]++;
    cfg_hist[ctx].push_back(shadow_cfg(ctx));
    seg_from[ctx].push_back(fire_cycle + 1);
    seg_seq[ctx].push_back(cur_seq[ctx]);
    commit_cycle[ctx].push_back(fire_cycle);
    base = {shadow[ctx][14][7:0], shadow[ctx][13]};
    ring_base[ctx] = {base[ADDR_W-1:RING_ENTRY_OFFSET_W], 10'b0};
    ring_log2[ctx] = int'(shadow[ctx][15][4:0]);
    ring_mark[ctx] = shadow[ctx][16];
  endfunction

  // Commit that is free to fire: the other bank holds no ray, so it fires in the cycle after
  // the write and rays from two cycles after the write carry the new epoch
  task automatic commit_now(int ctx, output longint done);
    logic [31:0] inflight;
    logic [31:0] status;
    read_reg(creg(ctx, cur_seq[ctx][0] ? CREG_INFLIGHT0 : CREG_INFLIGHT1), inflight);
    read_reg(creg(ctx, CREG_STATUS), status);
    if ((inflight != 0) || status[STATUS_COMMIT_PENDING] || status[STATUS_ABORT_BUSY]) begin
      fail($sformatf(
           "context %0d commit is not free to fire (other bank %0d rays, status %h)",
           ctx,
           inflight,
           status
           ));
    end
    if (({shadow[ctx][14][7:0], shadow[ctx][13][31:10], 10'b0} != ring_base[ctx]) ||
        (int'(shadow[ctx][15][4:0]) != ring_log2[ctx])) begin
      read_reg(creg(ctx, cur_seq[ctx][0] ? CREG_INFLIGHT1 : CREG_INFLIGHT0), inflight);
      if ((inflight != 0) || !status[STATUS_RING_EMPTY]) begin
        fail($sformatf("context %0d commit changes the ring but the context is not idle", ctx));
      end
    end
    u_apb.write_timed(creg(ctx, CREG_CMD), 32'h1 << CMD_COMMIT, done);
    commit_fired(ctx, done + 1);
  endtask

  // Commit that may be held: the context's rays wait until it has fired
  task automatic commit_held(int ctx, int poll_gap = 20);
    logic [31:0] status;
    longint done;
    u_ray.hold[ctx] = 1'b1;
    while (u_ray.presenting(ctx)) @(posedge clk);
    u_apb.write_timed(creg(ctx, CREG_CMD), 32'h1 << CMD_COMMIT, done);
    do begin
      repeat (poll_gap) @(posedge clk);
      read_reg(creg(ctx, CREG_STATUS), status);
    end while (status[STATUS_COMMIT_PENDING]);
    commit_fired(ctx, u_apb.done_cycle);
    if (status[STATUS_EPOCH] != cur_seq[ctx][0])
      fail($sformatf("context %0d EPOCH did not flip", ctx));
    u_ray.hold[ctx] = 1'b0;
  endtask

  task automatic check_epoch_regs(int ctx);
    logic [31:0] value;
    read_reg(creg(ctx, CREG_EPOCH_SEQ), value);
    if (value[15:0] != 16'(cur_seq[ctx])) begin
      fail($sformatf("context %0d EPOCH_SEQ %0d, expected %0d", ctx, value[15:0], cur_seq[ctx]));
    end
    read_reg(creg(ctx, CREG_STATUS), value);
    if (value[STATUS_EPOCH] != cur_seq[ctx][0])
      fail($sformatf("context %0d STATUS.EPOCH differs", ctx));
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  longint serial_next = 0;
  longint list_wait[int][$];
  int list_sizes[int][$];
  longint list_write_from[int][$];
  longint list_write_to[int][$];
  logic dropped[longint];
  longint first_of_seq[int];
  longint first_after_reset = NEVER;

  // Counts
  longint accepted;
  longint accepted_valid;
  longint published;
  longint written_rays;
  longint ring_entries;
  longint results_total;
  longint status_count[8];
  longint candidates;
  longint cancelled;
  longint in_block;
  longint age_max;
  longint age_excess_max = -1_000_000;
  longint age_packets;
  longint w_beat_cycles[$];
  longint packets_written[NUM_CTX];
  longint ring_errors[NUM_CTX];
  logic check_age = 1'b0;
  logic fault_allowed = 1'b0;
  logic overflow_allowed = 1'b0;
  logic [NUM_CTX-1:0] fault_ctx_mask = '1;
  longint last_result_cycle[NUM_CTX];
  logic must_hit[logic [TAG_W-1:0]];
  logic tag_cancelled[logic [TAG_W-1:0]];
  logic tag_returned[logic [TAG_W-1:0]];
  logic bank_faults[int];
  int fill_error_victims[int];
  logic stack_error_claimed[int];
  longint stall_by_ctx[NUM_CTX];
  longint cand_cycle[logic [TAG_W-1:0]];
  longint abort_watch[logic [TAG_W-1:0]];
  longint abort_latency_max;
  int abort_watched;
  longint leave_watch[logic [TAG_W-1:0]];
  longint leave_accept[logic [TAG_W-1:0]];

  // Model of the full build
  bhr_scene scene;
  bhr_model_tracer tracer;
  bhr_verdict_policy policy;
  bhr_model_result traced[logic [TAG_W-1:0]];
  bhr_model_result aborted_model[logic [TAG_W-1:0]];
  logic aborted_tags[logic [TAG_W-1:0]];
  longint hits_checked;
  longint cands_checked;

  // Lines that the accepted rays may read, checked against the line reads while line_check is set
  logic line_check = 1'b0;
  logic lines_allowed[line_ptr_t];
  logic [7:0] lines_ray_masks;

  function automatic int list_key(int ctx, int seq, int bin);
    return ((ctx * 65536) + (seq % 65536)) * 256 + bin;
  endfunction

  // In the sort-only build bits 321:290 are user bits, which the input checks never see
  function automatic logic intake_valid(ray_t ray);
    ray_t checked;
    checked = ray;
    if (SORT) checked.ray_time = FP_POS_ZERO;
    return ray_is_valid(checked);
  endfunction

  // Intake: every accepted ray is tracked by tag until its one outcome
  function automatic void accept_ray(ray_t ray);
    track_t entry;
    if (live.exists(ray.tag)) fail($sformatf("tag %h accepted while outstanding", ray.tag));
    tag_cancelled.delete(ray.tag);
    tag_returned.delete(ray.tag);
    entry.ray = ray;
    entry.serial = serial_next++;
    entry.accept_cycle = cycle;
    entry.seq = seq_at(ray.ctx, cycle);
    entry.valid_ray = intake_valid(ray);
    entry.bin = entry.valid_ray ? int'(ray_bin(ray, cfg_hist[ray.ctx][entry.seq], BUILD)) : -1;
    entry.list = entry.valid_ray ? list_key(ray.ctx, entry.seq, entry.bin) : -1;
    entry.written = 1'b0;
    entry.must_fault = 1'b0;
    entry.must_abort = 1'b0;
    for (int i = 0; i < abort_from[ray.ctx].size(); i++) begin
      if ((abort_to[ray.ctx][i] == NEVER) && (cycle >= abort_from[ray.ctx][i] + 2) &&
          entry.valid_ray) begin
        entry.must_abort = 1'b1;
      end
    end
    live[ray.tag] = entry;
    if (line_check && entry.valid_ray) note_lines(model_of(ray.tag));
    if (leave_watch.exists(ray.tag)) leave_accept[ray.tag] = cycle;
    if (!first_of_seq.exists(int'(ray.ctx) * 65536 + entry.seq)) begin
      first_of_seq[int'(ray.ctx)*65536+entry.seq] = cycle;
    end
    if (first_after_reset == NEVER) first_after_reset = cycle;
    if (entry.valid_ray) begin
      list_wait[entry.list].push_back(entry.serial);
      accepted_valid++;
      in_block++;
    end
    accepted++;
  endfunction

  function automatic logic in_abort(int ctx, longint accept_cycle, longint result_cycle);
    for (int i = 0; i < abort_from[ctx].size(); i++) begin
      if ((abort_from[ctx][i] <= result_cycle) && (accept_cycle <= abort_to[ctx][i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic error_between(longint from, longint to, int id_low, int id_high);
    foreach (u_mem.injected[i]) begin
      if ((u_mem.injected[i].cycle >= from) && (u_mem.injected[i].cycle <= to) &&
          (int'(u_mem.injected[i].id) >= id_low) && (int'(u_mem.injected[i].id) <= id_high)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A FAULT of the full build must have a cause that the ray can meet. A failed line read ends
  // only rays whose traversal may read that line, and only while they are in the block. A spill or
  // refill error ends at most one ray, which must be able to fill its stack, and the ports do not
  // show its slot, so each such FAULT takes one error of its own from the time the ray was open.
  // Results come in the order of their end, so taking the earliest free error is a matching
  // whenever one exists.
  function automatic logic fault_explained(logic [TAG_W-1:0] tag, track_t entry, longint when,
                                           output string why);
    bhr_model_result model;
    axi_error_t error;
    logic fill;
    int id;
    why = "";
    if (!fault_allowed && !overflow_allowed) return 1'b0;
    model = model_of(tag);

    // match failed line reads of the ray's own lines
    fill = 1'b0;
    if (fault_allowed && fault_ctx_mask[entry.ray.ctx]) begin
      foreach (u_mem.injected[i]) begin
        error = u_mem.injected[i];
        id = int'(error.id);
        if (error.on_write || (id >= NUM_MSHR)) continue;
        if ((error.cycle < entry.accept_cycle) || (error.cycle > when)) continue;
        if (!model.lines.exists(line_ptr_t'(error.addr >> LINE_OFFSET_W))) continue;
        fill_error_victims[i]++;
        fill = 1'b1;
      end
    end
    if (fill) return 1'b1;

    // take a spill or refill error
    if (model.stack_bound <= STACK_DEPTH) begin
      why = $sformatf(
          "no failed read of its %0d lines while it was open, and its stack holds at most %0d entries",
          model.lines.size(),
          model.stack_bound
      );
      return 1'b0;
    end
    if (overflow_allowed) return 1'b1;
    if (fault_allowed && fault_ctx_mask[entry.ray.ctx]) begin
      foreach (u_mem.injected[i]) begin
        error = u_mem.injected[i];
        id = int'(error.id);
        if (stack_error_claimed.exists(i)) continue;
        if ((error.cycle < entry.accept_cycle) || (error.cycle > when)) continue;
        if (error.on_write ? ((id < AXI_WID_SPILL_BASE) ||
                              (id >= AXI_WID_SPILL_BASE + NUM_SPILL_IDS)) :
            ((id < AXI_RID_REFILL_BASE) || (id >= AXI_RID_REFILL_BASE + NUM_REFILL_IDS))) begin
          continue;
        end
        stack_error_claimed[i] = 1'b1;
        return 1'b1;
      end
    end
    why = "no failed read of its lines and no spill or refill error left for it while it was open";
    return 1'b0;
  endfunction

  // Every failed line read since index first must have ended at least one ray that may read it
  function automatic void check_fill_victims(int first);
    int fills;
    fills = 0;
    for (int i = first; i < u_mem.injected.size(); i++) begin
      if (u_mem.injected[i].on_write || (int'(u_mem.injected[i].id) >= NUM_MSHR)) continue;
      fills++;
      if (!fill_error_victims.exists(i)) begin
        fail($sformatf(
             "line read of %h failed with %s at cycle %0d and no ray that may read it returned FAULT",
             u_mem.injected[i].addr,
             u_mem.injected[i].resp.name(),
             u_mem.injected[i].cycle
             ));
      end
    end
    note($sformatf(
         "%0d failed line reads since error %0d, each checked for a FAULT of a ray that may read it",
         fills,
         first
         ));
  endfunction

  function automatic void finish_ray(logic [TAG_W-1:0] tag);
    live.delete(tag);
    traced.delete(tag);
    cand_cycle.delete(tag);
    tag_returned[tag] = 1'b1;
    u_ray.release_tag(tag);
  endfunction

  // A candidate queued before an abort may still be presented after its ray returned ABORTED, so
  // the tag of an aborted ray stays out of use, with its model result, until the end of the test
  function automatic void keep_aborted(logic [TAG_W-1:0] tag);
    if (!SORT) aborted_model[tag] = model_of(tag);
    live.delete(tag);
    traced.delete(tag);
    cand_cycle.delete(tag);
    tag_returned[tag] = 1'b1;
    aborted_tags[tag] = 1'b1;
  endfunction

  function automatic void release_aborted();
    foreach (aborted_tags[tag]) u_ray.release_tag(tag);
    aborted_tags.delete();
    aborted_model.delete();
  endfunction

  function automatic bhr_model_result model_of(logic [TAG_W-1:0] tag);
    track_t entry;
    if (!traced.exists(tag)) begin
      entry = live[tag];
      traced[tag] = tracer.trace(entry.ray, cfg_hist[entry.ray.ctx][entry.seq].tlas_root);
    end
    return traced[tag];
  endfunction

  // One result from the hit port
  function automatic void check_result(hit_t hit, longint when);
    track_t entry;
    logic fields_zero;
    logic allowed;
    string why;
    bhr_model_result model;

    results_total++;
    status_count[hit.status]++;
    if (!live.exists(hit.tag)) begin
      fail($sformatf(
           "result %h for tag %h, which is not outstanding%s",
           hit,
           hit.tag,
           tag_cancelled.exists(
               hit.tag
           ) ? " (cancelled by a reset)" : tag_returned.exists(
               hit.tag
           ) ? " (its result came already)" : ""
           ));
      return;
    end
    entry = live[hit.tag];
    if (hit.ctx != entry.ray.ctx)
      fail($sformatf("tag %h result context %0d, ray context %0d", hit.tag, hit.ctx, entry.ray.ctx
           ));
    if (hit.epoch != entry.seq[0])
      fail($sformatf("tag %h result epoch %0d, expected %0d", hit.tag, hit.epoch, entry.seq[0]));
    if (hit.rsvd != '0) fail($sformatf("tag %h result reserved bits %h", hit.tag, hit.rsvd));
    fields_zero = (hit.t == '0) && (hit.u == '0) && (hit.v == '0) && (hit.prim_id == '0) &&
        !hit.front_face && (hit.inst_id == INST_NONE);
    if ((hit.status != ST_HIT) && !fields_zero) begin
      fail($sformatf("tag %h status %0d with nonzero hit fields %h", hit.tag, hit.status, hit));
    end

    // the statuses this ray may end with
    allowed = 1'b0;
    why = "";
    case (hit.status)
      ST_INVALID: allowed = !entry.valid_ray;
      ST_ABORTED: allowed = in_abort(entry.ray.ctx, entry.accept_cycle, when);
      ST_FAULT: begin
        if (SORT) begin
          // the failed entry may have been written before this ray arrived, when the ray sat in
          // a later entry that was still in flight
          allowed = entry.written && error_between(
              0,
              when,
              AXI_WID_PACKET_BASE + int'(entry.ray.ctx),
              AXI_WID_PACKET_BASE + int'(entry.ray.ctx)
          );
        end else if (entry.valid_ray) begin
          allowed = fault_explained(hit.tag, entry, when, why) ||
              bank_faults.exists(int'(entry.ray.ctx) * 65536 + entry.seq);
        end
      end
      ST_HIT, ST_MISS: begin
        if (!SORT && entry.valid_ray) begin
          model   = model_of(hit.tag);
          allowed = model.allows(hit, why);
          hits_checked++;
        end
      end
      default: allowed = 1'b0;
    endcase
    if (!allowed) begin
      fail($sformatf(
           "tag %h (context %0d, accepted cycle %0d) returned status %0d %s%s",
           hit.tag,
           entry.ray.ctx,
           entry.accept_cycle,
           hit.status,
           why == "" ? "" : ": ",
           why
           ));
    end
    if (entry.must_fault && (hit.status != ST_FAULT)) begin
      fail($sformatf(
           "tag %h was in a failed ring entry but returned status %0d", hit.tag, hit.status));
    end
    if (entry.must_abort && (hit.status != ST_ABORTED)) begin
      fail($sformatf("tag %h accepted during an abort returned status %0d", hit.tag, hit.status));
    end
    if (!SORT && entry.valid_ray && bank_faults.exists(int'(entry.ray.ctx) * 65536 + entry.seq) &&
        (hit.status != ST_FAULT) && (hit.status != ST_ABORTED)) begin
      fail($sformatf(
           "tag %h of a bank whose root always fails returned status %0d", hit.tag, hit.status));
    end

    if (!SORT && line_check) motion_result(hit, entry, when);
    if (leave_watch.exists(hit.tag)) leave_watch[hit.tag] = when;
    last_result_cycle[hit.ctx] = when;

    // a ray that waited for a verdict when its context was aborted returns ABORTED in bounded time
    if (abort_watch.exists(hit.tag)) begin
      if (hit.status != ST_ABORTED) begin
        fail($sformatf(
             "tag %h waited for a verdict at the abort but returned status %0d", hit.tag, hit.status
             ));
      end
      if (when - abort_watch[hit.tag] > abort_latency_max) begin
        abort_latency_max = when - abort_watch[hit.tag];
      end
      abort_watched++;
      abort_watch.delete(hit.tag);
    end

    if (must_hit.exists(hit.tag)) begin
      if (hit.status != ST_HIT)
        fail($sformatf(
             "ray tag %h aimed at a shared edge or vertex returned status %0d", hit.tag, hit.status
             ));
      must_hit.delete(hit.tag);
    end
    if (entry.valid_ray && !entry.written) begin
      in_block--;
      dropped[entry.serial] = 1'b1;
    end
    if ((hit.status == ST_ABORTED) && !SORT && entry.valid_ray) keep_aborted(hit.tag);
    else finish_ray(hit.tag);
  endfunction

  // One candidate: the ray must be open and the candidate one it can present
  function automatic void check_candidate(cand_t cand);
    bhr_model_result model;
    candidates++;
    if (aborted_model.exists(cand.tag)) begin
      model = aborted_model[cand.tag];
    end else if (!live.exists(cand.tag)) begin
      fail($sformatf("candidate for tag %h, which is not outstanding", cand.tag));
      return;
    end else begin
      model = model_of(cand.tag);
      cand_cycle[cand.tag] = cycle;
    end
    if (!model.allows_candidate(cand)) begin
      fail($sformatf("candidate %h is not one that tag %h can present", cand, cand.tag));
    end
    cands_checked++;
  endfunction

  // Ray j of a ring entry sits in beats 1 + 3j to 3 + 3j
  function automatic ray_t entry_ray(logic [AXI_DATA_W-1:0] beats[$], int index);
    return {beats[3+3*index], beats[2+3*index], beats[1+3*index]};
  endfunction

  // A ring entry write: shape, header, and the rays as the next of their lists
  function automatic void check_ring_write(axi_write_t burst);
    ring_hdr_t header;
    int ctx;
    int count;
    int expected_index;
    ray_t ray;
    track_t entry;
    longint serial;
    longint first_accept;
    int list;
    addr_t expected_addr;

    ctx = int'(burst.id) - AXI_WID_PACKET_BASE;
    header = ring_hdr_t'(burst.data[0]);
    count = int'(header.count);
    ring_entries++;
    if (burst.resp != AXI_OKAY) ring_errors[ctx]++;
    if (int'(header.ctx) != ctx)
      fail($sformatf("ring entry on write ID %0d names context %0d", burst.id, header.ctx));
    if ((count < 1) || (count > PACKET_MAX)) begin
      fail($sformatf("ring entry of context %0d with count %0d", ctx, count));
      return;
    end
    if (burst.beats != 1 + RAY_BEATS * count) begin
      fail($sformatf("ring entry of %0d rays written in %0d beats", count, burst.beats));
      return;
    end
    if ((header.rsvd_b0 != '0) || (header.rsvd_b3 != '0) || (header.rsvd_hi != '0)) begin
      fail($sformatf("ring entry header reserved bytes nonzero: %h", header));
    end
    foreach (burst.strb[i]) if (burst.strb[i] != '1) fail("ring entry beat with partial strobes");
    expected_addr = ring_base[ctx] +
        addr_t'(RING_ENTRY_BYTES) * addr_t'(header.seq & ((32'h1 << ring_log2[ctx]) - 1));
    if (burst.addr != expected_addr) begin
      fail($sformatf(
           "ring entry seq %0d of context %0d at %h, expected %h",
           header.seq,
           ctx,
           burst.addr,
           expected_addr
           ));
    end
    if ((header.seq - sw_rptr[ctx]) >= (32'h1 << ring_log2[ctx])) begin
      fail($sformatf(
           "context %0d wrote entry %0d with RING_RPTR at %0d and %0d entries",
           ctx,
           header.seq,
           sw_rptr[ctx],
           32'h1 << ring_log2[ctx]
           ));
    end
    packets_written[ctx]++;

    // rays: live, unchanged, of this context and epoch, the next of their bin in arrival order
    first_accept = NEVER;
    for (int j = 0; j < count; j++) begin
      ray = entry_ray(burst.data, j);
      if (!live.exists(ray.tag)) begin
        fail($sformatf("ring entry ray %0d has tag %h, which is not outstanding", j, ray.tag));
        continue;
      end
      entry = live[ray.tag];
      if (ray != entry.ray)
        fail($sformatf("ring entry ray tag %h differs from the ray accepted", ray.tag));
      if (entry.written) fail($sformatf("tag %h written into a second ring entry", ray.tag));
      if (!entry.valid_ray)
        fail($sformatf("invalid ray tag %h written into a ring entry", ray.tag));
      if (int'(ray.ctx) != ctx)
        fail($sformatf("ring entry of context %0d holds a ray of context %0d", ctx, ray.ctx));
      if (header.epoch != entry.seq[0])
        fail($sformatf(
             "ring entry epoch %0d holds ray tag %h of epoch %0d",
             header.epoch,
             ray.tag,
             entry.seq[0]
             ));
      if (int'(header.bin) != entry.bin)
        fail($sformatf(
             "ring entry bin %0d holds ray tag %h of model bin %0d", header.bin, ray.tag, entry.bin
             ));
      if (entry.must_abort)
        fail($sformatf("tag %h accepted during an abort was written to the ring", ray.tag));
      list = entry.list;
      while ((list_wait[list].size() != 0) && dropped.exists(
          list_wait[list][0]
      )) begin
        dropped.delete(list_wait[list][0]);
        void'(list_wait[list].pop_front());
      end
      serial = (list_wait[list].size() != 0) ? list_wait[list][0] : -1;
      if (serial != entry.serial) begin
        fail($sformatf(
             "ring entry ray tag %h (arrival %0d) is not the next ray of its bin (arrival %0d)",
             ray.tag,
             entry.serial,
             serial
             ));
        for (int i = 0; i < list_wait[list].size(); i++) begin
          if (list_wait[list][i] == entry.serial) begin
            list_wait[list].delete(i);
            break;
          end
        end
      end else begin
        void'(list_wait[list].pop_front());
      end
      if (entry.accept_cycle < first_accept) first_accept = entry.accept_cycle;
      if (leave_watch.exists(ray.tag)) leave_watch[ray.tag] = burst.aw_cycle;
      entry.written = 1'b1;
      entry.must_fault = (burst.resp != AXI_OKAY);
      live[ray.tag] = entry;
      written_rays++;
      in_block--;
    end
    if (entry.list >= 0) begin
      list_sizes[entry.list].push_back(count);
      list_write_from[entry.list].push_back(burst.aw_cycle);
      list_write_to[entry.list].push_back(burst.last_cycle);
    end

    // age of the oldest ray when its packet is written; cycles in which the one write port carried
    // beats of other packets after the deadline are not the bin's
    age_packets++;
    if (burst.aw_cycle - first_accept > age_max) age_max = burst.aw_cycle - first_accept;
    if (check_age && (entry.seq < cfg_hist[ctx].size())) begin
      longint deadline;
      longint port_busy;
      deadline  = first_accept + longint'(cfg_hist[ctx][entry.seq].age_limit);
      port_busy = 0;
      foreach (w_beat_cycles[i]) begin
        if ((w_beat_cycles[i] >= deadline) && (w_beat_cycles[i] < burst.aw_cycle)) port_busy++;
      end
      if (burst.aw_cycle - deadline - port_busy > AGE_SLACK) begin
        fail($sformatf(
             "context %0d packet written %0d cycles after its first ray, limit %0d + %0d, write port busy %0d cycles after the deadline",
             ctx,
             burst.aw_cycle - first_accept,
             cfg_hist[ctx][entry.seq].age_limit,
             AGE_SLACK,
             port_busy
             ));
      end
      if (burst.aw_cycle - deadline - port_busy > age_excess_max) begin
        age_excess_max = burst.aw_cycle - deadline - port_busy;
      end
    end
  endfunction

  // Port monitors
  always @(posedge clk) begin
    hit_t  hit;
    cand_t cand;
    ray_t  presented;
    if (rst_n && m_axi_wvalid && m_axi_wready) w_beat_cycles.push_back(cycle);
    while ((w_beat_cycles.size() != 0) && (w_beat_cycles[0] < cycle - 70000)) begin
      void'(w_beat_cycles.pop_front());
    end
    if (rst_n && ray_valid && $isunknown(ray_data)) fail($sformatf("ray_data unknown: %h", ray_data));
    if (rst_n && verdict_valid && $isunknown(verdict_data)) fail("verdict_data unknown");

    // Check the outputs' payloads while they are valid, because a comparison with an unknown bit
    // passes where it yields x
    if (rst_n && hit_valid && $isunknown(hit_data)) begin
      fail($sformatf("hit_data unknown: %h", hit_data));
    end
    if (rst_n && cand_valid && $isunknown(cand_data)) begin
      fail($sformatf("cand_data unknown: %h", cand_data));
    end
    if (rst_n && m_axi_awvalid && $isunknown(
            {
              m_axi_awid,
              m_axi_awaddr,
              m_axi_awlen,
              m_axi_awsize,
              m_axi_awburst,
              m_axi_awcache,
              m_axi_awprot
            }
        )) begin
      fail($sformatf("AXI write address unknown: id %h addr %h len %h", m_axi_awid, m_axi_awaddr,
                     m_axi_awlen));
    end
    if (rst_n && m_axi_arvalid && $isunknown(
            {
              m_axi_arid,
              m_axi_araddr,
              m_axi_arlen,
              m_axi_arsize,
              m_axi_arburst,
              m_axi_arcache,
              m_axi_arprot
            }
        )) begin
      fail($sformatf("AXI read address unknown: id %h addr %h len %h", m_axi_arid, m_axi_araddr,
                     m_axi_arlen));
    end
    if (rst_n && m_axi_wvalid) begin
      if ($isunknown({m_axi_wstrb, m_axi_wlast})) begin
        fail($sformatf("AXI wstrb %h or wlast %b unknown", m_axi_wstrb, m_axi_wlast));
      end
      for (int lane = 0; lane < AXI_STRB_W; lane++) begin
        if ((m_axi_wstrb[lane] === 1'b1) && $isunknown(m_axi_wdata[8*lane+:8])) begin
          fail($sformatf("AXI wdata byte %0d unknown: %h", lane, m_axi_wdata));
        end
      end
    end
    if (rst_n && psel && penable && pready && !pwrite && $isunknown(prdata)) begin
      fail($sformatf("prdata unknown: %h", prdata));
    end

    if (rst_n && ray_valid && ray_ready) accept_ray(ray_t'(ray_data));
    presented = ray_t'(ray_data);
    if (rst_n && init_done && ray_valid && !ray_ready) stall_by_ctx[presented.ctx]++;
    while (u_sink.hits.size() != 0) begin
      hit = u_sink.hits[0].hit;
      check_result(hit, u_sink.hits[0].cycle);
      u_sink.hits.delete(0);
    end
    while (u_sink.cands.size() != 0) begin
      cand = u_sink.cands[0].cand;
      if (!SORT) check_candidate(cand);
      u_sink.cands.delete(0);
    end
    while (u_mem.write_log.size() != 0) begin
      if (int'(u_mem.write_log[0].id) >= AXI_WID_PACKET_BASE) check_ring_write(u_mem.write_log[0]);
      u_mem.write_log.delete(0);
    end
  end

  // ---------------------------------------------------------------------------
  // Ring software (sort-only build)
  // ---------------------------------------------------------------------------

  logic consume_on[NUM_CTX];
  int unsigned consume_gap_min = 50;
  int unsigned consume_gap_max = 400;
  logic consumers_stop = 1'b0;
  int consumers_running = 0;

  // Read every entry that RING_WPTR has passed and hand the slots back
  task automatic consume_ring(int ctx, logic move_rptr = 1'b1);
    logic [31:0] wptr;
    addr_t addr;
    logic [AXI_DATA_W-1:0] beats[$];
    ring_hdr_t header;
    ray_t ray;
    track_t entry;
    read_reg(creg(ctx, CREG_RING_WPTR), wptr);
    if ((wptr - sw_rptr[ctx]) > (32'h1 << ring_log2[ctx])) begin
      fail($sformatf(
           "context %0d RING_WPTR %0d is more than the ring ahead of RING_RPTR %0d",
           ctx,
           wptr,
           sw_rptr[ctx]
           ));
      return;
    end
    while (sw_rptr[ctx] != wptr) begin
      addr = ring_base[ctx] +
          addr_t'(RING_ENTRY_BYTES) * addr_t'(sw_rptr[ctx] & ((32'h1 << ring_log2[ctx]) - 1));
      header = ring_hdr_t'(u_mem.mem.read_word(addr));
      if ((header.seq != sw_rptr[ctx]) || (int'(header.ctx) != ctx)) begin
        fail($sformatf(
             "published entry %0d of context %0d holds header %h", sw_rptr[ctx], ctx, header));
      end
      beats.delete();
      for (int i = 0; i < 1 + RAY_BEATS * int'(header.count); i++) begin
        beats.push_back(u_mem.mem.read_word(addr + addr_t'(16 * i)));
      end
      for (int j = 0; j < int'(header.count); j++) begin
        ray = entry_ray(beats, j);
        if (!live.exists(ray.tag) || !live[ray.tag].written || (live[ray.tag].ray != ray)) begin
          fail($sformatf(
               "published entry %0d of context %0d ray %0d (tag %h) is not a written ray",
               sw_rptr[ctx],
               ctx,
               j,
               ray.tag
               ));
          continue;
        end
        entry = live[ray.tag];
        if (entry.must_fault) fail($sformatf("tag %h published from a failed entry", ray.tag));
        published++;
        finish_ray(ray.tag);
      end
      sw_rptr[ctx]++;
    end
    if (move_rptr) u_apb.write(creg(ctx, CREG_RING_RPTR), sw_rptr[ctx]);
  endtask

  task automatic consumer(int ctx);
    consumers_running++;
    while (!consumers_stop) begin
      repeat ($urandom_range(consume_gap_max, consume_gap_min)) @(posedge clk);
      if (!consumers_stop && consume_on[ctx] && rst_n && init_done) consume_ring(ctx);
    end
    consumers_running--;
  endtask

  task automatic start_consumers();
    consumers_stop = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      automatic int ctx = c;
      fork
        consumer(ctx);
      join_none
    end
  endtask

  task automatic stop_consumers();
    consumers_stop = 1'b1;
    while (consumers_running != 0) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Queue occupancy
  // ---------------------------------------------------------------------------

  int intake_depth = 16;
  longint measure_cycles;
  longint measure_in_block;
  longint measure_valid;
  longint measure_stall;
  longint measure_accepts;
  longint measure_drained;
  longint measure_busy;
  logic measuring = 1'b0;

  always @(posedge clk) begin
    if (measuring && rst_n && init_done) begin
      measure_cycles++;
      measure_in_block += in_block;
      if (in_block > 0) measure_busy++;
      if (ray_valid) measure_valid++;
      if (ray_valid && !ray_ready) measure_stall++;
      if (ray_valid && ray_ready) measure_accepts++;
    end
  end

  function automatic void start_measure();
    measure_cycles = 0;
    measure_in_block = 0;
    measure_valid = 0;
    measure_stall = 0;
    measure_accepts = 0;
    measure_busy = 0;
    measure_drained = written_rays + status_count[ST_HIT] + status_count[ST_MISS] +
        status_count[ST_FAULT] + status_count[ST_ABORTED];
    measuring = 1'b1;
  endfunction

  // Markov-chain prediction of the reference paper beside what the ports show; the service rate
  // of the release chains is the given one, or the measured drain rate when none is given
  function automatic void report_queues(real service_rate = 0.0);
    real arrival;
    real blocking;
    real drained;
    real drain_rate;
    queue_estimate_t store_estimate;
    queue_estimate_t intake_estimate;
    measuring = 1'b0;
    if (measure_cycles == 0) return;
    arrival = real'(measure_accepts) / real'(measure_cycles);
    drained = real'(written_rays + status_count[ST_HIT] + status_count[ST_MISS] +
                    status_count[ST_FAULT] + status_count[ST_ABORTED] - measure_drained);
    drain_rate = (measure_busy == 0) ? 0.0 : drained / real'(measure_busy);
    if (service_rate <= 0.0) service_rate = drain_rate;
    store_estimate = markov_queue(STORE_RAYS, arrival, 1.0 - service_rate);
    $display(
        "tb %s: release chains: Markov mean %0.1f rays (B %0d, p %0.3f, q %0.3f), measured %0.1f rays accepted and not yet %s, open lists included (mean over %0d cycles, drain %0.3f rays a busy cycle)",
        test_name, store_estimate.mean, STORE_RAYS, arrival, 1.0 - service_rate,
        real'(measure_in_block) / real'(measure_cycles),
        SORT ? "in a ring entry write" : "returned", measure_cycles, drain_rate);
    blocking = (measure_valid == 0) ? 0.0 : real'(measure_stall) / real'(measure_valid);
    intake_estimate =
        markov_queue(intake_depth, real'(measure_valid) / real'(measure_cycles), blocking);
    $display(
        "tb %s: intake queue: Markov mean %0.2f rays, loss %0.3f (B %0d, p %0.3f, q %0.3f from the stall cycles), measured %0.3f rays held at the port (the queue itself is not visible)",
        test_name, intake_estimate.mean, intake_estimate.loss, intake_depth,
        real'(measure_valid) / real'(measure_cycles), blocking,
        real'(measure_stall) / real'(measure_cycles));
  endfunction

  // ---------------------------------------------------------------------------
  // Common steps
  // ---------------------------------------------------------------------------

  // Reset the block and the memory with it; outstanding tags are cancelled. With keep_queued the
  // driver keeps its queued rays, so that a ray queued in the last cycle of reset is presented in the
  // first cycle after it.
  task automatic reset_block(int cycles = 10, logic keep_queued = 1'b0);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    cancelled += live.size();
    foreach (live[tag]) tag_cancelled[tag] = 1'b1;
    live.delete();
    cand_cycle.delete();
    abort_watch.delete();
    leave_watch.delete();
    leave_accept.delete();
    bank_faults.delete();
    traced.delete();
    aborted_tags.delete();
    aborted_model.delete();
    must_hit.delete();
    list_wait.delete();
    list_sizes.delete();
    list_write_from.delete();
    list_write_to.delete();
    dropped.delete();
    first_of_seq.delete();
    first_after_reset = NEVER;
    in_block = 0;
    if (!keep_queued) begin
      u_ray.flush_queues();
      u_ray.release_all_tags();
    end
    u_mem.write_log.delete();
    u_sink.hits.delete();
    u_sink.cands.delete();
    software_reset();
    foreach (sw_rptr[c]) sw_rptr[c] = '0;
    resets++;
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    @(posedge clk);
    while (!init_done) @(posedge clk);
    @(posedge clk);
  endtask

  // Rays of (ctx, epoch bit) that have not left, right after a reset when none can be published
  function automatic int open_in_bank(int ctx, logic epoch);
    int count;
    count = 0;
    foreach (live[tag])
    if ((int'(live[tag].ray.ctx) == ctx) && (live[tag].seq[0] == epoch)) count++;
    return count;
  endfunction

  // Reset values of a few registers
  task automatic check_reset_regs();
    logic [31:0] value;
    u_apb.expect_read(REG_ID, BHR_ID_VALUE);
    u_apb.expect_read(REG_BUILD, {8'(BINS), 16'(STORE_RAYS), 7'b0, SORT});
    u_apb.expect_read(REG_SPILL_STRIDE, 32'h100);
    u_apb.expect_read(REG_STORE_HWM, 32'(STORE_RAYS * 7 / 8));
    u_apb.expect_read(REG_IRQ_STATUS, 32'h0);
    for (int c = 0; c < NUM_CTX; c++) begin
      u_apb.expect_read(creg(c, CREG_GRID), 32'h444);
      u_apb.expect_read(creg(c, CREG_BIN_RANGE), 32'h600);
      u_apb.expect_read(creg(c, CREG_AGE_LIMIT), 32'h400);
      u_apb.expect_read(creg(c, CREG_RCP_EXT_Y), FP_ONE);
      u_apb.expect_read(creg(c, CREG_QUOTA), 32'd64);
      u_apb.expect_read(creg(c, CREG_STATUS), 32'h10);
      u_apb.expect_read(creg(c, CREG_RETIRED_SEQ), 32'hffff);
      u_apb.expect_read(creg(c, CREG_RING_WPTR), 32'h0);
      u_apb.expect_read(creg(c, CREG_INFLIGHT0), 32'(open_in_bank(c, 1'b0)));
      u_apb.expect_read(creg(c, CREG_INFLIGHT1), 32'h0);
    end
    if (u_apb.errors != 0) fail("register reset values differ");
  endtask

  // Wait until every tracked ray has its outcome
  task automatic drain(string what, longint limit = 400_000);
    longint start;
    start = cycle;
    while ((live.size() != 0) || (u_ray.queued() != 0) || ray_valid) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: %0d rays still open after %0d cycles", what, live.size(), limit));
        return;
      end
    end
  endtask

  // Flush every context and wait for the flush to finish. The polls leave the APB port free for a
  // few cycles each, so that the ring consumers can go on, because a flush behind a full store waits
  // for them.
  task automatic flush_all();
    logic [31:0] status;
    for (int c = 0; c < NUM_CTX; c++) u_apb.write(creg(c, CREG_CMD), 32'h1 << CMD_FLUSH);
    for (int c = 0; c < NUM_CTX; c++) begin
      do begin
        read_reg(creg(c, CREG_STATUS), status);
        if (status[STATUS_FLUSH_BUSY]) repeat (10) @(posedge clk);
      end while (status[STATUS_FLUSH_BUSY]);
    end
  endtask

  // End-of-test register checks: nothing in flight, epochs retired, rings consumed
  task automatic check_idle_regs();
    logic [31:0] value;
    for (int c = 0; c < NUM_CTX; c++) begin
      u_apb.expect_read(creg(c, CREG_INFLIGHT0), 32'h0);
      u_apb.expect_read(creg(c, CREG_INFLIGHT1), 32'h0);
      read_reg(creg(c, CREG_STATUS), value);
      if (value[2:0] != 3'b000) fail($sformatf("context %0d STATUS %h at the end", c, value));
      if (value[STATUS_EPOCH] != cur_seq[c][0]) fail($sformatf("context %0d EPOCH differs", c));
      if (cur_seq[c] > 0) begin
        u_apb.expect_read(creg(c, CREG_RETIRED_SEQ), 32'(16'(cur_seq[c] - 1)));
      end
      u_apb.expect_read(creg(c, CREG_EPOCH_SEQ), 32'(16'(cur_seq[c])));
      if (SORT) begin
        u_apb.expect_read(creg(c, CREG_RING_WPTR), sw_rptr[c]);
        if (!value[STATUS_RING_EMPTY])
          fail($sformatf("context %0d RING_EMPTY clear at the end", c));
      end
    end
    if (u_apb.errors != 0) fail("register values at the end differ");
    u_apb.errors = 0;
  endtask

  function automatic void report_counts();
    note($sformatf(
         "accepted %0d rays (%0d valid), %0d results (HIT %0d, MISS %0d, INVALID %0d, ABORTED %0d, FAULT %0d), %0d cancelled by reset",
         accepted,
         accepted_valid,
         results_total,
         status_count[ST_HIT],
         status_count[ST_MISS],
         status_count[ST_INVALID],
         status_count[ST_ABORTED],
         status_count[ST_FAULT],
         cancelled
         ));
    if (u_ray.warps != 0) begin
      note($sformatf(
           "%0d warps, mean fanout %0.2f sort keys a warp (law mean %0.1f)",
           u_ray.warps,
           real'(u_ray.fanout_total) / real'(u_ray.warps),
           u_ray.mean_fanout
           ));
    end
    if (SORT) begin
      note($sformatf(
           "%0d ring entries written with %0d rays, %0d rays published, oldest ray at write %0d cycles over %0d packets",
           ring_entries,
           written_rays,
           published,
           age_max,
           age_packets
           ));
    end else begin
      note($sformatf(
           "%0d closest hits compared with the model, %0d candidates checked",
           hits_checked,
           cands_checked
           ));
    end
  endfunction

  // Reset a block that starts from unknown values, then stay through initialization and a few idle
  // cycles, in which the port checks fail any unknown control
  task automatic reset_known();
    reset_block();
    wait_init();
    repeat (20) @(posedge clk);
    note($sformatf("initialization ended %0d cycles after the reset", init_cycle - reset_release));
  endtask

  `include "tb_sort_tests.svh"
  `include "tb_full_tests.svh"
  `include "tb_full_perf.svh"
  `include "tb_flush_tests.svh"
  `include "tb_release_tests.svh"
  `include "tb_motion_tests.svh"
  `include "tb_qtri_tests.svh"
  `include "tb_quota_tests.svh"
  `include "tb_stall_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    int value;
    if (!$value$plusargs("test=%s", test_name)) test_name = SORT ? "sort_basic" : "full_scene";
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    if ($value$plusargs("intake_depth=%d", value)) intake_depth = value;
    $display("tb: test %s on the %s build", test_name, SORT ? "sort-only" : "full");
    software_reset();
    foreach (consume_on[c]) consume_on[c] = 1'b1;
    u_ray.time_is_user = SORT;
    foreach (sw_rptr[c]) sw_rptr[c] = '0;
    scene = new();
    policy = new();
    tracer = new(scene.mem, policy);
    u_mem.mem = scene.mem;
    u_sink.policy = policy;

    if (test_name == "reset_known") reset_known();
    else if (SORT) run_sort_test(test_name);
    else run_full_test(test_name);

    report_counts();
    if (u_mem.violations > u_mem.violations_expected) fail("AXI rule violations");
    if (u_sink.violations != 0) fail("hit or candidate port rule violations");
    note($sformatf("%0d cycles run", cycle));
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
