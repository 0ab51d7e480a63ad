// Memory port testbench, sort-only build
module tb_mem_sort;
  import bhr_pkg::*;
  import mem_tb_pkg::*;

  localparam int ENTRY_BYTES = 1024;
  localparam int HEADER_BYTES = 16;
  localparam int RAY_BYTES = 48;
  localparam int MAX_PENDING = 6;
  localparam int TABLE_ENTRIES = 8;
  localparam int STALL_LIMIT = 3000;

  // Ray fields by bit position, as the ray format gives them
  localparam int RAY_TAG_LSB = 256;
  localparam int RAY_CTX_LSB = 288;

  typedef struct {
    int ctx;
    bit epoch;
    int bin;
    int count;
    logic [RAY_W-1:0] rays[PACKET_MAX];
  } packet_t;

  typedef struct {
    packet_t pkt;
    bit marked;
    bit resolved;
    bit returned[PACKET_MAX];
    int returned_count;
    bit after_rewind;
  } record_t;

  logic clk;
  logic rst_n;

  bhr_axi_rd_if fill_rd ();
  bhr_axi_rd_if refill_rd ();
  bhr_axi_wr_if spill_wr ();
  bhr_pkt_if pkt ();
  bhr_vr_if #(.T(hit_t)) fault_res ();
  bhr_evt_if evt ();

  // Ring set-up and software read pointers
  ring_cfg_t [NUM_CTX-1:0] ring;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] rptr;
  bit hold_rptr[NUM_CTX];
  int software_pct;

  // Bin manager model
  packet_t pending[NUM_CTX][$];
  logic [NUM_CTX-1:0][PKT_COUNT_W-1:0] head_count;
  logic pkt_valid;
  pkt_ray_t pkt_beat;
  bit streaming;
  packet_t current;
  int current_index;
  int pick_next;
  logic [TAG_W-1:0] next_tag[NUM_CTX];
  logic generate_on;
  int generate_pct;
  int ctx_weight[NUM_CTX];
  int min_rays;
  int max_rays;
  int ray_valid_pct;
  int result_ready_pct;
  logic result_ready;

  // Scoreboard
  record_t sent[NUM_CTX][$];
  logic [RING_PTR_W-1:0] published[NUM_CTX];
  logic [RING_PTR_W-1:0] last_iptr[NUM_CTX];
  bit rewound[NUM_CTX];
  logic init_done;
  int reset_left;
  bit first_packet_pending;
  int first_packet_ctx;
  logic [TAG_W-1:0] first_packet_tag;

  // Results
  int cycles;
  int packets_sent;
  int packets_published;
  int packets_faulted;
  int rays_published;
  int rays_faulted;
  int bytes_checked;
  int fault_events;
  int slverr_events;
  int decerr_events;
  int episodes;
  int later_faulted;
  int rewinds;
  int published_after_rewind;
  int ring_full_cycles[NUM_CTX];
  int table_full_cycles;
  int full_table_starts;
  int full_table_faults;
  int result_stalls;
  int single_ray_packets;
  int filling_starts[NUM_CTX];
  longint last_start[NUM_CTX];
  int close_filling_starts;
  int full_packets;
  int ctx_published[NUM_CTX];
  int last_progress[NUM_CTX];
  int first_packets_done;
  int w_beats;
  int window_cycles;
  bit measure;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bhr_bench_log #(
      .NAME("tb_mem_sort")
  ) u_log (
      .clk   (clk),
      .cycles(cycles)
  );

  bhr_mem_harness #(
      .BUILD         (BUILD_SORT),
      .NODE_TRAFFIC  (1'b0),
      .PACKET_TRAFFIC(1'b1)
  ) u_harness (
      .clk      (clk),
      .rst_n    (rst_n),
      .ring     (ring),
      .ring_rptr(rptr),
      .init_done(init_done),
      .fill_rd  (fill_rd),
      .refill_rd(refill_rd),
      .spill_wr (spill_wr),
      .pkt      (pkt),
      .fault_res(fault_res),
      .evt      (evt)
  );

  assign pkt.valid = pkt_valid;
  assign pkt.data = pkt_beat;
  assign pkt.head_count = head_count;
  assign fault_res.ready = result_ready;


  function automatic int ring_size(int ctx);
    return 1 << ring[ctx].log2_entries;
  endfunction

  // Entry i of a ring is at base + 1 KB times i modulo the ring size
  function automatic addr_t entry_address(int ctx, logic [RING_PTR_W-1:0] seq);
    longint unsigned index;
    index = longint'(seq) % longint'(ring_size(ctx));
    return ring[ctx].base + addr_t'(index * ENTRY_BYTES);
  endfunction

  // Header byte k of an entry, from the header table of the ring entry format
  function automatic logic [7:0] header_byte(packet_t p, logic [RING_PTR_W-1:0] seq, int k);
    case (k)
      0: return {5'b0, p.epoch, 2'(p.ctx)};
      1: return 8'(p.bin);
      2: return 8'(p.count);
      4: return seq[7:0];
      5: return seq[15:8];
      6: return seq[23:16];
      7: return seq[31:24];
      default: return 8'h00;
    endcase
  endfunction

  function automatic packet_t new_packet(int ctx);
    packet_t p;
    int span;
    p.ctx = ctx;
    p.epoch = chance(50);
    p.bin = int'($urandom_range(NUM_BINS_SORT - 1));
    span = max_rays - min_rays;
    p.count = min_rays + int'($urandom_range(span));
    if (chance(20)) p.count = max_rays;
    for (int j = 0; j < PACKET_MAX; j++) begin
      logic [RAY_W-1:0] bits;
      for (int word = 0; word < RAY_W / 32; word++) begin
        bits[32*word+:32] = $urandom;
      end
      bits[RAY_TAG_LSB+:TAG_W] = next_tag[ctx];
      bits[RAY_CTX_LSB+:CTX_W] = CTX_W'(ctx);
      if (j < p.count) next_tag[ctx] = next_tag[ctx] + 1'b1;
      p.rays[j] = bits;
    end
    return p;
  endfunction

  function automatic int find_tag(int ctx, logic [TAG_W-1:0] tag, ref int ray);
    for (int index = 0; index < sent[ctx].size(); index++) begin
      if (sent[ctx][index].marked && !sent[ctx][index].resolved) begin
        for (int j = 0; j < sent[ctx][index].pkt.count; j++) begin
          if (sent[ctx][index].pkt.rays[j][RAY_TAG_LSB+:TAG_W] == tag &&
              !sent[ctx][index].returned[j]) begin
            ray = j;
            return index;
          end
        end
      end
    end
    return -1;
  endfunction

  // Compare a published entry with the packet, byte for byte, and its burst length
  function automatic void check_entry(record_t r, logic [RING_PTR_W-1:0] seq);
    addr_t addr;
    addr = entry_address(r.pkt.ctx, seq);
    for (int k = 0; k < HEADER_BYTES; k++) begin
      logic [7:0] got;
      got = u_harness.u_memory.peek_byte(addr + addr_t'(k));
      if (got !== header_byte(r.pkt, seq, k)) begin
        u_log.fail($sformatf(
                   "context %0d entry %0d header byte %0d: %h, expected %h",
                   r.pkt.ctx,
                   seq,
                   k,
                   got,
                   header_byte(
                       r.pkt, seq, k
                   )
                   ));
        return;
      end
    end
    for (int j = 0; j < r.pkt.count; j++) begin
      for (int k = 0; k < RAY_BYTES; k++) begin
        logic [7:0] got;
        got = u_harness.u_memory.peek_byte(addr + addr_t'(HEADER_BYTES + RAY_BYTES * j + k));
        if (got !== r.pkt.rays[j][8*k+:8]) begin
          u_log.fail($sformatf(
                     "context %0d entry %0d ray %0d byte %0d: %h, expected %h",
                     r.pkt.ctx,
                     seq,
                     j,
                     k,
                     got,
                     r.pkt.rays[j][8*k+:8]
                     ));
          return;
        end
      end
    end
    bytes_checked += HEADER_BYTES + RAY_BYTES * r.pkt.count;
    if (!u_harness.u_memory.last_write.exists(addr)) begin
      u_log.fail($sformatf("context %0d entry %0d: no write at %h", r.pkt.ctx, seq, addr));
    end else if (u_harness.u_memory.last_write[addr].beats != 1 + RAY_BEATS * r.pkt.count ||
                 int'(u_harness.u_memory.last_write[addr].id) != AXI_WID_PACKET_BASE + r.pkt.ctx ||
                 u_harness.u_memory.last_write[addr].resp != AXI_OKAY) begin
      u_log.fail($sformatf(
                 "context %0d entry %0d: burst of %0d beats on ID %0d, resp %0d",
                 r.pkt.ctx,
                 seq,
                 u_harness.u_memory.last_write[addr].beats,
                 u_harness.u_memory.last_write[addr].id,
                 u_harness.u_memory.last_write[addr].resp
                 ));
    end
  endfunction

  // Check everything that the block reported in the last cycle
  function automatic void monitor();
    // Record packet starts on the intake
    if (pkt_valid && pkt.ready && pkt_beat.sop) begin
      record_t r;
      r.pkt = current;
      r.marked = 1'b0;
      r.resolved = 1'b0;
      r.returned_count = 0;
      r.after_rewind = rewound[current.ctx];
      foreach (r.returned[j]) r.returned[j] = 1'b0;
      sent[current.ctx].push_back(r);
      packets_sent++;
      if (current.count == 1) single_ray_packets++;
      if (current.count == PACKET_MAX) full_packets++;
    end

    // Match each publication with the oldest packet of its context that is not due to fail
    if (evt.publish_valid) begin
      int ctx;
      int index;
      ctx   = int'(evt.publish_ctx);
      index = -1;
      for (int i = 0; i < sent[ctx].size(); i++) begin
        if (!sent[ctx][i].resolved && !sent[ctx][i].marked) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        u_log.fail($sformatf("context %0d published with no packet outstanding", ctx));
      end else begin
        record_t r;
        r = sent[ctx][index];
        if (evt.publish_count != PKT_COUNT_W'(r.pkt.count) || evt.publish_epoch != r.pkt.epoch) begin
          u_log.fail($sformatf(
                     "context %0d published %0d rays of epoch %0d, expected %0d of epoch %0d",
                     ctx,
                     evt.publish_count,
                     evt.publish_epoch,
                     r.pkt.count,
                     r.pkt.epoch
                     ));
        end
        check_entry(r, published[ctx]);
        sent[ctx][index].resolved = 1'b1;
        published[ctx] = published[ctx] + 1'b1;
        packets_published++;
        ctx_published[ctx]++;
        last_progress[ctx] = cycles;
        rays_published += r.pkt.count;
        if (r.after_rewind) published_after_rewind++;
        if (first_packet_pending && ctx == first_packet_ctx &&
            r.pkt.rays[0][RAY_TAG_LSB+:TAG_W] == first_packet_tag) begin
          first_packet_pending = 1'b0;
          first_packets_done++;
        end
      end
    end

    // Mark the failed packet and every later one accepted so far as due to come back as FAULT
    if (evt.mem_fault_valid) begin
      int ctx;
      int marked;
      ctx = int'(evt.mem_fault.ctx);
      fault_events++;
      if (evt.mem_fault.kind != FAULT_PACKET) u_log.fail("fault kind is not PACKET");
      if (evt.mem_fault.resp == AXI_SLVERR) slverr_events++;
      else if (evt.mem_fault.resp == AXI_DECERR) decerr_events++;
      else u_log.fail($sformatf("fault with resp %0d", evt.mem_fault.resp));
      if (!error_address(evt.mem_fault.addr, evt.mem_fault.resp, ctx)) begin
        u_log.fail($sformatf(
                   "fault at %h resp %0d is not an injected error of context %0d",
                   evt.mem_fault.addr,
                   evt.mem_fault.resp,
                   ctx
                   ));
      end
      marked = 0;
      for (int i = 0; i < sent[ctx].size(); i++) begin
        if (!sent[ctx][i].resolved && !sent[ctx][i].marked) begin
          sent[ctx][i].marked = 1'b1;
          marked++;
        end
      end
      if (marked == TABLE_ENTRIES) full_table_faults++;
      if (marked > 0) begin
        episodes++;
        later_faulted += marked - 1;
        rewound[ctx] = 1'b1;
      end
    end

    // Take each ray of a failed packet exactly once as a FAULT result
    if (fault_res.valid && result_ready) begin
      hit_t h;
      int   ctx;
      int   ray;
      int   index;
      h   = fault_res.data;
      ctx = int'(h.ctx);
      if (h.status != ST_FAULT || h.inst_id != INST_NONE || h.t != '0 || h.u != '0 ||
          h.v != '0 || h.prim_id != '0 || h.front_face || h.rsvd != '0) begin
        u_log.fail($sformatf("badly formed FAULT result %h", h));
      end
      index = find_tag(ctx, h.tag, ray);
      if (index < 0) begin
        u_log.fail($sformatf("FAULT for context %0d tag %h, which is not due to fail", ctx, h.tag));
      end else begin
        if (h.epoch != sent[ctx][index].pkt.epoch) u_log.fail("FAULT result with the wrong epoch");
        sent[ctx][index].returned[ray] = 1'b1;
        sent[ctx][index].returned_count++;
        last_progress[ctx] = cycles;
        rays_faulted++;
        if (sent[ctx][index].returned_count == sent[ctx][index].pkt.count) begin
          sent[ctx][index].resolved = 1'b1;
          packets_faulted++;
        end
      end
    end
    if (fault_res.valid && !result_ready) result_stalls++;

    // Count first rays on the intake, offered or held after their start, with a full table
    if (pkt_beat.sop === 1'b1) begin
      int ctx;
      ctx = int'(pkt_beat.ray.ctx);
      if (evt.ring_iptr[ctx] - evt.ring_wptr[ctx] == RING_PTR_W'(TABLE_ENTRIES))
        full_table_starts++;
    end

    // Check the pointers
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      logic [RING_PTR_W-1:0] fill;
      if (evt.ring_wptr[ctx] != published[ctx]) begin
        u_log.fail($sformatf(
                   "context %0d RING_WPTR %0d after %0d publications",
                   ctx,
                   evt.ring_wptr[ctx],
                   published[ctx]
                   ));
      end
      fill = evt.ring_iptr[ctx] - rptr[ctx];
      if (fill > RING_PTR_W'(ring_size(ctx))) begin
        u_log.fail($sformatf("context %0d issued %0d entries beyond the read pointer", ctx, fill));
      end
      if (fill == RING_PTR_W'(ring_size(ctx))) begin
        ring_full_cycles[ctx]++;
        if (pkt.take[ctx]) u_log.fail($sformatf("context %0d full but takes packets", ctx));
      end

      // Count a packet whose first ray is taken in this cycle, which take already includes
      if (pkt_valid && pkt.ready && pkt_beat.sop && int'(pkt_beat.ray.ctx) == ctx) begin
        if (fill == RING_PTR_W'(ring_size(ctx) - 1)) begin
          filling_starts[ctx]++;
          if (cycles - last_start[ctx] == 2) close_filling_starts++;
          if (pkt.take[ctx]) begin
            u_log.fail($sformatf("context %0d takes packets while its last ring entry starts", ctx));
          end
        end
        last_start[ctx] = cycles;
      end
      if (evt.ring_iptr[ctx] - evt.ring_wptr[ctx] == RING_PTR_W'(TABLE_ENTRIES)) begin
        table_full_cycles++;
      end
      if (evt.ring_iptr[ctx] != last_iptr[ctx] && evt.ring_iptr[ctx] != last_iptr[ctx] + 1'b1) begin
        rewinds++;
        if (evt.ring_iptr[ctx] != evt.ring_wptr[ctx]) begin
          u_log.fail($sformatf(
                     "context %0d issue pointer moved to %0d, not to RING_WPTR %0d",
                     ctx,
                     evt.ring_iptr[ctx],
                     evt.ring_wptr[ctx]
                     ));
        end
        if (!rewound[ctx]) u_log.fail($sformatf("context %0d rewound without a fault", ctx));
      end
      last_iptr[ctx] = evt.ring_iptr[ctx];

      // A context with work and a reading software never waits long
      if (pending[ctx].size() == 0 || hold_rptr[ctx]) last_progress[ctx] = cycles;
      if (cycles - last_progress[ctx] > STALL_LIMIT) begin
        u_log.fail($sformatf("context %0d made no progress for %0d cycles", ctx, STALL_LIMIT));
        last_progress[ctx] = cycles;
      end
      while (sent[ctx].size() > 0 && sent[ctx][0].resolved) void'(sent[ctx].pop_front());
    end

    if (u_harness.arvalid) u_log.fail("read address in the sort-only build");
    if (u_harness.wvalid && u_harness.wready) w_beats++;
    if (measure) window_cycles++;
  endfunction

  // Offer head counts, start a packet where take allows and stream it with gaps
  function automatic void drive_bin();
    if (pkt_valid && pkt.ready) begin
      current_index++;
      if (current_index == current.count) streaming = 1'b0;
    end
    if (!streaming) begin
      int pick;
      pick = -1;
      for (int step = 0; step < NUM_CTX; step++) begin
        int ctx;
        ctx = (pick_next + step) % NUM_CTX;
        if (head_count[ctx] != '0 && pkt.take[ctx] && pending[ctx].size() > 0) begin
          pick = ctx;
          break;
        end
      end
      if (pick >= 0) begin
        current = pending[pick].pop_front();
        current_index = 0;
        streaming = 1'b1;
        pick_next = (pick + 1) % NUM_CTX;
      end
    end
    if (streaming && (!pkt_valid || pkt.ready)) begin
      if (chance(ray_valid_pct)) begin
        pkt_beat.ray <= ray_t'(current.rays[current_index]);
        pkt_beat.epoch <= current.epoch;
        pkt_beat.bin <= BIN_W'(current.bin);
        pkt_beat.count <= PKT_COUNT_W'(current.count);
        pkt_beat.sop <= (current_index == 0);
        pkt_beat.eop <= (current_index == current.count - 1);
        pkt_valid <= 1'b1;
      end else begin
        pkt_valid <= 1'b0;
      end
    end else if (!streaming) begin
      pkt_valid <= 1'b0;
    end

    // New packets
    if (generate_on && chance(generate_pct)) begin
      int total;
      int draw;
      int ctx;
      total = 0;
      foreach (ctx_weight[c]) total += ctx_weight[c];
      draw = int'($urandom_range(total - 1));
      ctx  = 0;
      while (draw >= ctx_weight[ctx]) begin
        draw -= ctx_weight[ctx];
        ctx++;
      end
      if (pending[ctx].size() < MAX_PENDING) pending[ctx].push_back(new_packet(ctx));
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      head_count[ctx] <= (pending[ctx].size() > 0) ? PKT_COUNT_W'(pending[ctx][0].count) : '0;
    end

    // Software reads the ring behind RING_WPTR
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (!hold_rptr[ctx] && rptr[ctx] != published[ctx] && chance(software_pct)) begin
        rptr[ctx] <= rptr[ctx] + 1'b1;
      end
    end
    result_ready <= chance(result_ready_pct);
  endfunction

  // Error injection, kept here to check the fault addresses
  typedef struct {
    addr_t addr;
    logic [1:0] resp;
    int ctx;
  } injected_t;

  injected_t injected[$];

  function automatic bit error_address(addr_t addr, logic [1:0] resp, int ctx);
    foreach (injected[i]) begin
      if (injected[i].addr == addr && injected[i].resp == resp && injected[i].ctx == ctx) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void inject(int ctx, int ahead, logic [1:0] resp);
    injected_t entry;
    entry.addr = entry_address(ctx, published[ctx] + RING_PTR_W'(ahead));
    entry.resp = resp;
    entry.ctx  = ctx;
    injected.push_back(entry);
    u_harness.u_memory.add_error(entry.addr, entry.addr + addr_t'(HEADER_BYTES - 1), resp, 1);
    $display("tb_mem_sort: %s on the next write of context %0d entry %0d at %h",
             resp == AXI_SLVERR ? "SLVERR" : "DECERR", ctx, published[ctx] + RING_PTR_W'(ahead),
             entry.addr);
  endfunction

  function automatic void reset_bench();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      pending[ctx].delete();
      sent[ctx].delete();
      published[ctx] = '0;
      last_iptr[ctx] = '0;
      last_progress[ctx] = cycles;
      rewound[ctx] = 1'b0;
      rptr[ctx] <= '0;
      head_count[ctx] <= '0;
    end
    streaming = 1'b0;
    pkt_valid <= 1'b0;
    result_ready <= 1'b0;
    first_packet_pending = 1'b0;
  endfunction

  // One process checks and drives, and it also drives the reset
  always @(posedge clk) begin
    if (reset_left > 0) begin
      reset_left <= reset_left - 1;
      reset_bench();
      init_done <= 1'b0;
      rst_n <= (reset_left == 1);
      if (reset_left == 1) begin
        packet_t p;
        // A packet waits from the first cycle after reset
        init_done <= 1'b1;
        p = new_packet(0);
        pending[0].push_back(p);
        head_count[0] <= PKT_COUNT_W'(p.count);
        first_packet_pending = 1'b1;
        first_packet_ctx = 0;
        first_packet_tag = p.rays[0][RAY_TAG_LSB+:TAG_W];
      end
    end else begin
      monitor();
      drive_bin();
    end
  end

  function automatic bit idle();
    if (streaming || pkt_valid || fault_res.valid) return 1'b0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (pending[ctx].size() != 0 || sent[ctx].size() != 0) return 1'b0;
      if (evt.ring_iptr[ctx] != evt.ring_wptr[ctx]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(string phase);
    int waited;
    @(negedge clk);
    generate_on = 1'b0;
    waited = 0;
    while (!idle() && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!idle()) begin
      u_log.fail($sformatf("%s: packets still outstanding after %0d cycles", phase, DRAIN_LIMIT));
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        $display("tb_mem_sort:   context %0d: %0d pending, %0d sent, issue %0d, complete %0d", ctx,
                 pending[ctx].size(), sent[ctx].size(), evt.ring_iptr[ctx], evt.ring_wptr[ctx]);
      end
    end
    u_log.run_cycles(4);
    $display("tb_mem_sort: %s drained in %0d cycles: %0d packets published, %0d failed", phase,
             waited, packets_published, packets_faulted);
  endtask

  task automatic reset_pulse(int cycles_low);
    @(negedge clk);
    reset_left = cycles_low + 1;
    wait (reset_left == 0);
    @(negedge clk);
  endtask

  task automatic set_traffic(int pct, int weight0, int weight1, int weight2, int weight3, int low,
                             int high);
    generate_on = 1'b1;
    generate_pct = pct;
    ctx_weight[0] = weight0;
    ctx_weight[1] = weight1;
    ctx_weight[2] = weight2;
    ctx_weight[3] = weight3;
    min_rays = low;
    max_rays = high;
  endtask

  // Port utilization with one context, packets of one size and a fixed latency
  task automatic measure_rate(int rays, int latency_cycles, int required_percent);
    int percent;
    @(negedge clk);
    u_harness.set_backpressure(100, 100);
    u_harness.u_memory.latency_min = latency_cycles;
    u_harness.u_memory.latency_max = latency_cycles;
    software_pct = 100;
    ray_valid_pct = 100;
    set_traffic(100, 0, 0, 1, 0, rays, rays);
    u_log.run_cycles(600);
    w_beats = 0;
    window_cycles = 0;
    measure = 1'b1;
    u_log.run_cycles(4000);
    measure = 1'b0;
    percent = (100 * w_beats) / window_cycles;
    $display("tb_mem_sort: %0d-ray packets, latency %0d: %0d data beats in %0d cycles (%0d%%)",
             rays, latency_cycles, w_beats, window_cycles, percent);
    if (percent < required_percent) u_log.fail("the write port idled with packets waiting");
    drain("rate");
  endtask

  // Fill the table of a context with entries of one size and fail the oldest. The intake keeps the
  // last accepted ray on its data lines while the ninth packet waits for room, and the failed entry
  // and the seven behind it must all return their own tags.
  task automatic full_table_fault(int ctx, int rays, int latency_cycles);
    int faulted_before;
    int published_before;
    int starts_before;
    int faults_before;
    @(negedge clk);
    $display("tb_mem_sort: oldest of eight %0d-ray entries of context %0d fails", rays, ctx);
    u_harness.set_backpressure(100, 100);
    u_harness.u_memory.latency_min = latency_cycles;
    u_harness.u_memory.latency_max = latency_cycles;
    software_pct = 100;
    ray_valid_pct = 100;
    result_ready_pct = 100;
    min_rays = rays;
    max_rays = rays;
    faulted_before = packets_faulted;
    published_before = packets_published;
    starts_before = full_table_starts;
    faults_before = full_table_faults;

    // Queue one packet more than the table holds
    inject(ctx, 0, AXI_SLVERR);
    for (int i = 0; i <= TABLE_ENTRIES; i++) pending[ctx].push_back(new_packet(ctx));
    drain("full table fault");
    u_harness.u_memory.clear_errors();

    // Check the case, the eight FAULT entries and the ninth entry published
    if (full_table_faults == faults_before) u_log.fail("no fault with eight entries in flight");
    if (rays == 1 && full_table_starts == starts_before) begin
      u_log.fail("no first ray was on the intake with a full table");
    end
    if (packets_faulted - faulted_before != TABLE_ENTRIES) begin
      u_log.fail($sformatf(
                 "%0d packets returned as FAULT, expected %0d",
                 packets_faulted - faulted_before,
                 TABLE_ENTRIES
                 ));
    end
    if (packets_published - published_before != 1) begin
      u_log.fail(
          $sformatf(
          "%0d packets published after the fault, expected 1", packets_published - published_before
          ));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    init_done = 1'b0;
    reset_left = 9;
    pkt_valid = 1'b0;
    result_ready = 1'b0;
    head_count = '0;
    rptr = '0;
    measure = 1'b0;
    generate_on = 1'b0;
    min_rays = 1;
    max_rays = PACKET_MAX;
    software_pct = 30;
    ray_valid_pct = 80;
    result_ready_pct = 60;
    pick_next = 0;
    foreach (hold_rptr[c]) hold_rptr[c] = 1'b0;
    foreach (next_tag[c]) next_tag[c] = TAG_W'($urandom);

    // Place one ring at the top of the address space, one off 4 KB alignment, one of a single entry
    ring[0].base = 40'hc0_1234_0000;
    ring[0].log2_entries = 3;
    ring[1].base = 40'hff_ffff_8000;
    ring[1].log2_entries = 2;
    ring[2].base = 40'h01_0000_0400;
    ring[2].log2_entries = 4;
    ring[3].base = 40'h55_aaaa_5c00;
    ring[3].log2_entries = 0;
    foreach (ring[c]) ring[c].watermark = '0;

    wait (reset_left == 0);
    $display("tb_mem_sort: four contexts, random packets and backpressure");
    set_traffic(30, 1, 1, 1, 1, 1, PACKET_MAX);
    u_log.run_cycles(8000);
    drain("random traffic");
    if (first_packets_done != 1)
      u_log.fail("the packet offered in the first cycle was not published");

    $display("tb_mem_sort: rings of contexts 1 and 3 held full");
    @(negedge clk);
    hold_rptr[1] = 1'b1;
    hold_rptr[3] = 1'b1;
    begin
      int before0;
      int before2;
      before0 = ctx_published[0];
      before2 = ctx_published[2];
      set_traffic(30, 1, 2, 1, 2, 1, PACKET_MAX);
      u_log.run_cycles(3000);
      if (ctx_published[0] == before0 || ctx_published[2] == before2) begin
        u_log.fail("contexts 0 and 2 stalled behind full rings");
      end
    end
    @(negedge clk);
    hold_rptr[1] = 1'b0;
    hold_rptr[3] = 1'b0;
    u_log.run_cycles(1000);
    drain("full rings");

    $display("tb_mem_sort: write errors among packets in flight");
    @(negedge clk);
    u_harness.u_memory.latency_min = 150;
    u_harness.u_memory.latency_max = 200;
    software_pct = 80;
    set_traffic(40, 2, 1, 3, 1, 1, 4);
    u_log.run_cycles(500);
    @(negedge clk);
    inject(2, 4, AXI_SLVERR);
    inject(0, 3, AXI_DECERR);
    u_log.run_cycles(1500);
    @(negedge clk);
    inject(3, 1, AXI_SLVERR);
    inject(1, 2, AXI_DECERR);
    inject(2, 9, AXI_DECERR);
    u_log.run_cycles(2000);
    drain("errors");
    u_harness.u_memory.clear_errors();
    u_harness.u_memory.latency_min = 60;
    u_harness.u_memory.latency_max = 200;

    $display("tb_mem_sort: heavy backpressure");
    @(negedge clk);
    u_harness.set_backpressure(15, 25);
    result_ready_pct = 20;
    set_traffic(30, 1, 1, 1, 1, 1, PACKET_MAX);
    u_log.run_cycles(2000);
    @(negedge clk);
    inject(0, 2, AXI_SLVERR);
    u_log.run_cycles(2000);
    drain("backpressure");
    u_harness.u_memory.clear_errors();
    result_ready_pct = 60;

    $display("tb_mem_sort: reset in mid-traffic");
    @(negedge clk);
    u_harness.set_backpressure(70, 80);
    set_traffic(40, 1, 1, 1, 1, 1, PACKET_MAX);
    u_log.run_cycles(1200 + int'($urandom_range(300)));
    @(negedge clk);
    inject(2, 1, AXI_SLVERR);
    u_log.run_cycles(200 + int'($urandom_range(100)));
    u_harness.u_memory.clear_errors();
    reset_pulse(3);
    set_traffic(30, 1, 1, 1, 1, 1, PACKET_MAX);
    u_log.run_cycles(3000);
    drain("after reset");
    if (first_packets_done != 2) u_log.fail("the packet offered after the reset was not published");

    $display("tb_mem_sort: port rate");
    measure_rate(PACKET_MAX, 200, 98);
    measure_rate(THRESHOLD_SMALL, 100, 98);
    measure_rate(1, 100, 0);

    $display("tb_mem_sort: single-ray packets of one context into a small ring");
    @(negedge clk);
    u_harness.u_memory.latency_min = 20;
    u_harness.u_memory.latency_max = 40;
    software_pct = 30;
    ray_valid_pct = 100;
    set_traffic(100, 0, 1, 0, 0, 1, 1);
    u_log.run_cycles(3000);
    drain("single-ray packets");
    ray_valid_pct = 80;

    $display("tb_mem_sort: write error with a full table");
    full_table_fault(2, 1, 400);
    full_table_fault(2, PACKET_MAX, 600);
    result_ready_pct = 60;

    $display("tb_mem_sort: coverage");
    u_log.require(packets_published, "packets published");
    u_log.require(rays_published, "rays published");
    u_log.require(bytes_checked, "ring bytes checked");
    u_log.require(single_ray_packets, "single-ray packets");
    u_log.require(full_packets, "16-ray packets");
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      u_log.require(ctx_published[ctx], $sformatf("packets of context %0d published", ctx));
    end
    u_log.require(slverr_events, "SLVERR faults");
    u_log.require(decerr_events, "DECERR faults");
    u_log.require(episodes, "fault episodes");
    u_log.require(later_faulted, "later packets in flight faulted");
    u_log.require(rays_faulted, "FAULT results");
    u_log.require(rewinds, "issue pointer rewinds");
    u_log.require(published_after_rewind, "packets published after a rewind");
    u_log.require(ring_full_cycles[1], "full-ring cycles of context 1");
    u_log.require(ring_full_cycles[3], "full-ring cycles of context 3");
    u_log.require(filling_starts[1], "starts of the last ring entry of context 1");
    u_log.require(close_filling_starts, "starts of a last ring entry two cycles after a start");
    u_log.require(table_full_cycles, "cycles with eight entries in flight");
    u_log.require(full_table_starts, "first rays on the intake with eight entries in flight");
    u_log.require(full_table_faults, "faults with eight entries in flight");
    u_log.require(result_stalls, "FAULT result stall cycles");
    u_log.require(u_harness.u_memory.stat_aw_stalls, "AW stall cycles");
    u_log.require(u_harness.u_memory.stat_w_stalls, "W stall cycles");
    if (u_harness.u_memory.stat_protocol_errors != 0)
      u_log.fail("memory model saw protocol errors");

    u_log.verdict();
    $finish;
  end

endmodule
