// AXI4 memory model of the memory port testbenches
module mem_axi_model
  import bhr_pkg::*;
  import mem_tb_pkg::*;
#(
    parameter int LATENCY_MIN = 60,
    parameter int LATENCY_MAX = 200
) (
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [    ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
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

  typedef struct {
    addr_t addr;
    int beats;
    longint due;
    logic [1:0] resp[$];
  } read_burst_t;

  typedef struct {
    axi_id_t id;
    addr_t addr;
    int beats;
  } write_addr_t;

  typedef struct {
    logic [1:0] resp;
    longint due;
  } write_resp_t;

  typedef struct {
    axi_id_t id;
    addr_t addr;
    int beats;
    logic [1:0] resp;
  } write_log_t;

  typedef struct {
    addr_t low;
    addr_t high;
    logic [1:0] resp;
    int remaining;
  } error_region_t;

  // Knobs, in percent per cycle
  int                             aw_ready_pct = 70;
  int                             w_ready_pct = 70;
  int                             ar_ready_pct = 70;
  int                             r_valid_pct = 80;
  int                             b_valid_pct = 80;
  int                             latency_min = LATENCY_MIN;
  int                             latency_max = LATENCY_MAX;

  // Store 16-byte words by address. Unwritten words read as the background pattern.
  logic          [AXI_DATA_W-1:0] words                     [ addr_t];
  error_region_t                  errors                    [      $];

  // Traffic in flight
  read_burst_t                    reads                     [NUM_IDS] [$];
  int                             read_beat                 [NUM_IDS];
  write_addr_t                    write_addrs               [      $];
  logic          [AXI_DATA_W-1:0] write_data                [      $];
  logic                           write_last                [      $];
  write_resp_t                    write_resps               [NUM_IDS] [$];
  write_log_t                     last_write                [ addr_t];
  longint                         cycle;
  int                             r_current;

  // Statistics
  int                             stat_reads;
  int                             stat_writes;
  int                             stat_interleaved;
  int                             stat_reordered;
  int                             stat_read_errors;
  int                             stat_write_errors;
  int                             stat_aw_stalls;
  int                             stat_w_stalls;
  int                             stat_ar_stalls;
  int                             stat_protocol_errors;
  longint                         read_order;
  longint                         read_issued               [NUM_IDS] [$];
  longint                         read_done_last;

  function automatic logic [AXI_DATA_W-1:0] peek(addr_t addr);
    addr_t beat_addr;
    beat_addr = addr & ~addr_t'(BEAT_BYTES - 1);
    if (words.exists(beat_addr)) begin
      return words[beat_addr];
    end
    return background(beat_addr);
  endfunction

  function automatic logic [7:0] peek_byte(addr_t addr);
    logic [AXI_DATA_W-1:0] word;
    word = peek(addr);
    return word[8*addr[3:0]+:8];
  endfunction

  function automatic void poke(addr_t addr, logic [AXI_DATA_W-1:0] data);
    words[addr&~addr_t'(BEAT_BYTES-1)] = data;
  endfunction

  // Error regions answer with resp for the given number of bursts, or forever when negative
  function automatic void add_error(addr_t low, addr_t high, logic [1:0] resp, int times);
    error_region_t region;
    region.low = low;
    region.high = high;
    region.resp = resp;
    region.remaining = times;
    errors.push_back(region);
  endfunction

  function automatic void clear_errors();
    errors.delete();
  endfunction

  function automatic logic [1:0] region_resp(addr_t addr, ref int hit_index);
    for (int index = 0; index < errors.size(); index++) begin
      if (errors[index].remaining != 0 && addr >= errors[index].low &&
          addr <= errors[index].high) begin
        hit_index = index;
        return errors[index].resp;
      end
    end
    hit_index = -1;
    return AXI_OKAY;
  endfunction

  function automatic void use_region(int index);
    if (index >= 0 && errors[index].remaining > 0) begin
      errors[index].remaining--;
    end
  endfunction

  function automatic int latency();
    return latency_min + int'($urandom_range(latency_max - latency_min));
  endfunction

  // Read address
  function automatic void take_read();
    read_burst_t burst;
    bit used[int];
    burst.addr  = araddr;
    burst.beats = int'(arlen) + 1;
    burst.due   = cycle + latency();
    for (int beat = 0; beat < burst.beats; beat++) begin
      int index;
      burst.resp.push_back(region_resp(araddr + addr_t'(beat * BEAT_BYTES), index));
      if (index >= 0) begin
        used[index] = 1'b1;
        stat_read_errors++;
      end
    end
    foreach (used[index]) use_region(index);
    if (arsize != AXI_SIZE_16B || arburst != AXI_BURST_INCR) begin
      stat_protocol_errors++;
      $error("read burst size %0d type %0d", arsize, arburst);
    end
    reads[arid].push_back(burst);
    read_issued[arid].push_back(read_order);
    read_order++;
    stat_reads++;
  endfunction

  // Pick the next read beat among IDs whose head burst is due, switching IDs freely
  function automatic void next_read_beat();
    int candidates[$];
    int pick;
    read_burst_t burst;
    for (int id = 0; id < NUM_IDS; id++) begin
      if (reads[id].size() > 0 && reads[id][0].due <= cycle) begin
        candidates.push_back(id);
      end
    end
    if (candidates.size() == 0 || !chance(r_valid_pct)) begin
      rvalid <= 1'b0;
      return;
    end
    pick = candidates[$urandom_range(candidates.size()-1)];
    if (r_current >= 0 && r_current != pick && read_beat[r_current] != 0) begin
      stat_interleaved++;
    end
    r_current = pick;
    burst = reads[pick][0];
    rvalid <= 1'b1;
    rid <= axi_id_t'(pick);
    rresp <= burst.resp[read_beat[pick]];
    rdata <= (burst.resp[read_beat[pick]] == AXI_OKAY) ? peek(
        burst.addr + addr_t'(read_beat[pick] * BEAT_BYTES)
    ) : {4{32'hdead_beef}};
    rlast <= (read_beat[pick] == burst.beats - 1);
  endfunction

  function automatic void read_beat_taken();
    int id;
    id = int'(rid);
    read_beat[id]++;
    if (read_beat[id] == reads[id][0].beats) begin
      if (read_issued[id][0] < read_done_last) begin
        stat_reordered++;
      end
      read_done_last = read_issued[id][0];
      void'(read_issued[id].pop_front());
      void'(reads[id].pop_front());
      read_beat[id] = 0;
    end
  endfunction

  // Complete write bursts whose address and every beat have arrived
  function automatic void complete_writes();
    while (write_addrs.size() > 0 && write_data.size() >= write_addrs[0].beats) begin
      write_addr_t aw;
      write_resp_t response;
      write_log_t entry;
      bit used[int];
      aw = write_addrs.pop_front();
      response.resp = AXI_OKAY;
      for (int beat = 0; beat < aw.beats; beat++) begin
        int index;
        logic [1:0] resp;
        resp = region_resp(aw.addr + addr_t'(beat * BEAT_BYTES), index);
        if (resp != AXI_OKAY && response.resp == AXI_OKAY) begin
          response.resp = resp;
        end
        if (index >= 0) begin
          used[index] = 1'b1;
        end
        if (write_last[beat] != (beat == aw.beats - 1)) begin
          stat_protocol_errors++;
          $error("write burst at %h: last flag %0b on beat %0d of %0d", aw.addr, write_last[beat],
                 beat, aw.beats);
        end
      end
      foreach (used[index]) use_region(index);
      for (int beat = 0; beat < aw.beats; beat++) begin
        logic [AXI_DATA_W-1:0] data;
        data = write_data.pop_front();
        void'(write_last.pop_front());
        if (response.resp == AXI_OKAY) begin
          poke(aw.addr + addr_t'(beat * BEAT_BYTES), data);
        end
      end
      response.due = cycle + latency();
      write_resps[aw.id].push_back(response);
      entry.id = aw.id;
      entry.addr = aw.addr;
      entry.beats = aw.beats;
      entry.resp = response.resp;
      last_write[aw.addr] = entry;
      stat_writes++;
      if (response.resp != AXI_OKAY) begin
        stat_write_errors++;
      end
    end
  endfunction

  function automatic void next_write_resp();
    int candidates[$];
    int pick;
    for (int id = 0; id < NUM_IDS; id++) begin
      if (write_resps[id].size() > 0 && write_resps[id][0].due <= cycle) begin
        candidates.push_back(id);
      end
    end
    if (candidates.size() == 0 || !chance(b_valid_pct)) begin
      bvalid <= 1'b0;
      return;
    end
    pick = candidates[$urandom_range(candidates.size()-1)];
    bvalid <= 1'b1;
    bid <= axi_id_t'(pick);
    bresp <= write_resps[pick][0].resp;
  endfunction

  function automatic void drop_traffic();
    for (int id = 0; id < NUM_IDS; id++) begin
      reads[id].delete();
      read_issued[id].delete();
      read_beat[id] = 0;
      write_resps[id].delete();
    end
    write_addrs.delete();
    write_data.delete();
    write_last.delete();
    r_current = -1;
  endfunction

  initial begin
    cycle = 0;
    r_current = -1;
    read_order = 0;
    read_done_last = -1;
    for (int id = 0; id < NUM_IDS; id++) begin
      read_beat[id] = 0;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      drop_traffic();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // Addresses and data
      if (awvalid && awready) begin
        write_addr_t aw;
        aw.id = awid;
        aw.addr = awaddr;
        aw.beats = int'(awlen) + 1;
        if (awsize != AXI_SIZE_16B || awburst != AXI_BURST_INCR) begin
          stat_protocol_errors++;
          $error("write burst size %0d type %0d", awsize, awburst);
        end
        write_addrs.push_back(aw);
      end
      if (awvalid && !awready) stat_aw_stalls++;
      if (wvalid && wready) begin
        if (wstrb != '1) begin
          stat_protocol_errors++;
          $error("partial write strobe %h", wstrb);
        end
        write_data.push_back(wdata);
        write_last.push_back(wlast);
      end
      if (wvalid && !wready) stat_w_stalls++;
      if (arvalid && arready) begin
        take_read();
      end
      if (arvalid && !arready) stat_ar_stalls++;
      complete_writes();

      // Responses, held until taken
      if (rvalid && rready) begin
        read_beat_taken();
      end
      if (!rvalid || rready) begin
        next_read_beat();
      end
      if (bvalid && bready) begin
        void'(write_resps[bid].pop_front());
      end
      if (!bvalid || bready) begin
        next_write_resp();
      end

      awready <= chance(aw_ready_pct);
      wready  <= chance(w_ready_pct);
      arready <= chance(ar_ready_pct);
    end
  end

endmodule
