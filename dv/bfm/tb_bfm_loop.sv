// Loopback test of the bus-functional models
module tb_bfm_loop;

  import bhr_pkg::*;
  import bhr_model_pkg::*;

  localparam int RAYS = 1500;
  localparam int READS = 300;
  localparam int WRITES = 120;
  localparam int WARPS = 400;
  localparam addr_t IMAGE_BASE = 40'h40_0000_0000;
  localparam int IMAGE_LINES = 256;
  localparam addr_t WRITE_BASE = 40'h50_0000_0000;
  localparam addr_t ERROR_LINE = IMAGE_BASE + 40'h40 * 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // Ray intake, results, candidates and verdicts
  // ---------------------------------------------------------------------------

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

  // Responder standing in for the block: each ray comes back as a result, every fourth one
  // after a candidate and its verdict
  typedef struct {
    ray_t   ray;
    longint due;
    logic   needs_verdict;
  } echo_t;

  echo_t echoes[$];
  ray_t sent_rays[logic [TAG_W-1:0]];
  cand_t open_cands[logic [SLOT_W-1:0]];
  echo_t waiting[logic [SLOT_W-1:0]];
  int unsigned next_slot = 0;
  int unsigned results_checked = 0;
  int unsigned verdicts_checked = 0;
  int unsigned stray_verdicts = 0;

  always @(posedge clk) begin
    echo_t echo;
    hit_t hit;
    cand_t cand;
    verdict_t verdict;
    int pick;
    if (!rst_n) begin
      ray_ready <= 1'b0;
      hit_valid <= 1'b0;
      cand_valid <= 1'b0;
      verdict_ready <= 1'b0;
      echoes.delete();
      waiting.delete();
      open_cands.delete();
    end else begin
      // intake
      if (ray_valid && ray_ready) begin
        echo.ray = ray_t'(ray_data);
        echo.due = cycle + longint'($urandom_range(50, 3));
        echo.needs_verdict = ray_is_valid(echo.ray) && ($urandom_range(3, 0) == 0);
        echoes.push_back(echo);
      end
      ray_ready <= ($urandom_range(99, 0) < 60);

      // verdicts come back by slot
      verdict_ready <= ($urandom_range(99, 0) < 70);
      if (verdict_valid && verdict_ready) begin
        verdict = verdict_t'(verdict_data);
        if (!open_cands.exists(verdict.slot)) begin
          stray_verdicts++;
        end else begin
          if (verdict != u_sink.policy.answer(open_cands[verdict.slot])) begin
            fail($sformatf("verdict %h does not follow the policy", verdict));
          end
          verdicts_checked++;
          echo = waiting[verdict.slot];
          echo.needs_verdict = 1'b0;
          echo.due = cycle;
          echoes.push_back(echo);
          waiting.delete(verdict.slot);
          open_cands.delete(verdict.slot);
        end
      end

      // candidates
      if (cand_valid && cand_ready) cand_valid <= 1'b0;
      if (!cand_valid || cand_ready) begin
        pick = -1;
        foreach (echoes[i]) if (echoes[i].needs_verdict && (echoes[i].due <= cycle)) pick = i;
        if ((pick >= 0) && !waiting.exists(SLOT_W'(next_slot))) begin
          echo = echoes[pick];
          echoes.delete(pick);
          cand = '0;
          cand.t = sf_from_real(1.0 + real'(next_slot));
          cand.prim_id = 32'(next_slot) * 3;
          cand.inst_id = INST_NONE;
          cand.tag = echo.ray.tag;
          cand.ctx = echo.ray.ctx;
          cand.kind = (next_slot % 2 == 0) ? CAND_TRIANGLE : CAND_PROCEDURAL;
          cand.slot = SLOT_W'(next_slot);
          cand_valid <= 1'b1;
          cand_data  <= cand;
          waiting[cand.slot] = echo;
          open_cands[cand.slot] = cand;
          next_slot = (next_slot + 1) % NUM_SLOTS;
        end
      end

      // results, held until taken
      if (hit_valid && hit_ready) hit_valid <= 1'b0;
      if (!hit_valid || hit_ready) begin
        pick = -1;
        foreach (echoes[i]) if (!echoes[i].needs_verdict && (echoes[i].due <= cycle)) pick = i;
        if (pick >= 0) begin
          echo = echoes[pick];
          echoes.delete(pick);
          hit = '0;
          hit.inst_id = INST_NONE;
          hit.tag = echo.ray.tag;
          hit.ctx = echo.ray.ctx;
          hit.status = ray_is_valid(echo.ray) ? ST_MISS : ST_INVALID;
          hit_valid <= 1'b1;
          hit_data  <= hit;
        end
      end
    end
  end

  // Results against the rays sent
  always @(posedge clk) begin
    hit_t hit;
    ray_t ray;
    if (rst_n && ray_valid && ray_ready) begin
      ray = ray_t'(ray_data);
      if (sent_rays.exists(ray.tag))
        fail($sformatf("tag %h sent twice while outstanding", ray.tag));
      sent_rays[ray.tag] = ray;
    end
    while (u_sink.hits.size() != 0) begin
      hit = u_sink.hits[0].hit;
      u_sink.hits.delete(0);
      if (!sent_rays.exists(hit.tag)) begin
        fail($sformatf("result for tag %h that is not outstanding", hit.tag));
        continue;
      end
      ray = sent_rays[hit.tag];
      if (hit.status != (ray_is_valid(ray) ? ST_MISS : ST_INVALID)) fail("result status differs");
      sent_rays.delete(hit.tag);
      u_ray.release_tag(hit.tag);
      results_checked++;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI memory
  // ---------------------------------------------------------------------------

  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic [ADDR_W-1:0] bad_addr;
  logic bad_request;

  bhr_axi_mem_bfm u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(AXI_SIZE_16B),
      .awburst(AXI_BURST_INCR),
      .awcache(4'b0011),
      .awprot(3'b000),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(1'b1),
      .arid(arid),
      .araddr(bad_request ? bad_addr : araddr),
      .arlen(arlen),
      .arsize(AXI_SIZE_16B),
      .arburst(AXI_BURST_INCR),
      .arcache(4'b0011),
      .arprot(3'b000),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(1'b1)
  );

  // Master side: reads with their expected beats, in issue order per ID
  typedef struct {
    addr_t addr;
    int beats;
    int got;
    logic expect_error;
    logic saw_error;
  } master_read_t;

  localparam int NUM_IDS_USED = 48;
  master_read_t master_reads[NUM_IDS_USED][$];
  int unsigned reads_issued = 0;
  int unsigned reads_done = 0;
  int unsigned writes_issued = 0;
  int unsigned b_seen = 0;
  int unsigned b_errors = 0;
  int unsigned interleaved = 0;
  int unsigned error_beats = 0;
  int last_rid = -1;
  logic last_rlast = 1'b1;

  always @(posedge clk) begin
    master_read_t read;
    if (rst_n && rvalid) begin
      if (master_reads[rid].size() == 0) begin
        fail($sformatf("read beat on id %0d with nothing outstanding", rid));
      end else begin
        read = master_reads[rid][0];
        if (rdata != u_mem.mem.read_word(read.addr + addr_t'(16 * read.got))) begin
          fail($sformatf("read data of %h beat %0d differs", read.addr, read.got));
        end
        if (rresp != AXI_OKAY) begin
          read.saw_error = 1'b1;
          error_beats++;
        end
        if ((last_rid >= 0) && !last_rlast && (int'(rid) != last_rid)) interleaved++;
        last_rid   = rid;
        last_rlast = rlast;
        read.got++;
        if (rlast != (read.got == read.beats)) fail("rlast on the wrong beat");
        if (read.got == read.beats) begin
          if (read.saw_error != read.expect_error) begin
            fail($sformatf(
                 "read of %h error %0d, expected %0d", read.addr, read.saw_error, read.expect_error
                 ));
          end
          void'(master_reads[rid].pop_front());
          reads_done++;
        end else begin
          master_reads[rid][0] = read;
        end
      end
    end
    if (rst_n && bvalid) begin
      b_seen++;
      if (bresp != AXI_OKAY) b_errors++;
    end
  end

  task automatic axi_read(int id, addr_t addr, int beats, logic expect_error);
    master_read_t read;
    @(posedge clk);
    arvalid <= 1'b1;
    arid <= AXI_ID_W'(id);
    araddr <= addr;
    arlen <= AXI_LEN_W'(beats - 1);
    read.addr = addr;
    read.beats = beats;
    read.got = 0;
    read.expect_error = expect_error;
    read.saw_error = 1'b0;
    master_reads[id].push_back(read);
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    reads_issued++;
  endtask

  task automatic axi_write(int id, addr_t addr, int beats);
    @(posedge clk);
    awvalid <= 1'b1;
    awid <= AXI_ID_W'(id);
    awaddr <= addr;
    awlen <= AXI_LEN_W'(beats - 1);
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    for (int beat = 0; beat < beats; beat++) begin
      wvalid <= 1'b1;
      wdata  <= {4{32'(addr) + 32'(beat)}};
      wstrb  <= '1;
      wlast  <= (beat == beats - 1);
      do @(posedge clk); while (!wready);
    end
    wvalid <= 1'b0;
    writes_issued++;
  endtask

  task automatic axi_traffic();
    int id;
    int kind;
    addr_t addr;
    axi_read(5, ERROR_LINE, 4, 1'b1);
    axi_read(36, ERROR_LINE + 32, 2, 1'b1);
    for (int i = 2; i < READS; i++) begin
      kind = $urandom_range(3, 0);
      if (kind == 0) begin
        id   = 32 + $urandom_range(15, 0);
        addr = IMAGE_BASE + addr_t'(32 * $urandom_range(2 * IMAGE_LINES - 1, 0));
        axi_read(id, addr, 2, (addr >= ERROR_LINE) && (addr < ERROR_LINE + 64));
      end else begin
        id = $urandom_range(31, 0);
        while (master_reads[id].size() != 0) @(posedge clk);
        addr = IMAGE_BASE + addr_t'(64 * $urandom_range(IMAGE_LINES - 1, 0));
        axi_read(id, addr, 4, addr == ERROR_LINE);
      end
    end
  endtask

  task automatic axi_write_traffic();
    int ctx;
    for (int i = 0; i < WRITES; i++) begin
      if (i % 2 == 0) begin
        axi_write($urandom_range(15, 0), WRITE_BASE + addr_t'(32 * i), 2);
      end else begin
        ctx = $urandom_range(3, 0);
        axi_write(16 + ctx, WRITE_BASE + 40'h10_0000 + addr_t'(1024 * i), 1 + 3 * $urandom_range(
                  16, 1));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------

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
  logic [31:0] regs[4];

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

  // Register file standing in for the block: four words at 0x0 to 0xC, the rest unmapped
  assign pready  = rst_n;
  assign pslverr = psel && penable && (paddr >= 12'h010);
  assign prdata  = (psel && penable && !pwrite && (paddr < 12'h010)) ? regs[paddr[3:2]] : 32'h0;
  always @(posedge clk) begin
    if (!rst_n) foreach (regs[i]) regs[i] <= '0;
    else if (psel && penable && pwrite && (paddr < 12'h010)) begin
      for (int b = 0; b < 4; b++) if (pstrb[b]) regs[paddr[3:2]][8*b+:8] <= pwdata[8*b+:8];
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic check_laws();
    real bursts;
    real burst_rays;
    real q;
    real mean_fanout;
    int unsigned length;
    int unsigned total;
    ctx_cfg_t grid_cfg;

    // the key of the ray generator's scene, 16 units a side
    grid_cfg = cfg_reset();
    grid_cfg.rcp_extent = vec_make(32'h3d80_0000, 32'h3d80_0000, 32'h3d80_0000);

    // equation 1: mean period length 1 / p
    total = 0;
    repeat (20000) total += u_ray.period_length(0.2);
    bursts = real'(total) / 20000.0;
    $display("bfm loop: geometric length with p = 0.2, mean %0.3f, expected 5.0", bursts);
    if ((bursts < 4.7) || (bursts > 5.3)) fail("geometric period length off its mean");

    // equations 2 and 3: drawn fanouts match the mean that q was solved for
    q = u_ray.fanout_q(6.0, 32);
    total = 0;
    repeat (20000) total += u_ray.draw_fanout(q, 32);
    mean_fanout = real'(total) / 20000.0;
    $display("bfm loop: fanout law with mean 6 over 32 bins, q %0.4f, drawn mean %0.3f", q,
             mean_fanout);
    if ((mean_fanout < 5.7) || (mean_fanout > 6.3)) fail("fanout law off its mean");
    if ((u_ray.fanout_mean(q, 32) < 5.999) || (u_ray.fanout_mean(q, 32) > 6.001)) begin
      fail("fanout q does not solve equation 2");
    end

    // a coherent warp touches exactly its fanout of keys, one key a burst
    burst_rays = 0.0;
    for (int w = 0; w < 50; w++) begin
      ray_t rays[$];
      model_key_t keys[$];
      model_key_t key;
      logic found;
      u_ray.invalid_percent = 0;
      u_ray.queue_coherent_warp(0);
      while (u_ray.queues[0].size() != 0) rays.push_back(u_ray.queues[0].pop_front().ray);
      foreach (rays[i]) begin
        u_ray.release_tag(rays[i].tag);
        if (!ray_is_valid(rays[i])) continue;
        key   = sort_key(rays[i], grid_cfg);
        found = 1'b0;
        foreach (keys[k]) if (keys[k] == key) found = 1'b1;
        if (!found) keys.push_back(key);
      end
      length = keys.size();
      if (length != u_ray.last_fanout) begin
        fail($sformatf("warp touched %0d keys, its fanout is %0d", length, u_ray.last_fanout));
      end
      burst_rays += real'(length);
    end
    $display("bfm loop: 50 warps touched %0.2f sort keys on average (fanout law mean %0.1f)",
             burst_rays / 50.0, u_ray.mean_fanout);
    u_ray.warps = 0;
    u_ray.fanout_total = 0;
    u_ray.invalid_percent = 10;
  endtask

  task automatic apb_checks();
    logic [31:0] data;
    u_apb.write(12'h004, 32'hdead_beef);
    u_apb.write(12'h004, 32'h0000_1200, 4'b0010);
    u_apb.expect_read(12'h004, 32'hdead_12ef);
    u_apb.write_expect_error(12'h020, 32'h1);
    u_apb.read_expect_error(12'h040);
    u_apb.read(12'h000, data);
    if (u_apb.errors != 0) fail("apb bfm flagged an error");
    $display("bfm loop: apb %0d accesses checked", u_apb.accesses);
  endtask

  initial begin
    int image_lines;
    if (!$value$plusargs("image_lines=%d", image_lines)) image_lines = IMAGE_LINES;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bad_request = 1'b0;
    bad_addr = '0;
    for (int i = 0; i < image_lines; i++) begin
      u_mem.mem.write_line(IMAGE_BASE + addr_t'(64 * i), {16{32'(i) ^ 32'h5a5a_0000}});
    end
    u_mem.add_error_rule(ERROR_LINE, ERROR_LINE + 63, 1'b0, AXI_SLVERR, -1);
    u_mem.add_error_rule(WRITE_BASE, WRITE_BASE + 31, 1'b1, AXI_DECERR, 1);
    u_sink.hit_ready_percent  = 60;
    u_sink.cand_ready_percent = 50;

    $display("bfm loop: traffic laws");
    check_laws();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("bfm loop: rays, results, candidates and verdicts");
    while (u_ray.warps < WARPS / 4) u_ray.queue_coherent_warp($urandom_range(3, 0));
    repeat (2) @(posedge clk);
    u_sink.send_stray_verdict(8'hff, VERDICT_ACCEPT);
    fork
      apb_checks();
      axi_traffic();
      axi_write_traffic();
    join
    while (reads_done != reads_issued) @(posedge clk);
    while ((results_checked < u_ray.sent) || (u_ray.queued() != 0) || (echoes.size() != 0) ||
           hit_valid) begin
      @(posedge clk);
    end
    repeat (300) @(posedge clk);
    if (b_seen != writes_issued)
      fail($sformatf("%0d write responses for %0d writes", b_seen, writes_issued));

    // a request that crosses 4 KB is reported
    $display("bfm loop: one deliberate 4 KB crossing, which is also misaligned");
    u_mem.violations_expected = 2;
    bad_request = 1'b1;
    bad_addr = IMAGE_BASE + 40'hff0;
    axi_read(40, IMAGE_BASE + 40'hff0, 2, 1'b0);
    bad_request = 1'b0;
    while (reads_done != reads_issued) @(posedge clk);
    if (u_mem.violations != 2) fail($sformatf("%0d violations, expected 2", u_mem.violations));

    // reset drops what the memory holds
    $display("bfm loop: reset with reads outstanding");
    u_mem.latency_min = 150;
    u_mem.latency_max = 150;
    fork
      axi_read(3, IMAGE_BASE, 4, 1'b0);
      axi_read(33, IMAGE_BASE + 40'h40, 2, 1'b0);
    join
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (u_mem.outstanding() != 0) fail("memory kept transactions across reset");
    foreach (master_reads[i]) master_reads[i].delete();
    rst_n <= 1'b1;
    repeat (200) @(posedge clk);

    $display("bfm loop: %0d results checked, %0d verdicts checked, %0d stray verdict(s)",
             results_checked, verdicts_checked, stray_verdicts);
    $display("bfm loop: %0d reads (%0d error beats, %0d interleaved beats), %0d writes",
             reads_done, error_beats, interleaved, writes_issued);
    if (results_checked < RAYS / 2) fail("too few results");
    if (verdicts_checked == 0) fail("no verdicts");
    if (stray_verdicts != 1) fail("stray verdict not seen once");
    if (interleaved == 0) fail("read data never interleaved across IDs");
    if (error_beats == 0) fail("no injected error seen");
    if (u_mem.injected.size() < 3) fail("error log short");
    if (b_errors != 1) fail($sformatf("%0d write errors, expected 1", b_errors));
    if (u_mem.mem.has_word(WRITE_BASE)) fail("a failed write changed memory");
    if (u_mem.mem.read_word(WRITE_BASE + 40'h40) != {4{32'(WRITE_BASE + 40'h40)}}) begin
      fail("spill write data not in memory");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    #100000000;
    $fatal(1, "bfm loop: time limit");
  end

endmodule
