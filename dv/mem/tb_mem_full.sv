// Memory port testbench, full build
module tb_mem_full;
  import bhr_pkg::*;
  import mem_tb_pkg::*;

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int FILL_BEATS = 4;
  localparam int GROUP_BEATS = 2;
  localparam int GROUP_BYTES = GROUP_BEATS * BEAT_BYTES;

  // Address map of the test
  localparam addr_t FILL_BASE = 40'ha3_2000_0000;
  localparam int FILL_LINES = 2048;
  localparam addr_t READ_BASE = 40'h5c_0000_0000;
  localparam int READ_GROUPS = 1024;
  localparam addr_t SPILL_BASE = 40'h71_4000_0000;
  localparam int SPILL_STRIDE = 256;
  localparam int SLOT_GROUPS = SPILL_STRIDE / GROUP_BYTES;

  typedef struct {
    addr_t low;
    addr_t high;
    logic [1:0] resp;
  } region_t;

  typedef struct {
    axi_data_t data;
    logic last;
  } w_beat_t;

  logic clk;
  logic rst_n;

  bhr_axi_rd_if fill_rd ();
  bhr_axi_rd_if refill_rd ();
  bhr_axi_wr_if spill_wr ();
  bhr_pkt_if pkt ();
  bhr_vr_if #(.T(hit_t)) fault_res ();
  bhr_evt_if evt ();

  // Requester state
  logic traffic_on;
  int fill_pct;
  int refill_pct;
  int spill_pct;
  int spill_w_pct;
  logic fill_valid;
  axi_id_t fill_id;
  addr_t fill_addr;
  bit fill_busy[NUM_MSHR];
  addr_t fill_start[NUM_MSHR];
  int fill_beat[NUM_MSHR];
  logic refill_valid;
  axi_id_t refill_id;
  addr_t refill_addr;
  bit refill_busy[NUM_REFILL_IDS];
  addr_t refill_start[NUM_REFILL_IDS];
  int refill_beat[NUM_REFILL_IDS];
  logic spill_aw_valid;
  axi_id_t spill_aw_id;
  addr_t spill_aw_addr;
  bit spill_busy[NUM_SPILL_IDS];
  addr_t spill_start[NUM_SPILL_IDS];
  axi_data_t spill_data[NUM_SPILL_IDS][GROUP_BEATS];
  w_beat_t spill_w_queue[$];
  logic spill_w_valid;
  axi_data_t spill_w_data;
  logic spill_w_last;
  logic init_done;
  int reset_left;
  int init_left;
  int init_delay;

  // Expected memory, with spilled words and the spill groups whose content a reset left unknown
  axi_data_t shadow[addr_t];
  bit group_unknown[addr_t];
  region_t regions[$];

  // Results
  int cycles;
  int fills_issued;
  int fills_done;
  int refills_issued;
  int refills_done;
  int spills_issued;
  int spills_done;
  int beats_checked;
  int refill_from_spill;
  int refill_unknown;
  int fill_slverr;
  int fill_decerr;
  int refill_slverr;
  int refill_decerr;
  int spill_slverr;
  int spill_decerr;
  int client_switches;
  int bus_node_reads;
  int node_fetch_events;
  int early_bus_cycles;
  int first_request_done;
  int last_client;
  logic first_request_pending;
  axi_id_t first_request_id;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bhr_bench_log #(
      .NAME("tb_mem_full")
  ) u_log (
      .clk   (clk),
      .cycles(cycles)
  );

  bhr_mem_harness #(
      .BUILD(BUILD_FULL)
  ) u_harness (
      .clk      (clk),
      .rst_n    (rst_n),
      .ring     ('0),
      .ring_rptr('0),
      .init_done(init_done),
      .fill_rd  (fill_rd),
      .refill_rd(refill_rd),
      .spill_wr (spill_wr),
      .pkt      (pkt),
      .fault_res(fault_res),
      .evt      (evt)
  );

  assign fill_rd.ar_valid = fill_valid;
  assign fill_rd.ar_id = fill_id;
  assign fill_rd.ar_addr = fill_addr;
  assign fill_rd.ar_len = AXI_LEN_W'(FILL_BEATS - 1);
  assign refill_rd.ar_valid = refill_valid;
  assign refill_rd.ar_id = refill_id;
  assign refill_rd.ar_addr = refill_addr;
  assign refill_rd.ar_len = AXI_LEN_W'(GROUP_BEATS - 1);
  assign spill_wr.aw_valid = spill_aw_valid;
  assign spill_wr.aw_id = spill_aw_id;
  assign spill_wr.aw_addr = spill_aw_addr;
  assign spill_wr.aw_len = AXI_LEN_W'(GROUP_BEATS - 1);
  assign spill_wr.w_valid = spill_w_valid;
  assign spill_wr.w_data = spill_w_data;
  assign spill_wr.w_strb = '1;
  assign spill_wr.w_last = spill_w_last;

  function automatic addr_t group_of(addr_t addr);
    return addr & ~addr_t'(GROUP_BYTES - 1);
  endfunction

  // Error regions, kept here and in the memory model
  function automatic void add_region(addr_t low, int bytes, logic [1:0] resp);
    region_t region;
    region.low  = low;
    region.high = low + addr_t'(bytes - 1);
    region.resp = resp;
    regions.push_back(region);
    u_harness.u_memory.add_error(region.low, region.high, resp, -1);
  endfunction

  function automatic logic [1:0] expected_resp(addr_t addr, int beats);
    for (int beat = 0; beat < beats; beat++) begin
      foreach (regions[index]) begin
        addr_t beat_addr;
        beat_addr = addr + addr_t'(beat * BEAT_BYTES);
        if (beat_addr >= regions[index].low && beat_addr <= regions[index].high) begin
          return regions[index].resp;
        end
      end
    end
    return AXI_OKAY;
  endfunction

  function automatic axi_data_t expected_data(addr_t addr);
    if (shadow.exists(addr)) begin
      return shadow[addr];
    end
    return background(addr);
  endfunction

  // Check one read beat against the expected memory
  function automatic void check_read_beat(string client, int id, addr_t start, int beat, int beats,
                                          logic [1:0] resp, axi_data_t data, logic last,
                                          ref int slverr, ref int decerr);
    addr_t addr;
    logic [1:0] want_resp;
    addr = start + addr_t'(beat * BEAT_BYTES);
    want_resp = expected_resp(addr, 1);
    if (resp != want_resp) begin
      u_log.fail($sformatf(
                 "%s ID %0d beat %0d at %h: resp %0d, expected %0d",
                 client,
                 id,
                 beat,
                 addr,
                 resp,
                 want_resp
                 ));
    end
    if (resp == AXI_SLVERR) slverr++;
    if (resp == AXI_DECERR) decerr++;
    if (last != (beat == beats - 1)) begin
      u_log.fail($sformatf("%s ID %0d beat %0d: last %0b", client, id, beat, last));
    end
    if (want_resp == AXI_OKAY) begin
      if (group_unknown.exists(group_of(addr))) begin
        refill_unknown++;
      end else if (data !== expected_data(addr)) begin
        u_log.fail($sformatf(
                   "%s ID %0d beat %0d at %h: data %h, expected %h",
                   client,
                   id,
                   beat,
                   addr,
                   data,
                   expected_data(
                       addr
                   )
                   ));
      end else begin
        beats_checked++;
        if (shadow.exists(addr)) refill_from_spill++;
      end
    end
  endfunction

  // Responses
  function automatic void monitor_responses();
    if (fill_rd.r_valid && refill_rd.r_valid) begin
      u_log.fail("read beat routed to both clients");
    end
    if (fill_rd.r_valid) begin
      int id;
      id = int'(fill_rd.r_id);
      if (id >= NUM_MSHR || !fill_busy[id]) begin
        u_log.fail($sformatf("fill client got data of ID %0d, which it has not requested", id));
      end else begin
        check_read_beat("fill", id, fill_start[id], fill_beat[id], FILL_BEATS, fill_rd.r_resp,
                        fill_rd.r_data, fill_rd.r_last, fill_slverr, fill_decerr);
        if (last_client == 1) client_switches++;
        last_client = 0;
        fill_beat[id]++;
        if (fill_rd.r_last) begin
          fill_busy[id] = 1'b0;
          fill_beat[id] = 0;
          fills_done++;
          if (first_request_pending && axi_id_t'(id) == first_request_id) begin
            first_request_pending = 1'b0;
            first_request_done++;
          end
        end
      end
    end
    if (refill_rd.r_valid) begin
      int id;
      id = int'(refill_rd.r_id) - AXI_RID_REFILL_BASE;
      if (id < 0 || id >= NUM_REFILL_IDS || !refill_busy[id]) begin
        u_log.fail($sformatf(
                   "refill client got data of ID %0d, which it has not requested", refill_rd.r_id));
      end else begin
        check_read_beat("refill", int'(refill_rd.r_id), refill_start[id], refill_beat[id],
                        GROUP_BEATS, refill_rd.r_resp, refill_rd.r_data, refill_rd.r_last,
                        refill_slverr, refill_decerr);
        if (last_client == 0) client_switches++;
        last_client = 1;
        refill_beat[id]++;
        if (refill_rd.r_last) begin
          refill_busy[id] = 1'b0;
          refill_beat[id] = 0;
          refills_done++;
        end
      end
    end
    if (spill_wr.b_valid) begin
      int id;
      id = int'(spill_wr.b_id);
      if (id >= NUM_SPILL_IDS || !spill_busy[id]) begin
        u_log.fail($sformatf("spill client got a response of ID %0d, which it has not written", id
                   ));
      end else begin
        logic [1:0] want_resp;
        want_resp = expected_resp(spill_start[id], GROUP_BEATS);
        if (spill_wr.b_resp != want_resp) begin
          u_log.fail($sformatf(
                     "spill ID %0d at %h: resp %0d, expected %0d",
                     id,
                     spill_start[id],
                     spill_wr.b_resp,
                     want_resp
                     ));
        end
        if (spill_wr.b_resp == AXI_SLVERR) spill_slverr++;
        if (spill_wr.b_resp == AXI_DECERR) spill_decerr++;
        if (want_resp == AXI_OKAY) begin
          for (int beat = 0; beat < GROUP_BEATS; beat++) begin
            addr_t addr;
            addr = spill_start[id] + addr_t'(beat * BEAT_BYTES);
            shadow[addr] = spill_data[id][beat];
            if (u_harness.u_memory.peek(addr) !== spill_data[id][beat]) begin
              u_log.fail($sformatf(
                         "spill ID %0d beat %0d: memory holds %h, written %h",
                         id,
                         beat,
                         u_harness.u_memory.peek(
                             addr
                         ),
                         spill_data[id][beat]
                         ));
            end
          end
          group_unknown.delete(spill_start[id]);
        end
        spill_busy[id] = 1'b0;
        spills_done++;
      end
    end
  endfunction

  // Pick a free ID at random, or -1
  function automatic int free_id(ref bit busy[], input int count, input int taken);
    int candidates[$];
    for (int id = 0; id < count; id++) begin
      if (!busy[id] && id != taken) candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Requests, each held until taken
  function automatic void drive_requests(logic force_fill);
    int taken;
    int id;
    int refill_slot;
    bit busy[];

    // Fills
    taken = -1;
    if (fill_valid && fill_rd.ar_ready) begin
      fill_busy[fill_id]  = 1'b1;
      fill_start[fill_id] = fill_addr;
      fill_beat[fill_id]  = 0;
      fills_issued++;
      taken = int'(fill_id);
    end
    if (!fill_valid || fill_rd.ar_ready) begin
      busy = new[NUM_MSHR];
      foreach (busy[i]) busy[i] = fill_busy[i];
      id = (traffic_on && (force_fill || chance(fill_pct))) ? free_id(busy, NUM_MSHR, taken) : -1;
      fill_valid <= (id >= 0);
      if (id >= 0) begin
        int line;
        line = int'($urandom_range(FILL_LINES - 1));
        if (chance(6)) line = (chance(50) ? 100 : 200) + int'($urandom_range(1));
        if (chance(4)) line = 300 + int'($urandom_range(1));
        fill_id   <= axi_id_t'(id);
        fill_addr <= FILL_BASE + addr_t'(line * LINE_BYTES);
        if (force_fill) begin
          first_request_pending = 1'b1;
          first_request_id = axi_id_t'(id);
        end
      end
    end

    // Refills, from spilled groups whose spill is not in flight, or from read-only memory
    taken = -1;
    if (refill_valid && refill_rd.ar_ready) begin
      id = int'(refill_id) - AXI_RID_REFILL_BASE;
      refill_busy[id] = 1'b1;
      refill_start[id] = refill_addr;
      refill_beat[id] = 0;
      refills_issued++;
      taken = id;
    end
    refill_slot = -1;
    if (!refill_valid || refill_rd.ar_ready) begin
      int slot;
      busy = new[NUM_REFILL_IDS];
      foreach (busy[i]) busy[i] = refill_busy[i];
      id   = (traffic_on && chance(refill_pct)) ? free_id(busy, NUM_REFILL_IDS, taken) : -1;
      slot = int'($urandom_range(NUM_SPILL_IDS - 1));
      if (id >= 0 && chance(
              60
          ) && !spill_busy[slot] && !(spill_aw_valid && int'(spill_aw_id) == slot)) begin
        refill_slot = slot;
        refill_valid <= 1'b1;
        refill_id <= axi_id_t'(AXI_RID_REFILL_BASE + id);
        refill_addr <= SPILL_BASE + addr_t'(slot * SPILL_STRIDE) + addr_t'(int'($urandom_range(
            SLOT_GROUPS - 1
        )) * GROUP_BYTES);
      end else if (id >= 0) begin
        refill_valid <= 1'b1;
        refill_id <= axi_id_t'(AXI_RID_REFILL_BASE + id);
        refill_addr <= READ_BASE + addr_t'(int'($urandom_range(READ_GROUPS - 1)) * GROUP_BYTES);
      end else begin
        refill_valid <= 1'b0;
      end
    end

    // Send each spill to its slot's area, with its two beats queued behind earlier ones
    taken = -1;
    if (spill_aw_valid && spill_wr.aw_ready) begin
      spill_busy[spill_aw_id] = 1'b1;
      spills_issued++;
      taken = int'(spill_aw_id);
    end
    if (!spill_aw_valid || spill_wr.aw_ready) begin
      busy = new[NUM_SPILL_IDS];
      foreach (busy[i]) busy[i] = spill_busy[i] || refill_reads_slot(i) || i == refill_slot;
      id = (traffic_on && chance(spill_pct)) ? free_id(busy, NUM_SPILL_IDS, taken) : -1;
      spill_aw_valid <= (id >= 0);
      if (id >= 0) begin
        addr_t start;
        start = SPILL_BASE + addr_t'(id * SPILL_STRIDE) +
            addr_t'(int'($urandom_range(SLOT_GROUPS - 1)) * GROUP_BYTES);
        spill_aw_id   <= axi_id_t'(id);
        spill_aw_addr <= start;
        spill_start[id] = start;
        for (int beat = 0; beat < GROUP_BEATS; beat++) begin
          w_beat_t w;
          w.data = {$urandom, $urandom, $urandom, $urandom};
          w.last = (beat == GROUP_BEATS - 1);
          spill_data[id][beat] = w.data;
          spill_w_queue.push_back(w);
        end
      end
    end

    // Spill data beats, with gaps
    if (!spill_w_valid || spill_wr.w_ready) begin
      if (spill_w_queue.size() > 0 && chance(spill_w_pct)) begin
        w_beat_t w;
        w = spill_w_queue.pop_front();
        spill_w_valid <= 1'b1;
        spill_w_data  <= w.data;
        spill_w_last  <= w.last;
      end else begin
        spill_w_valid <= 1'b0;
      end
    end
  endfunction

  // A refill in flight or waiting to a slot's area keeps that slot from spilling
  function automatic bit refill_reads_slot(int slot);
    addr_t low;
    addr_t high;
    low  = SPILL_BASE + addr_t'(slot * SPILL_STRIDE);
    high = low + addr_t'(SPILL_STRIDE - 1);
    if (refill_valid && refill_addr >= low && refill_addr <= high) return 1'b1;
    for (int id = 0; id < NUM_REFILL_IDS; id++) begin
      if (refill_busy[id] && refill_start[id] >= low && refill_start[id] <= high) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Drop every outstanding request at a reset
  function automatic void reset_requesters();
    for (int id = 0; id < NUM_MSHR; id++) begin
      fill_busy[id] = 1'b0;
      fill_beat[id] = 0;
    end
    for (int id = 0; id < NUM_REFILL_IDS; id++) begin
      refill_busy[id] = 1'b0;
      refill_beat[id] = 0;
    end
    for (int id = 0; id < NUM_SPILL_IDS; id++) begin
      if (spill_busy[id] || (spill_aw_valid && int'(spill_aw_id) == id)) begin
        group_unknown[spill_start[id]] = 1'b1;
      end
      spill_busy[id] = 1'b0;
    end
    spill_w_queue.delete();
    fill_valid <= 1'b0;
    refill_valid <= 1'b0;
    spill_aw_valid <= 1'b0;
    spill_w_valid <= 1'b0;
    first_request_pending = 1'b0;
  endfunction

  function automatic bit idle();
    if (fill_valid || refill_valid || spill_aw_valid || spill_w_valid) return 1'b0;
    if (spill_w_queue.size() != 0) return 1'b0;
    foreach (fill_busy[id]) if (fill_busy[id]) return 1'b0;
    foreach (refill_busy[id]) if (refill_busy[id]) return 1'b0;
    foreach (spill_busy[id]) if (spill_busy[id]) return 1'b0;
    return 1'b1;
  endfunction

  // One process checks and drives, so every step sees the values before the edge. It also
  // drives the reset, so that a request can go out in the first cycle after it.
  always @(posedge clk) begin
    if (evt.perf_node_fetch) node_fetch_events++;
    if (rst_n && u_harness.arvalid && u_harness.arready && u_harness.arid < axi_id_t'(NUM_MSHR))
      bus_node_reads++;
    if (reset_left > 0) begin
      reset_left <= reset_left - 1;
      reset_requesters();
      init_done <= 1'b0;
      rst_n <= (reset_left == 1);
      if (reset_left == 1) begin
        drive_requests(1'b1);
        init_left <= init_delay;
        init_done <= (init_delay == 0);
      end
    end else begin
      if (init_left > 0) begin
        init_left <= init_left - 1;
        init_done <= (init_left == 1);
      end
      monitor_responses();
      if ((u_harness.arvalid || u_harness.awvalid || u_harness.wvalid || u_harness.rready ||
           u_harness.bready) && !u_harness.u_dut.enable_q) begin
        early_bus_cycles++;
      end
      drive_requests(1'b0);
    end
  end

  task automatic drain(string phase);
    int waited;
    @(negedge clk);
    traffic_on = 1'b0;
    waited = 0;
    while (!idle() && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!idle()) begin
      u_log.fail($sformatf("%s: requests still outstanding after %0d cycles", phase, DRAIN_LIMIT));
    end
    u_log.run_cycles(4);
    $display("tb_mem_full: %s drained in %0d cycles: %0d fills, %0d refills, %0d spills done",
             phase, waited, fills_done, refills_done, spills_done);
  endtask

  // Hold reset for some cycles and end initialization the given number of cycles after it
  task automatic reset_pulse(int cycles_low, int delay);
    @(negedge clk);
    init_delay = delay;
    reset_left = cycles_low + 1;
    wait (reset_left == 0);
    @(negedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    init_done = 1'b0;
    reset_left = 9;
    init_left = 0;
    init_delay = 30;
    traffic_on = 1'b1;
    fill_pct = 60;
    refill_pct = 40;
    spill_pct = 40;
    spill_w_pct = 70;
    fill_valid = 1'b0;
    refill_valid = 1'b0;
    spill_aw_valid = 1'b0;
    spill_w_valid = 1'b0;
    last_client = -1;
    first_request_pending = 1'b0;

    // Place errors on whole lines, single beats of a line, refill groups and spill groups
    add_region(FILL_BASE + addr_t'(100 * LINE_BYTES), 2 * LINE_BYTES, AXI_SLVERR);
    add_region(FILL_BASE + addr_t'(200 * LINE_BYTES), 2 * LINE_BYTES, AXI_DECERR);
    add_region(FILL_BASE + addr_t'(300 * LINE_BYTES + 2 * BEAT_BYTES), BEAT_BYTES, AXI_SLVERR);
    add_region(FILL_BASE + addr_t'(301 * LINE_BYTES), BEAT_BYTES, AXI_DECERR);
    add_region(READ_BASE + addr_t'(0 * GROUP_BYTES), 64 * GROUP_BYTES, AXI_SLVERR);
    add_region(READ_BASE + addr_t'(64 * GROUP_BYTES), 64 * GROUP_BYTES, AXI_DECERR);
    add_region(SPILL_BASE + addr_t'(14 * SPILL_STRIDE), 2 * GROUP_BYTES, AXI_DECERR);
    add_region(SPILL_BASE + addr_t'(15 * SPILL_STRIDE), 2 * GROUP_BYTES, AXI_SLVERR);

    // Requests wait from the first cycle after reset until initialization ends
    $display("tb_mem_full: reset, requests held until initialization ends");
    wait (reset_left == 0);
    u_log.run_cycles(6000);
    drain("random traffic");
    if (first_request_done != 1)
      u_log.fail("the request of the first cycle after reset did not finish");

    $display("tb_mem_full: heavy backpressure on every channel");
    @(negedge clk);
    u_harness.set_backpressure(15, 25);
    traffic_on = 1'b1;
    u_log.run_cycles(5000);
    drain("backpressure");

    $display("tb_mem_full: full rate, short latency");
    @(negedge clk);
    u_harness.set_backpressure(100, 100);
    u_harness.u_memory.latency_min = 60;
    u_harness.u_memory.latency_max = 70;
    fill_pct = 100;
    refill_pct = 100;
    spill_pct = 100;
    spill_w_pct = 100;
    traffic_on = 1'b1;
    u_log.run_cycles(3000);
    drain("full rate");
    u_harness.u_memory.latency_min = 60;
    u_harness.u_memory.latency_max = 200;
    fill_pct = 60;
    refill_pct = 40;
    spill_pct = 40;
    spill_w_pct = 70;

    // Reset in mid-traffic, then a request in the first cycle after it
    $display("tb_mem_full: reset in mid-traffic");
    @(negedge clk);
    u_harness.set_backpressure(70, 80);
    traffic_on = 1'b1;
    u_log.run_cycles(1500 + int'($urandom_range(200)));
    reset_pulse(3, 0);
    u_log.run_cycles(3000);
    drain("after reset");
    if (first_request_done != 2)
      u_log.fail("the request of the first cycle after reset did not finish");
    if (bus_node_reads != node_fetch_events) begin
      u_log.fail($sformatf(
                 "%0d node reads on the bus, %0d fetch events", bus_node_reads, node_fetch_events));
    end

    $display("tb_mem_full: coverage");
    u_log.require(fills_done, "fill bursts checked");
    u_log.require(refills_done, "refill bursts checked");
    u_log.require(spills_done, "spill bursts checked");
    u_log.require(beats_checked, "read beats checked against memory");
    u_log.require(refill_from_spill, "refill beats of spilled data");
    u_log.require(u_harness.u_memory.stat_interleaved, "interleaved read bursts");
    u_log.require(u_harness.u_memory.stat_reordered, "reordered read bursts");
    u_log.require(client_switches, "switches between read clients");
    u_log.require(fill_slverr, "fill SLVERR beats");
    u_log.require(fill_decerr, "fill DECERR beats");
    u_log.require(refill_slverr, "refill SLVERR beats");
    u_log.require(refill_decerr, "refill DECERR beats");
    u_log.require(spill_slverr, "spill SLVERR responses");
    u_log.require(spill_decerr, "spill DECERR responses");
    u_log.require(u_harness.u_memory.stat_aw_stalls, "AW stall cycles");
    u_log.require(u_harness.u_memory.stat_w_stalls, "W stall cycles");
    u_log.require(u_harness.u_memory.stat_ar_stalls, "AR stall cycles");
    u_log.require(node_fetch_events, "node fetch events");
    $display("tb_mem_full:   refill beats of unknown groups: %0d", refill_unknown);
    if (early_bus_cycles != 0)
      u_log.fail($sformatf("%0d bus cycles before initialization ended", early_bus_cycles));
    if (u_harness.u_memory.stat_protocol_errors != 0)
      u_log.fail("memory model saw protocol errors");

    u_log.verdict();
    $finish;
  end

endmodule
