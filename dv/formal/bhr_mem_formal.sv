// Memory port write proof harness
module bhr_mem_formal
  import bhr_pkg::*;
#(
    parameter bit SORT = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CTX-1:0] init_done,

    // Spill requester
    input logic                       spill_aw_valid,
    input axi_id_t                    spill_aw_id,
    input addr_t                      spill_aw_addr,
    input logic      [ AXI_LEN_W-1:0] spill_aw_len,
    input logic                       spill_w_valid,
    input axi_data_t                  spill_w_data,
    input logic      [AXI_STRB_W-1:0] spill_w_strb,
    input logic                       spill_w_last,

    // AXI slave
    input logic            m_axi_awready,
    input logic            m_axi_wready,
    input axi_id_t         m_axi_bid,
    input logic      [1:0] m_axi_bresp,
    input logic            m_axi_bvalid,
    input logic            m_axi_arready,
    input axi_id_t         m_axi_rid,
    input axi_data_t       m_axi_rdata,
    input logic      [1:0] m_axi_rresp,
    input logic            m_axi_rlast,
    input logic            m_axi_rvalid,
    input logic            fault_ready
);

  localparam build_e BUILD = SORT ? BUILD_SORT : BUILD_FULL;
  localparam int LEN_W = 2;
  localparam int BEATS = 3;
  localparam int BURSTS = 7;
  localparam int HELD_W = $clog2(BURSTS + 1);
  localparam int BEATS_W = $clog2(BEATS + 1);
  localparam int ADDR_REQ_W = AXI_ID_W + ADDR_W + AXI_LEN_W;
  localparam int BEAT_W = AXI_DATA_W + AXI_STRB_W;

  // AXI master outputs
  axi_id_t m_axi_awid;
  addr_t m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  axi_data_t m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  axi_id_t m_axi_arid;
  addr_t m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_rready;

  bhr_axi_rd_if fill_rd ();
  bhr_axi_rd_if refill_rd ();
  bhr_axi_wr_if spill_wr ();
  bhr_pkt_if pkt ();
  bhr_vr_if #(.T(hit_t)) fault_res ();
  bhr_cfg_if cfg ();
  bhr_evt_if evt ();

  // Keep the reads idle and drive the spill requester from the inputs
  assign fill_rd.ar_valid = 1'b0;
  assign fill_rd.ar_id = '0;
  assign fill_rd.ar_addr = '0;
  assign fill_rd.ar_len = '0;
  assign refill_rd.ar_valid = 1'b0;
  assign refill_rd.ar_id = '0;
  assign refill_rd.ar_addr = '0;
  assign refill_rd.ar_len = '0;
  assign spill_wr.aw_valid = spill_aw_valid;
  assign spill_wr.aw_id = spill_aw_id;
  assign spill_wr.aw_addr = spill_aw_addr;
  assign spill_wr.aw_len = spill_aw_len;
  assign spill_wr.w_valid = spill_w_valid;
  assign spill_wr.w_data = spill_w_data;
  assign spill_wr.w_strb = spill_w_strb;
  assign spill_wr.w_last = spill_w_last;
  assign pkt.valid = 1'b0;
  assign pkt.data = '0;
  assign pkt.head_count = '0;
  assign fault_res.ready = fault_ready;
  assign cfg.bank = '0;
  assign cfg.ring = '0;
  assign cfg.global_cfg = '0;
  assign cfg.epoch = '0;
  assign cfg.init_done = init_done;
  assign cfg.abort = '0;
  assign cfg.flush = '0;
  assign cfg.commit = '0;
  assign cfg.ring_rptr = '0;

  bhr_mem #(
      .BUILD(BUILD)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .fill_rd      (fill_rd),
      .refill_rd    (refill_rd),
      .spill_wr     (spill_wr),
      .pkt          (pkt),
      .fault_res    (fault_res),
      .cfg          (cfg),
      .evt          (evt)
  );

  // Requester handshakes of both sources; the packet writer's side is a cut point in the proof
  logic spill_aw_take;
  logic spill_w_take;
  logic packet_aw_take;
  logic packet_w_take;
  logic aw_take;
  logic w_take;
  logic [ADDR_REQ_W-1:0] aw_request;
  logic [BEAT_W-1:0] w_beat;

  assign spill_aw_take = spill_wr.aw_valid && spill_wr.aw_ready;
  assign spill_w_take = spill_wr.w_valid && spill_wr.w_ready;
  assign packet_aw_take = u_dut.packet_aw_valid && u_dut.packet_aw_ready;
  assign packet_w_take = u_dut.packet_w_valid && u_dut.packet_w_ready;
  assign aw_take = spill_aw_take || packet_aw_take;
  assign w_take = spill_w_take || packet_w_take;
  assign aw_request = packet_aw_take ?
      {u_dut.packet_aw_id, u_dut.packet_aw_addr, u_dut.packet_aw_len} :
      {spill_aw_id, spill_aw_addr, spill_aw_len};
  assign w_beat = packet_w_take ? {u_dut.packet_w_data, {AXI_STRB_W{1'b1}}} :
      {spill_w_data, spill_w_strb};

  logic [BEATS_W-1:0] aw_held;
  logic [ADDR_REQ_W-1:0] aw_head;
  logic [BEATS_W-1:0] beat_held;
  logic [BEAT_W-1:0] beat_head;
  logic beat_last;
  logic [HELD_W-1:0] in_bursts;
  logic in_packet;
  logic [LEN_W-1:0] in_len;
  logic [LEN_W-1:0] in_beat;

  bhr_ref_mem_write #(
      .LEN_W (LEN_W),
      .BEATS (BEATS),
      .BURSTS(BURSTS)
  ) u_ref (
      .clk       (clk),
      .rst_n     (rst_n),
      .aw_take   (aw_take),
      .aw_packet (packet_aw_take),
      .aw_request(aw_request),
      .w_take    (w_take),
      .w_beat    (w_beat),
      .m_aw_take (m_axi_awvalid && m_axi_awready),
      .m_w_take  (m_axi_wvalid && m_axi_wready),
      .aw_held   (aw_held),
      .aw_head   (aw_head),
      .beat_held (beat_held),
      .beat_head (beat_head),
      .beat_last (beat_last),
      .in_bursts (in_bursts),
      .in_packet (in_packet),
      .in_len    (in_len),
      .in_beat   (in_beat)
  );

  // Stand in for the order queue, a bhr_fifo whose own proof shows that it behaves as this queue.
  // The proof cuts the queue's outputs, because its pointers slow the engine far more than the port.
  localparam int ORDER_DEPTH = 4;
  localparam int ORDER_W = 1 + AXI_LEN_W;

  logic [$clog2(ORDER_DEPTH + 1)-1:0] order_held;
  logic [ORDER_W-1:0] order_head;

  bhr_ref_queue #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_model (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (u_dut.aw_fire),
      .push_data(u_dut.order_in),
      .pop      (u_dut.order_pop),
      .held     (order_held),
      .head     (order_head)
  );

  always_comb begin
    if (rst_n) begin
      assume (u_dut.order_valid == (order_held != '0));
      assume (u_dut.order_head == order_head);
      assume (u_dut.order_in_ready == (int'(order_held) != ORDER_DEPTH || u_dut.order_pop));
    end
  end

  // Proofs start from the declared value, which Yosys honours
  // verilator lint_off PROCASSINIT
  logic started = 1'b0;
  // verilator lint_on PROCASSINIT

  // Registered environment state
  logic opened;
  logic spill_aw_wait;
  logic spill_w_wait;
  logic packet_aw_wait;
  logic packet_w_wait;
  logic [ADDR_REQ_W-1:0] spill_aw_last;
  logic [BEAT_W-1:0] spill_w_last_beat;
  logic [ADDR_REQ_W-1:0] packet_aw_last;
  axi_data_t packet_w_last_data;
  logic b_taken;
  axi_id_t b_id;
  logic [1:0] b_resp;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    opened <= rst_n && (&init_done);
    spill_aw_wait <= rst_n && spill_wr.aw_valid && !spill_wr.aw_ready;
    spill_w_wait <= rst_n && spill_wr.w_valid && !spill_wr.w_ready;
    packet_aw_wait <= rst_n && u_dut.packet_aw_valid && !u_dut.packet_aw_ready;
    packet_w_wait <= rst_n && u_dut.packet_w_valid && !u_dut.packet_w_ready;
    spill_aw_last <= {spill_aw_id, spill_aw_addr, spill_aw_len};
    spill_w_last_beat <= {spill_w_data, spill_w_strb};
    packet_aw_last <= {u_dut.packet_aw_id, u_dut.packet_aw_addr, u_dut.packet_aw_len};
    packet_w_last_data <= u_dut.packet_w_data;
    b_taken <= rst_n && m_axi_bvalid && m_axi_bready;
    b_id <= m_axi_bid;
    b_resp <= m_axi_bresp;
  end

  // Start in reset, and keep initialization done until the next reset
  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n && opened) assume (&init_done);
  end

  // Requesters hold a request and its payload until it is taken, and bursts stay short
  always_comb begin
    if (rst_n) begin
      if (spill_aw_wait)
        assume (spill_aw_valid && {spill_aw_id, spill_aw_addr, spill_aw_len} == spill_aw_last);
      if (spill_w_wait) assume (spill_w_valid && {spill_w_data, spill_w_strb} == spill_w_last_beat);
      if (packet_aw_wait) begin
        assume (u_dut.packet_aw_valid);
        assume ({u_dut.packet_aw_id, u_dut.packet_aw_addr, u_dut.packet_aw_len} == packet_aw_last);
      end
      if (packet_w_wait) assume (u_dut.packet_w_valid && u_dut.packet_w_data == packet_w_last_data);
      assume (spill_aw_len < AXI_LEN_W'(1 << LEN_W));
      assume (u_dut.packet_aw_len < AXI_LEN_W'(1 << LEN_W));
    end
  end

  // Addresses leave in the order taken, with nothing lost or duplicated
  a_aw_order :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid ||
                   {m_axi_awid, m_axi_awaddr, m_axi_awlen} == aw_head);

  a_aw_valid :
  assert property (@(posedge clk) !rst_n || m_axi_awvalid == (aw_held != '0));

  a_aw_fields :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid ||
                   (m_axi_awsize == AXI_SIZE_16B && m_axi_awburst == AXI_BURST_INCR &&
                    m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000));

  // Beats leave in the order taken, with WLAST on the last beat of each burst
  a_w_order :
  assert property (@(posedge clk) !rst_n || !m_axi_wvalid || {m_axi_wdata, m_axi_wstrb} == beat_head);

  a_w_valid :
  assert property (@(posedge clk) !rst_n || m_axi_wvalid == (beat_held != '0));

  a_wlast :
  assert property (@(posedge clk) !rst_n || !m_axi_wvalid || m_axi_wlast == beat_last);

  // Take a beat only for a burst already taken, whole bursts in address order
  a_w_after_aw :
  assert property (@(posedge clk) !rst_n || !w_take || (in_bursts != '0 && in_packet == packet_w_take));

  a_w_one_source :
  assert property (@(posedge clk) !rst_n || !(spill_w_take && packet_w_take));

  a_aw_one_source :
  assert property (@(posedge clk) !rst_n || !(spill_aw_take && packet_aw_take));

  a_four_bursts :
  assert property (@(posedge clk) !rst_n || in_bursts <= HELD_W'(4));

  a_model_room :
  assert property (@(posedge clk) !rst_n || (aw_held < BEATS_W'(BEATS) && beat_held < BEATS_W'(BEATS)));

  // Nothing moves before initialization ends
  a_closed :
  assert property (@(posedge clk) !rst_n || opened ||
                   !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_bready || m_axi_rready ||
                     spill_wr.aw_ready || spill_wr.w_ready || u_dut.packet_aw_ready ||
                     u_dut.packet_w_ready));

  a_open :
  assert property (@(posedge clk) !rst_n || !opened || (m_axi_bready && m_axi_rready));

  // Write responses go to the owner of their ID one cycle later
  a_b_spill :
  assert property (@(posedge clk) !rst_n ||
                   spill_wr.b_valid == (!SORT && b_taken && b_id < axi_id_t'(NUM_SPILL_IDS)));

  a_b_spill_fields :
  assert property (@(posedge clk) !rst_n || !spill_wr.b_valid ||
                   (spill_wr.b_id == b_id && spill_wr.b_resp == b_resp));

  a_b_packet :
  assert property (@(posedge clk) !rst_n ||
                   u_dut.b_packet == (b_taken && b_id >= axi_id_t'(AXI_WID_PACKET_BASE) &&
                                      b_id < axi_id_t'(AXI_WID_PACKET_BASE + NUM_CTX)));

  // Tie the reference queues to the port's order queue, skid buffers and beat counter
  for (genvar i = 0; i < ORDER_DEPTH; i++) begin : g_order_slot
    h_order_slot :
    assert property (@(posedge clk) !rst_n || i >= int'(in_bursts) ||
                     u_order_model.slots[i] == {u_ref.u_bursts.slots[i][LEN_W],
                                                AXI_LEN_W'(u_ref.u_bursts.slots[i][LEN_W-1:0])});
  end

  h_order_count :
  assert property (@(posedge clk) !rst_n || order_held == in_bursts);

  h_beat_count :
  assert property (@(posedge clk) !rst_n || u_dut.beat_count_q == AXI_LEN_W'(in_beat));

  h_beat_range :
  assert property (@(posedge clk) !rst_n || (in_bursts == '0 ? in_beat == '0 : in_beat <= in_len));

  h_aw_count :
  assert property (@(posedge clk) !rst_n ||
                   aw_held == BEATS_W'(u_dut.u_aw_skid.out_valid) + BEATS_W'(u_dut.u_aw_skid.skid_valid));

  h_aw_second :
  assert property (@(posedge clk) !rst_n || !u_dut.u_aw_skid.skid_valid ||
                   u_dut.u_aw_skid.skid_data == u_ref.u_addresses.slots[1]);

  h_beat_held :
  assert property (@(posedge clk) !rst_n ||
                   beat_held == BEATS_W'(u_dut.u_w_skid.out_valid) + BEATS_W'(u_dut.u_w_skid.skid_valid));

  h_beat_second :
  assert property (@(posedge clk) !rst_n || !u_dut.u_w_skid.skid_valid ||
                   u_dut.u_w_skid.skid_data == u_ref.u_beats.slots[1]);

  // Reach four bursts waiting for data behind a stalled bus
  c_four_bursts :
  cover property (@(posedge clk) rst_n && in_bursts == HELD_W'(4) && m_axi_wvalid && m_axi_wlast);

endmodule
