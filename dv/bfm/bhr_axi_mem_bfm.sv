// AXI4 memory slave
module bhr_axi_mem_bfm
  import bhr_pkg::*;
  import bhr_model_pkg::*;
  import bhr_bfm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [    ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [    ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    input  logic                  arvalid,
    output logic                  arready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;
  localparam logic [3:0] EXPECTED_CACHE = 4'b0011;
  localparam int READ_ID_LAST = AXI_RID_REFILL_BASE + NUM_REFILL_IDS - 1;
  localparam int WRITE_ID_LAST = AXI_WID_PACKET_BASE + NUM_CTX - 1;

  typedef struct {
    axi_id_t id;
    addr_t addr;
    int beats;
    int sent;
    longint due;
    int error_beat;
    axi_resp_e error_resp;
    logic held;
  } read_burst_t;

  typedef struct {
    axi_id_t id;
    addr_t addr;
    int beats;
    longint aw_cycle;
  } write_addr_t;


  typedef struct {
    axi_write_t burst;
    longint due;
  } write_resp_t;

  // Address window that answers with an error; count < 0 never runs out
  typedef struct {
    addr_t low;
    addr_t high;
    logic on_write;
    axi_resp_e resp;
    int count;
  } error_rule_t;


  // Settings
  bhr_mem_image mem = new();
  int unsigned latency_min = 60;
  int unsigned latency_max = 200;
  int unsigned ar_ready_percent = 70;
  int unsigned aw_ready_percent = 70;
  int unsigned w_ready_percent = 70;
  int unsigned r_valid_percent = 80;
  int unsigned b_valid_percent = 80;
  int unsigned read_error_permille = 0;
  int unsigned write_error_permille = 0;
  int unsigned error_id_low = 0;
  int unsigned error_id_high = NUM_IDS - 1;
  logic error_all_beats = 1'b0;
  logic quiet = 1'b0;
  logic ready_in_reset = 1'b0;
  logic stray_in_reset = 1'b0;
  addr_t watch_low[2] = '{'1, '1};
  addr_t watch_high[2] = '{'0, '0};

  // Reads that start in the hold window get no beat while hold_reads is set
  addr_t hold_low = '1;
  addr_t hold_high = '0;
  logic hold_reads = 1'b0;
  int unsigned held_count = 0;

  // State
  longint cycle;
  read_burst_t reads[$];
  write_addr_t write_addrs[$];
  axi_write_t write_now;
  logic write_open;
  write_resp_t write_resps[$];
  error_rule_t rules[$];
  axi_error_t injected[$];
  axi_write_t write_log[$];

  // Statistics and rule violations
  longint ar_count;
  longint aw_count;
  longint node_reads;
  longint read_beats;
  longint write_beats;
  longint watch_reads[2];
  int unsigned violations;
  int unsigned violations_expected;
  int unsigned outstanding_per_id[2][NUM_IDS];

  // Previous cycle of each request channel, for the stability checks
  logic ar_held;
  logic aw_held;
  logic w_held;
  logic [AXI_ID_W+ADDR_W+AXI_LEN_W+3+2+4+3-1:0] ar_last;
  logic [AXI_ID_W+ADDR_W+AXI_LEN_W+3+2+4+3-1:0] aw_last;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_last;
  logic stray_up;

  initial begin
    cycle = 0;
    stray_up = 1'b0;
  end

  function automatic void violation(string text);
    violations++;
    if (violations > violations_expected) $error("axi bfm: %s", text);
    else if (!quiet) $display("axi bfm: expected violation: %s", text);
  endfunction

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    return (high <= low) ? low : $urandom_range(high, low);
  endfunction

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  // Rules
  function automatic void add_error_rule(addr_t low, addr_t high, logic on_write, axi_resp_e resp,
                                         int count);
    error_rule_t rule;
    rule.low = low;
    rule.high = high;
    rule.on_write = on_write;
    rule.resp = resp;
    rule.count = count;
    rules.push_back(rule);
  endfunction

  function automatic void clear_error_rules();
    rules.delete();
    read_error_permille = 0;
    write_error_permille = 0;
    error_id_low = 0;
    error_id_high = NUM_IDS - 1;
  endfunction

  function automatic axi_resp_e pick_error(axi_id_t id, addr_t addr, int beats, logic on_write);
    addr_t last;
    last = addr + addr_t'(beats * BEAT_BYTES - 1);
    foreach (rules[i]) begin
      if ((rules[i].on_write != on_write) || (rules[i].count == 0)) continue;
      if ((last < rules[i].low) || (addr > rules[i].high)) continue;
      if (rules[i].count > 0) rules[i].count--;
      return rules[i].resp;
    end
    if ((int'(id) < int'(error_id_low)) || (int'(id) > int'(error_id_high))) return AXI_OKAY;
    if ($urandom_range(999, 0) < (on_write ? write_error_permille : read_error_permille)) begin
      return chance(50) ? AXI_SLVERR : AXI_DECERR;
    end
    return AXI_OKAY;
  endfunction

  function automatic void note_error(axi_id_t id, addr_t addr, logic on_write, axi_resp_e resp);
    axi_error_t entry;
    entry.cycle = cycle;
    entry.id = id;
    entry.addr = addr;
    entry.on_write = on_write;
    entry.resp = resp;
    injected.push_back(entry);
    if (!quiet) begin
      $display("axi bfm: cycle %0d %s error %s on id %0d address %h", cycle,
               on_write ? "write" : "read", resp.name(), id, addr);
    end
  endfunction

  // Checks of one request against the AXI rules and the port's burst shapes
  function automatic void check_request(logic on_write, axi_id_t id, addr_t addr,
                                        logic [AXI_LEN_W-1:0] len, logic [2:0] size,
                                        logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
    string name;
    int beats;
    int align;
    name  = on_write ? "AW" : "AR";
    beats = int'(len) + 1;
    if (burst != AXI_BURST_INCR)
      violation($sformatf("%s id %0d burst %0d is not INCR", name, id, burst));
    if (size != AXI_SIZE_16B)
      violation($sformatf("%s id %0d size %0d is not 16 bytes", name, id, size));
    if (cache != EXPECTED_CACHE) violation($sformatf("%s id %0d cache %b", name, id, cache));
    if (prot != 3'b000) violation($sformatf("%s id %0d prot %b", name, id, prot));
    if ((int'(addr[11:0]) + beats * BEAT_BYTES) > PAGE_BYTES) begin
      violation($sformatf("%s id %0d address %h, %0d beats cross 4 KB", name, id, addr, beats));
    end

    // burst shape of each ID range
    align = 0;
    if (!on_write) begin
      if (int'(id) < NUM_MSHR) begin
        if (beats != BEATS_PER_LINE)
          violation($sformatf("AR id %0d line read of %0d beats", id, beats));
        align = LINE_BYTES;
      end else if (int'(id) <= READ_ID_LAST) begin
        if (beats != 2) violation($sformatf("AR id %0d refill of %0d beats", id, beats));
        align = 32;
      end else begin
        violation($sformatf("AR id %0d is outside the read ID map", id));
      end
    end else begin
      if (int'(id) < AXI_WID_PACKET_BASE) begin
        if (beats != 2) violation($sformatf("AW id %0d spill of %0d beats", id, beats));
        align = 32;
      end else if (int'(id) <= WRITE_ID_LAST) begin
        if ((beats < 1 + RAY_BEATS) || (beats > 1 + RAY_BEATS * PACKET_MAX) ||
            (((beats - 1) % RAY_BEATS) != 0)) begin
          violation($sformatf("AW id %0d ring entry of %0d beats", id, beats));
        end
        align = RING_ENTRY_BYTES;
      end else begin
        violation($sformatf("AW id %0d is outside the write ID map", id));
      end
    end
    if ((align != 0) && ((addr % addr_t'(align)) != 0)) begin
      violation($sformatf("%s id %0d address %h is not aligned to %0d bytes", name, id, addr, align
                ));
    end
  endfunction

  // Queries for the testbench
  function automatic int outstanding();
    return reads.size() + write_addrs.size() + write_resps.size() + (write_open ? 1 : 0);
  endfunction

  function automatic int reads_outstanding(int id_low, int id_high);
    int count;
    count = 0;
    foreach (reads[i]) if ((int'(reads[i].id) >= id_low) && (int'(reads[i].id) <= id_high)) count++;
    return count;
  endfunction

  function automatic int spills_outstanding();
    int count;
    count = 0;
    for (int id = AXI_WID_SPILL_BASE; id < AXI_WID_SPILL_BASE + NUM_SPILL_IDS; id++) begin
      count += int'(outstanding_per_id[1][id]);
    end
    return count;
  endfunction

  function automatic void clear_stats();
    ar_count = 0;
    aw_count = 0;
    node_reads = 0;
    read_beats = 0;
    write_beats = 0;
  endfunction

  // Read beat to send: the oldest burst of each ID may go, in any order across IDs
  function automatic int pick_read();
    int candidates[$];
    logic seen[NUM_IDS];
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (reads[i]) begin
      if (seen[reads[i].id]) continue;
      seen[reads[i].id] = 1'b1;
      if ((reads[i].due <= cycle) && !(reads[i].held && hold_reads)) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  function automatic int pick_write_resp();
    int candidates[$];
    logic seen[NUM_IDS];
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (write_resps[i]) begin
      if (seen[write_resps[i].burst.id]) continue;
      seen[write_resps[i].burst.id] = 1'b1;
      if (write_resps[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  function automatic void drop_all();
    reads.delete();
    write_addrs.delete();
    write_resps.delete();
    write_open = 1'b0;
    foreach (outstanding_per_id[kind, id]) outstanding_per_id[kind][id] = 0;
  endfunction

  always @(posedge clk) begin
    int index;
    read_burst_t burst;
    write_addr_t addr_entry;
    write_resp_t resp_entry;
    axi_resp_e resp;
    addr_t beat_addr;

    cycle <= cycle + 1;
    if (!rst_n) begin
      // the memory system is reset with the block and drops every transaction; readies and a
      // stray read beat and write response may be held through reset, to show that none is taken
      drop_all();
      arready <= ready_in_reset;
      awready <= ready_in_reset;
      wready <= ready_in_reset;
      rvalid <= stray_in_reset;
      bvalid <= stray_in_reset;
      rlast <= stray_in_reset;
      rid <= '0;
      rdata <= stray_in_reset ? '1 : '0;
      rresp <= '0;
      bid <= '0;
      bresp <= '0;
      stray_up <= stray_in_reset;
      ar_held <= 1'b0;
      aw_held <= 1'b0;
      w_held <= 1'b0;
    end else begin
      // stability of requests held without ready
      if (ar_held && (!arvalid || (ar_last != {arid, araddr, arlen, arsize, arburst, arcache, arprot}))) begin
        violation("AR changed or dropped before arready");
      end
      if (aw_held && (!awvalid || (aw_last != {awid, awaddr, awlen, awsize, awburst, awcache, awprot}))) begin
        violation("AW changed or dropped before awready");
      end
      if (w_held && (!wvalid || (w_last != {wdata, wstrb, wlast}))) begin
        violation("W changed or dropped before wready");
      end
      ar_held <= arvalid && !arready;
      aw_held <= awvalid && !awready;
      w_held  <= wvalid && !wready;
      ar_last <= {arid, araddr, arlen, arsize, arburst, arcache, arprot};
      aw_last <= {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
      w_last  <= {wdata, wstrb, wlast};

      // read address
      if (arvalid && arready) begin
        check_request(1'b0, arid, araddr, arlen, arsize, arburst, arcache, arprot);
        if ((int'(arid) < NUM_MSHR) && (outstanding_per_id[0][arid] != 0)) begin
          violation($sformatf("AR id %0d issued while its line read is outstanding", arid));
        end
        if ((int'(arid) >= AXI_RID_REFILL_BASE) && (reads_outstanding(
                AXI_RID_REFILL_BASE, READ_ID_LAST
            ) >= NUM_REFILL_IDS)) begin
          violation("more than 16 refills outstanding");
        end
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.sent = 0;
        burst.due = cycle + longint'(draw(latency_min, latency_max));
        burst.error_resp = pick_error(arid, araddr, burst.beats, 1'b0);
        burst.error_beat = (burst.error_resp == AXI_OKAY) ? -1 : draw(0, burst.beats - 1);
        burst.held = (araddr >= hold_low) && (araddr <= hold_high);
        if (burst.held) held_count++;
        reads.push_back(burst);
        outstanding_per_id[0][arid]++;
        ar_count++;
        if (int'(arid) < NUM_MSHR) begin
          node_reads++;
          foreach (watch_reads[w]) begin
            if ((araddr >= watch_low[w]) && (araddr <= watch_high[w])) watch_reads[w]++;
          end
        end
      end

      // a stray beat or response from reset is gone in the first cycle after it, with the
      // memory's own reset
      if (stray_up) begin
        rvalid <= 1'b0;
        bvalid <= 1'b0;
        rlast <= 1'b0;
        stray_up <= 1'b0;
      end else if (!rvalid || rready) begin
        rvalid <= 1'b0;
        index = chance(r_valid_percent) ? pick_read() : -1;
        if (index >= 0) begin
          burst = reads[index];
          beat_addr = burst.addr + addr_t'(burst.sent * BEAT_BYTES);
          rvalid <= 1'b1;
          rid <= burst.id;
          rdata <= mem.read_word(beat_addr);
          rresp <= ((burst.error_beat == burst.sent) ||
                    (error_all_beats && (burst.error_resp != AXI_OKAY))) ?
              burst.error_resp : AXI_OKAY;

          // the error is logged when the master first sees it
          if (burst.error_beat == burst.sent)
            note_error(burst.id, burst.addr, 1'b0, burst.error_resp);
          rlast <= (burst.sent == burst.beats - 1);
          read_beats++;
          burst.sent++;
          if (burst.sent == burst.beats) begin
            reads.delete(index);
            outstanding_per_id[0][burst.id]--;
          end else begin
            reads[index] = burst;
          end
        end
      end

      // write address
      if (awvalid && awready) begin
        check_request(1'b1, awid, awaddr, awlen, awsize, awburst, awcache, awprot);
        if ((int'(awid) < AXI_WID_PACKET_BASE) && (spills_outstanding() >= NUM_SPILL_IDS)) begin
          violation("more than 16 spills outstanding");
        end
        addr_entry.id = awid;
        addr_entry.addr = awaddr;
        addr_entry.beats = int'(awlen) + 1;
        addr_entry.aw_cycle = cycle;
        write_addrs.push_back(addr_entry);
        outstanding_per_id[1][awid]++;
        aw_count++;
      end

      // write data; a burst opens at its first beat and takes the oldest address
      if (wvalid && wready) begin
        if (!write_open) begin
          addr_entry = write_addrs.pop_front();
          write_now.id = addr_entry.id;
          write_now.addr = addr_entry.addr;
          write_now.beats = addr_entry.beats;
          write_now.aw_cycle = addr_entry.aw_cycle;
          write_now.data.delete();
          write_now.strb.delete();
          write_open = 1'b1;
        end
        write_now.data.push_back(wdata);
        write_now.strb.push_back(wstrb);
        write_beats++;
        if (wlast != (write_now.data.size() == write_now.beats)) begin
          violation($sformatf(
                    "WLAST %0d on beat %0d of %0d (id %0d)",
                    wlast,
                    write_now.data.size(),
                    write_now.beats,
                    write_now.id
                    ));
        end
        if (wlast || (write_now.data.size() == write_now.beats)) begin
          resp = pick_error(write_now.id, write_now.addr, write_now.beats, 1'b1);
          if (resp == AXI_OKAY) begin
            foreach (write_now.data[i]) begin
              mem.write_word(write_now.addr + addr_t'(i * BEAT_BYTES), write_now.data[i],
                             write_now.strb[i]);
            end
          end
          write_now.resp = resp;
          write_now.last_cycle = cycle;
          write_log.push_back(write_now);
          resp_entry.burst = write_now;
          resp_entry.due   = cycle + longint'(draw(latency_min, latency_max));
          write_resps.push_back(resp_entry);
          write_open = 1'b0;
        end
      end

      // write response
      if (!stray_up && (!bvalid || bready)) begin
        bvalid <= 1'b0;
        index = chance(b_valid_percent) ? pick_write_resp() : -1;
        if (index >= 0) begin
          resp_entry = write_resps[index];
          write_resps.delete(index);
          bvalid <= 1'b1;
          bid <= resp_entry.burst.id;
          bresp <= resp_entry.burst.resp;
          if (resp_entry.burst.resp != AXI_OKAY) begin
            note_error(resp_entry.burst.id, resp_entry.burst.addr, 1'b1, resp_entry.burst.resp);
          end
          outstanding_per_id[1][resp_entry.burst.id]--;
        end
      end

      // ready for the next cycle
      arready <= chance(ar_ready_percent);
      awready <= chance(aw_ready_percent);
      wready  <= (write_open || (write_addrs.size() != 0)) && chance(w_ready_percent);
    end
  end

endmodule
