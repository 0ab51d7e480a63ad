// Sort-only packet writer
module bhr_mem_writer
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Packets from the bin manager
    bhr_pkt_if.dst pkt,

    // Ring configuration and read pointers
    bhr_cfg_if.unit cfg,

    // Write address request
    output logic                    aw_valid,
    input  logic                    aw_ready,
    output axi_id_t                 aw_id,
    output addr_t                   aw_addr,
    output logic    [AXI_LEN_W-1:0] aw_len,

    // Write data
    output logic      w_valid,
    input  logic      w_ready,
    output axi_data_t w_data,

    // Write responses of the packet IDs
    input logic                  b_valid,
    input logic      [CTX_W-1:0] b_ctx,
    input axi_resp_e             b_resp,

    // FAULT results
    bhr_vr_if.src fault_res,

    // Events
    output logic                                         publish_valid,
    output logic       [      CTX_W-1:0]                 publish_ctx,
    output logic                                         publish_epoch,
    output logic       [PKT_COUNT_W-1:0]                 publish_count,
    output logic                                         fault_valid,
    output fault_evt_t                                   fault,
    output logic       [    NUM_CTX-1:0][RING_PTR_W-1:0] ring_wptr,
    output logic       [    NUM_CTX-1:0][RING_PTR_W-1:0] ring_iptr
);

  // Keep eight entries in flight per context. An entry's round trip is its burst, the write latency L
  // and about six cycles of the port, so one context fills the port with (49 + L + 6) / 49 entries of
  // 16 rays, which is 6 at L = 200. Eight also cover 8-ray entries up to L = 169.
  localparam int TABLE_DEPTH = 8;
  localparam int ENTRY_W = $clog2(TABLE_DEPTH);
  localparam int RAY_INDEX_W = $clog2(PACKET_MAX);
  localparam int TAG_ADDR_W = CTX_W + ENTRY_W + RAY_INDEX_W;
  localparam int TAG_DEPTH = NUM_CTX * TABLE_DEPTH * PACKET_MAX;
  localparam int STAGE_DEPTH = 2;
  localparam int RESULT_DEPTH = 4;
  localparam int RESULT_COUNT_W = $clog2(RESULT_DEPTH + 1);
  localparam int BEAT_W = $clog2(RAY_BEATS);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(RAY_BEATS - 1);
  localparam int ENTRY_ADDR_W = ADDR_W - RING_ENTRY_OFFSET_W;

  typedef logic [RING_PTR_W-1:0] ring_ptr_t;
  typedef logic [TABLE_DEPTH-1:0][PKT_COUNT_W-1:0] entry_counts_t;
  typedef logic [TABLE_DEPTH-1:0] entry_epochs_t;

  typedef struct packed {
    ray_t                   ray;
    logic                   sop;
    logic                   epoch;
    logic [BIN_W-1:0]       bin;
    logic [PKT_COUNT_W-1:0] count;
    ring_ptr_t              seq;
  } staged_ray_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [CTX_W-1:0] ctx;
    logic epoch;
  } fault_ray_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic epoch;
  } fault_meta_t;

  // Entry index and byte address of a ring entry
  function automatic logic [ENTRY_ADDR_W-1:0] entry_index(logic [RING_LOG2_W-1:0] log2_entries,
                                                          ring_ptr_t seq);
    return ENTRY_ADDR_W'(seq & ~(ring_ptr_t'('1) << log2_entries));
  endfunction

  function automatic addr_t entry_address(logic [ENTRY_ADDR_W-1:0] base,
                                          logic [RING_LOG2_W-1:0] log2_entries, ring_ptr_t seq);
    return {base + entry_index(log2_entries, seq), RING_ENTRY_OFFSET_W'(0)};
  endfunction

  // Ring and table state
  ring_ptr_t [NUM_CTX-1:0] issue_ptr;
  ring_ptr_t [NUM_CTX-1:0] done_ptr;
  ring_ptr_t [NUM_CTX-1:0] resp_ptr;
  logic [NUM_CTX-1:0] stopped;
  entry_counts_t [NUM_CTX-1:0] entry_count;
  entry_epochs_t [NUM_CTX-1:0] entry_epoch;

  // Intake
  logic [CTX_W-1:0] in_ctx;
  logic in_fire;
  logic in_start;
  logic [NUM_CTX-1:0] start_ctx;
  logic [NUM_CTX-1:0] can_start;
  logic [NUM_CTX-1:0] room_now;
  logic [NUM_CTX-1:0] room_next;
  logic stage_in_valid;
  logic stage_in_ready;
  staged_ray_t stage_in;
  logic [CTX_W-1:0] open_ctx_q;
  logic [ENTRY_W-1:0] open_entry_q;
  logic [RAY_INDEX_W-1:0] next_index_q;
  logic [ENTRY_W-1:0] start_entry;
  ring_ptr_t start_seq;
  logic aw_pending_q;

  // Beat generator
  logic stage_out_valid;
  logic stage_out_ready;
  staged_ray_t stage_out;
  logic header_done_q;
  logic [BEAT_W-1:0] beat_q;
  logic send_header;
  logic w_fire;
  ring_hdr_t header;
  logic [RAY_W-1:0] ray_bits;

  // Responses
  logic [ENTRY_W-1:0] b_entry;
  logic b_expected;
  logic b_error;
  logic b_complete;

  // Fault return
  logic [NUM_CTX-1:0] drained;
  logic [NUM_CTX-1:0] return_request;
  logic [NUM_CTX-1:0] return_grant;
  logic return_start;
  logic [CTX_W-1:0] return_pick;
  logic return_active_q;
  logic [CTX_W-1:0] return_ctx_q;
  logic [ENTRY_W-1:0] return_ptr_q;
  ring_ptr_t return_next_q;
  logic [RAY_INDEX_W-1:0] return_index_q;
  logic [ENTRY_W-1:0] return_entry;
  logic [PKT_COUNT_W-1:0] return_count;
  logic return_last_ray;
  logic return_last_entry;
  logic return_read;
  logic return_done;
  logic read_pending_q;
  fault_meta_t read_meta_q;
  logic [RESULT_COUNT_W-1:0] result_free;
  logic result_out_valid;
  fault_ray_t result_out;
  hit_t result_hit;
  logic [TAG_W-1:0] tag_rdata;
  logic [TAG_ADDR_W-1:0] tag_waddr;
  logic tag_re;
  logic tag_we;
  logic [TAG_ADDR_W-1:0] tag_raddr;

  // Room per context, from the pointers of the previous cycle and the read pointer of the cycle before
  // that. The completion and read pointers only add room and a rewind only removes entries, so their
  // old values are safe. A start adds an entry, and starts are at least two cycles apart because the
  // address must be sent first, so the room is known both after a start in the last cycle and after
  // one in this cycle. A commit may change the ring, and a rewind moves the issue pointer, so a context
  // starts nothing in the cycle after either.
  logic [NUM_CTX-1:0] room0_q;
  logic [NUM_CTX-1:0] room1_q;
  logic [NUM_CTX-1:0] start_q;
  logic [NUM_CTX-1:0] settle_q;
  addr_t [NUM_CTX-1:0] next_addr_q;
  ring_ptr_t [NUM_CTX-1:0] issue_fill_q;
  ring_ptr_t [NUM_CTX-1:0] done_fill_q;
  logic [NUM_CTX-1:0] rewind_q;
  logic [NUM_CTX-1:0] rewind;

  // Subtract the read pointer a cycle ahead, from the issue pointer before the start of the last
  // cycle and from the completion pointer, to which a rewind in the last cycle moved the issue pointer.
  // The room registers then see no carry chain, and the ring fill is the selected difference plus that
  // start. The read pointer never passes the completion pointer, so the sum does not wrap. Both
  // differences are registered because a rewind comes late in the cycle.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      issue_fill_q[c] <= issue_ptr[c] - cfg.ring_rptr[c];
      done_fill_q[c]  <= done_ptr[c] - cfg.ring_rptr[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rewind_q <= '0;
    end else begin
      rewind_q <= rewind;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ring_ptr_t base_fill;
      ring_ptr_t entry_mask;
      ring_ptr_t fill_low;
      logic [ENTRY_W:0] table_fill;
      logic below_size;
      logic last_free;
      logic last_two_free;

      // Compare the fill with the ring size through the entry mask, with no magnitude compare. The
      // table never holds more than TABLE_DEPTH entries, so the low bits of its fill are exact.
      base_fill = rewind_q[c] ? done_fill_q[c] : issue_fill_q[c];
      entry_mask = ~(ring_ptr_t'('1) << cfg.ring[c].log2_entries);
      fill_low = base_fill & entry_mask;
      below_size = (base_fill & ~entry_mask) == '0;
      last_free = (fill_low == entry_mask);
      last_two_free = ((fill_low | ring_ptr_t'(1)) == entry_mask);
      table_fill = (ENTRY_W + 1)'(issue_ptr[c] - done_ptr[c]);
      room0_q[c] <= below_size && !(start_q[c] && last_free) &&
          (table_fill < (ENTRY_W + 1)'(TABLE_DEPTH));
      room1_q[c] <= below_size && !last_free && !(start_q[c] && last_two_free) &&
          (table_fill < (ENTRY_W + 1)'(TABLE_DEPTH - 1));
      next_addr_q[c] <= entry_address(
          cfg.ring[c].base[ADDR_W-1:RING_ENTRY_OFFSET_W], cfg.ring[c].log2_entries, issue_ptr[c]
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q  <= '0;
      settle_q <= '1;
    end else begin
      start_q  <= start_ctx;
      settle_q <= cfg.commit | rewind;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      room_now[c]  = start_q[c] ? room1_q[c] : room0_q[c];
      room_next[c] = room1_q[c];
    end
  end

  assign can_start = room_now & ~stopped & ~settle_q & {NUM_CTX{enable && !aw_pending_q}};

  // Offer a packet only with room for it, counting one that starts in this cycle
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      pkt.take[c] = enable && !stopped[c] && !settle_q[c] &&
          (start_ctx[c] ? room_next[c] : room_now[c]);
    end
  end

  // Accept rays, a packet's first only when its context can start it
  assign in_ctx = pkt.data.ray.ctx;
  assign stage_in_valid = pkt.valid && (!pkt.data.sop || can_start[in_ctx]);
  assign pkt.ready = stage_in_ready && (!pkt.data.sop || can_start[in_ctx]);
  assign in_fire = pkt.valid && pkt.ready;
  assign in_start = in_fire && pkt.data.sop;
  assign start_ctx = in_start ? (NUM_CTX'(1) << in_ctx) : '0;
  assign start_entry = issue_ptr[in_ctx][ENTRY_W-1:0];
  assign start_seq = issue_ptr[in_ctx];

  always_comb begin
    stage_in.ray   = pkt.data.ray;
    stage_in.sop   = pkt.data.sop;
    stage_in.epoch = pkt.data.epoch;
    stage_in.bin   = pkt.data.bin;
    stage_in.count = pkt.data.count;
    stage_in.seq   = start_seq;
  end

  // Track the open packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_ctx_q   <= '0;
      open_entry_q <= '0;
      next_index_q <= '0;
    end else if (in_fire) begin
      if (pkt.data.sop) begin
        open_ctx_q   <= in_ctx;
        open_entry_q <= start_entry;
        next_index_q <= RAY_INDEX_W'(1);
      end else begin
        next_index_q <= next_index_q + 1'b1;
      end
    end
  end

  // Queue the entry's address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending_q <= 1'b0;
    end else if (in_start) begin
      aw_pending_q <= 1'b1;
    end else if (aw_ready) begin
      aw_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_start) begin
      aw_id <= axi_id_t'(AXI_WID_PACKET_BASE) + axi_id_t'(in_ctx);
      aw_addr <= next_addr_q[in_ctx];
      aw_len <= AXI_LEN_W'(pkt.data.count) * AXI_LEN_W'(RAY_BEATS);
    end
  end

  assign aw_valid = aw_pending_q;

  // Stage rays ahead of the beat generator, so the next entry's address goes out early
  bhr_fifo #(
      .T    (staged_ray_t),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_in_valid),
      .in_ready (stage_in_ready),
      .in_data  (stage_in),
      .out_valid(stage_out_valid),
      .out_ready(stage_out_ready),
      .out_data (stage_out),
      // The occupancy outputs are not needed
      // verilator lint_off PINCONNECTEMPTY
      .count    (),
      .free     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Build the header beat
  always_comb begin
    header = '0;
    header.ctx = stage_out.ray.ctx;
    header.epoch = stage_out.epoch;
    header.bin = 8'(stage_out.bin);
    header.count = 8'(stage_out.count);
    header.seq = stage_out.seq;
  end

  // Send the header, then three beats per ray
  assign ray_bits = stage_out.ray;
  assign send_header = stage_out.sop && !header_done_q;
  assign w_valid = stage_out_valid;
  assign w_fire = w_valid && w_ready;
  assign stage_out_ready = w_fire && !send_header && (beat_q == LAST_BEAT);

  always_comb begin
    if (send_header) begin
      w_data = header;
    end else begin
      case (beat_q)
        2'd0: w_data = ray_bits[0+:AXI_DATA_W];
        2'd1: w_data = ray_bits[AXI_DATA_W+:AXI_DATA_W];
        default: w_data = ray_bits[2*AXI_DATA_W+:AXI_DATA_W];
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_done_q <= 1'b0;
      beat_q <= '0;
    end else if (w_fire) begin
      if (send_header) begin
        header_done_q <= 1'b1;
      end else if (beat_q == LAST_BEAT) begin
        header_done_q <= 1'b0;
        beat_q <= '0;
      end else begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Classify the write response, which comes back in issue order for one ID
  assign b_entry = resp_ptr[b_ctx][ENTRY_W-1:0];
  assign b_expected = b_valid && (resp_ptr[b_ctx] != issue_ptr[b_ctx]);
  assign b_error = b_resp[1];
  assign b_complete = b_expected && !b_error && !stopped[b_ctx];

  // Publish completed entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      publish_valid <= 1'b0;
    end else begin
      publish_valid <= b_complete;
    end
  end

  always_ff @(posedge clk) begin
    if (b_complete) begin
      publish_ctx   <= b_ctx;
      publish_epoch <= entry_epoch[b_ctx][b_entry];
      publish_count <= entry_count[b_ctx][b_entry];
    end
  end

  // Report every failed entry, its address a cycle later. The ring base and the entry index are taken
  // with the response, so the address is one add from registers. The ring cannot change meanwhile,
  // because a commit that moves it waits for the ring to empty.
  logic error_q_valid;
  logic [CTX_W-1:0] error_q_ctx;
  axi_resp_e error_q_resp;
  logic [ENTRY_ADDR_W-1:0] error_q_base;
  logic [ENTRY_ADDR_W-1:0] error_q_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q_valid <= 1'b0;
      fault_valid   <= 1'b0;
    end else begin
      error_q_valid <= b_expected && b_error;
      fault_valid   <= error_q_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_expected && b_error) begin
      error_q_ctx   <= b_ctx;
      error_q_resp  <= b_resp;
      error_q_base  <= cfg.ring[b_ctx].base[ADDR_W-1:RING_ENTRY_OFFSET_W];
      error_q_index <= entry_index(cfg.ring[b_ctx].log2_entries, resp_ptr[b_ctx]);
    end
    if (error_q_valid) begin
      fault.ctx  <= error_q_ctx;
      fault.kind <= FAULT_PACKET;
      fault.resp <= error_q_resp;
      fault.addr <= {error_q_base + error_q_index, RING_ENTRY_OFFSET_W'(0)};
    end
  end

  // Record each entry's rays
  always_ff @(posedge clk) begin
    if (in_start) begin
      entry_count[in_ctx][start_entry] <= pkt.data.count;
      entry_epoch[in_ctx][start_entry] <= pkt.data.epoch;
    end
  end

  assign tag_waddr = pkt.data.sop ? {in_ctx, start_entry, RAY_INDEX_W'(0)} :
      {open_ctx_q, open_entry_q, next_index_q};

  // Keep the tag RAM idle in reset, where its controls are not yet defined
  assign tag_re = return_read && rst_n;
  assign tag_we = in_fire && rst_n;

  bhr_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk  (clk),
      .re   (tag_re),
      .raddr(tag_raddr),
      .rdata(tag_rdata),
      .we   (tag_we),
      .waddr(tag_waddr),
      .wdata(pkt.data.ray.tag)
  );

  // Pick a stopped context whose entries have all answered
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      drained[c] = stopped[c] && (resp_ptr[c] == issue_ptr[c]);
    end
  end

  assign return_request = return_active_q ? '0 : drained;
  assign return_start   = (return_request != '0);

  bhr_rr_arb #(
      .N(NUM_CTX)
  ) u_return_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(return_request),
      .advance(return_start),
      .grant  (return_grant)
  );

  always_comb begin
    return_pick = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (return_grant[c]) begin
        return_pick = CTX_W'(c);
      end
    end
  end

  // Read one tag per cycle while the result queue has room for it. The entry after the current one is
  // kept in a register of its own, so the last-entry compare has no increment before it, and it starts
  // from increments of every completion pointer, which run beside the arbitration.
  ring_ptr_t [NUM_CTX-1:0] done_next;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) done_next[c] = done_ptr[c] + 1'b1;
  end

  assign return_entry = return_ptr_q[ENTRY_W-1:0];
  assign return_count = entry_count[return_ctx_q][return_entry];
  assign return_last_ray = (PKT_COUNT_W'(return_index_q) + 1'b1 == return_count);
  assign return_last_entry = (return_next_q == issue_ptr[return_ctx_q]);
  assign return_read = return_active_q && (result_free > $bits(result_free)'(read_pending_q));
  assign return_done = return_read && return_last_ray && return_last_entry;
  assign tag_raddr = {return_ctx_q, return_entry, return_index_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_active_q <= 1'b0;
      return_ctx_q    <= '0;
      return_ptr_q    <= '0;
      return_next_q   <= '0;
      return_index_q  <= '0;
    end else if (return_start) begin
      return_active_q <= 1'b1;
      return_ctx_q    <= return_pick;
      return_ptr_q    <= done_ptr[return_pick][ENTRY_W-1:0];
      return_next_q   <= done_next[return_pick];
      return_index_q  <= '0;
    end else if (return_read) begin
      if (return_done) begin
        return_active_q <= 1'b0;
      end
      if (return_last_ray) begin
        return_ptr_q   <= return_next_q[ENTRY_W-1:0];
        return_next_q  <= return_next_q + 1'b1;
        return_index_q <= '0;
      end else begin
        return_index_q <= return_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= return_read;
    end
  end

  always_ff @(posedge clk) begin
    if (return_read) begin
      read_meta_q.ctx   <= return_ctx_q;
      read_meta_q.epoch <= entry_epoch[return_ctx_q][return_entry];
    end
  end

  bhr_fifo #(
      .T    (fault_ray_t),
      .DEPTH(RESULT_DEPTH)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending_q),
      // A tag is read only with room for it, so the queue is never full at a push
      // verilator lint_off PINCONNECTEMPTY
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  ({tag_rdata, read_meta_q.ctx, read_meta_q.epoch}),
      .out_valid(result_out_valid),
      .out_ready(fault_res.ready),
      .out_data (result_out),
      // Only the free count is needed
      // verilator lint_off PINCONNECTEMPTY
      .count    (),
      // verilator lint_on PINCONNECTEMPTY
      .free     (result_free)
  );

  // Format FAULT results
  always_comb begin
    result_hit = '0;
    result_hit.inst_id = INST_NONE;
    result_hit.tag = result_out.tag;
    result_hit.ctx = result_out.ctx;
    result_hit.status = ST_FAULT;
    result_hit.epoch = result_out.epoch;
  end

  assign fault_res.valid = result_out_valid;
  assign fault_res.data  = result_hit;

  // Advance the issue pointer on a start and the completion pointer on OKAY, and rewind a stopped
  // context once its rays are returned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_ptr <= '0;
      done_ptr  <= '0;
      resp_ptr  <= '0;
      stopped   <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (start_ctx[c]) begin
          issue_ptr[c] <= issue_ptr[c] + 1'b1;
        end
        if (b_expected && (b_ctx == CTX_W'(c))) begin
          resp_ptr[c] <= resp_ptr[c] + 1'b1;
          if (b_error) begin
            stopped[c] <= 1'b1;
          end
        end
        if (b_complete && (b_ctx == CTX_W'(c))) begin
          done_ptr[c] <= done_ptr[c] + 1'b1;
        end
        if (return_done && (return_ctx_q == CTX_W'(c))) begin
          issue_ptr[c] <= done_ptr[c];
          resp_ptr[c]  <= done_ptr[c];
          stopped[c]   <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) rewind[c] = return_done && (return_ctx_q == CTX_W'(c));
  end

  assign ring_wptr = done_ptr;
  assign ring_iptr = issue_ptr;

endmodule
