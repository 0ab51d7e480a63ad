// Memory port write proof properties in simulation
`ifndef SYNTHESIS
module bhr_mem_sva
  import bhr_pkg::*;
#(
    parameter bit SORT = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CTX-1:0] init_done,

    // Requesters
    input logic                       spill_aw_valid,
    input logic                       spill_aw_ready,
    input axi_id_t                    spill_aw_id,
    input addr_t                      spill_aw_addr,
    input logic      [ AXI_LEN_W-1:0] spill_aw_len,
    input logic                       spill_w_valid,
    input logic                       spill_w_ready,
    input axi_data_t                  spill_w_data,
    input logic      [AXI_STRB_W-1:0] spill_w_strb,
    input logic                       spill_b_valid,
    input axi_id_t                    spill_b_id,
    input axi_resp_e                  spill_b_resp,
    input logic                       packet_aw_valid,
    input logic                       packet_aw_ready,
    input axi_id_t                    packet_aw_id,
    input addr_t                      packet_aw_addr,
    input logic      [ AXI_LEN_W-1:0] packet_aw_len,
    input logic                       packet_w_valid,
    input logic                       packet_w_ready,
    input axi_data_t                  packet_w_data,
    input logic                       b_packet,

    // AXI master
    input axi_id_t                    m_axi_awid,
    input addr_t                      m_axi_awaddr,
    input logic      [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic      [           2:0] m_axi_awsize,
    input logic      [           1:0] m_axi_awburst,
    input logic      [           3:0] m_axi_awcache,
    input logic      [           2:0] m_axi_awprot,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input axi_data_t                  m_axi_wdata,
    input logic      [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                       m_axi_wlast,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input axi_id_t                    m_axi_bid,
    input logic      [           1:0] m_axi_bresp,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_rready
);

  localparam int BEATS = 3;
  localparam int BURSTS = 7;
  localparam int HELD_W = $clog2(BURSTS + 1);
  localparam int BEATS_W = $clog2(BEATS + 1);
  localparam int ADDR_REQ_W = AXI_ID_W + ADDR_W + AXI_LEN_W;
  localparam int BEAT_W = AXI_DATA_W + AXI_STRB_W;

  // Requester handshakes of both sources
  logic spill_aw_take;
  logic spill_w_take;
  logic packet_aw_take;
  logic packet_w_take;
  logic aw_take;
  logic w_take;
  logic [ADDR_REQ_W-1:0] aw_request;
  logic [BEAT_W-1:0] w_beat;

  assign spill_aw_take = spill_aw_valid && spill_aw_ready;
  assign spill_w_take = spill_w_valid && spill_w_ready;
  assign packet_aw_take = packet_aw_valid && packet_aw_ready;
  assign packet_w_take = packet_w_valid && packet_w_ready;
  assign aw_take = spill_aw_take || packet_aw_take;
  assign w_take = spill_w_take || packet_w_take;
  assign aw_request = packet_aw_take ? {packet_aw_id, packet_aw_addr, packet_aw_len} :
      {spill_aw_id, spill_aw_addr, spill_aw_len};
  assign w_beat = packet_w_take ? {packet_w_data, {AXI_STRB_W{1'b1}}} :
      {spill_w_data, spill_w_strb};

  logic [BEATS_W-1:0] aw_held;
  logic [ADDR_REQ_W-1:0] aw_head;
  logic [BEATS_W-1:0] beat_held;
  logic [BEAT_W-1:0] beat_head;
  logic beat_last;
  logic [HELD_W-1:0] in_bursts;
  logic in_packet;
  logic [AXI_LEN_W-1:0] in_len;
  logic [AXI_LEN_W-1:0] in_beat;

  bhr_ref_mem_write #(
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

  // Registered environment state
  logic opened;
  logic b_taken;
  axi_id_t b_id;
  logic [1:0] b_resp;

  always_ff @(posedge clk) begin
    opened <= rst_n && (&init_done);
    b_taken <= rst_n && m_axi_bvalid && m_axi_bready;
    b_id <= m_axi_bid;
    b_resp <= m_axi_bresp;
  end

  // Requesters hold a request and its payload until it is taken
  m_spill_aw_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      spill_aw_valid && !spill_aw_ready |=> spill_aw_valid && $stable(
      {spill_aw_id, spill_aw_addr, spill_aw_len}
  ))
  else $error("spill address dropped or changed while waiting");

  m_spill_w_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      spill_w_valid && !spill_w_ready |=> spill_w_valid && $stable(
      {spill_w_data, spill_w_strb}
  ))
  else $error("spill beat dropped or changed while waiting");

  m_packet_aw_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      packet_aw_valid && !packet_aw_ready |=>
      packet_aw_valid && $stable(
      {packet_aw_id, packet_aw_addr, packet_aw_len}
  ))
  else $error("ring entry address dropped or changed while waiting");

  m_packet_w_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      packet_w_valid && !packet_w_ready |=> packet_w_valid && $stable(
      packet_w_data
  ))
  else $error("ring entry beat dropped or changed while waiting");

  // Addresses leave in the order taken, with nothing lost or duplicated
  a_aw_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> {m_axi_awid, m_axi_awaddr, m_axi_awlen} == aw_head)
  else
    $error("write address %h/%h/%0d, expected %h", m_axi_awid, m_axi_awaddr, m_axi_awlen, aw_head);

  a_aw_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid == (aw_held != '0))
  else $error("awvalid %b with %0d addresses taken", m_axi_awvalid, aw_held);

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awsize == AXI_SIZE_16B && m_axi_awburst == AXI_BURST_INCR &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000)
  else $error("write address with size, burst, cache or prot out of the specification");

  // Beats leave in the order taken, with WLAST on the last beat of each burst
  a_w_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> {m_axi_wdata, m_axi_wstrb} == beat_head)
  else $error("write beat out of order");

  a_w_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid == (beat_held != '0))
  else $error("wvalid %b with %0d beats taken", m_axi_wvalid, beat_held);

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast == beat_last)
  else $error("wlast %b, expected %b", m_axi_wlast, beat_last);

  // Take a beat only for a burst already taken, whole bursts in address order
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_take |-> in_bursts != '0 && in_packet == packet_w_take)
  else $error("beat taken ahead of its burst or from the wrong source");

  a_w_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(spill_w_take && packet_w_take))
  else $error("beats taken from both sources in one cycle");

  a_aw_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(spill_aw_take && packet_aw_take))
  else $error("addresses taken from both sources in one cycle");

  a_four_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) in_bursts <= HELD_W'(4))
  else $error("%0d bursts wait for data", in_bursts);

  a_model_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_held < BEATS_W'(BEATS) && beat_held < BEATS_W'(BEATS))
  else $error("more writes in the port than it can hold");

  // Nothing moves before initialization ends
  a_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !opened |->
      !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_bready || m_axi_rready ||
        spill_aw_ready || spill_w_ready || packet_aw_ready || packet_w_ready))
  else $error("port active before initialization ended");

  a_open :
  assert property (@(posedge clk) disable iff (!rst_n) opened |-> m_axi_bready && m_axi_rready)
  else $error("bready or rready low after initialization");

  // Write responses go to the owner of their ID one cycle later
  a_b_spill :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_b_valid == (!SORT && b_taken && b_id < axi_id_t'(NUM_SPILL_IDS)))
  else $error("spill response %b misrouted", spill_b_valid);

  a_b_spill_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_b_valid |-> spill_b_id == b_id && spill_b_resp == b_resp)
  else $error("spill response fields changed");

  a_b_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_packet == (b_taken && b_id >= axi_id_t'(AXI_WID_PACKET_BASE) &&
                   b_id < axi_id_t'(AXI_WID_PACKET_BASE + NUM_CTX)))
  else $error("packet response %b misrouted", b_packet);

endmodule

bind bhr_mem bhr_mem_sva #(
    .SORT(BUILD == bhr_pkg::BUILD_SORT)
) u_mem_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (cfg.init_done),
    .spill_aw_valid (spill_wr.aw_valid),
    .spill_aw_ready (spill_wr.aw_ready),
    .spill_aw_id    (spill_wr.aw_id),
    .spill_aw_addr  (spill_wr.aw_addr),
    .spill_aw_len   (spill_wr.aw_len),
    .spill_w_valid  (spill_wr.w_valid),
    .spill_w_ready  (spill_wr.w_ready),
    .spill_w_data   (spill_wr.w_data),
    .spill_w_strb   (spill_wr.w_strb),
    .spill_b_valid  (spill_wr.b_valid),
    .spill_b_id     (spill_wr.b_id),
    .spill_b_resp   (spill_wr.b_resp),
    .packet_aw_valid(packet_aw_valid),
    .packet_aw_ready(packet_aw_ready),
    .packet_aw_id   (packet_aw_id),
    .packet_aw_addr (packet_aw_addr),
    .packet_aw_len  (packet_aw_len),
    .packet_w_valid (packet_w_valid),
    .packet_w_ready (packet_w_ready),
    .packet_w_data  (packet_w_data),
    .b_packet       (b_packet),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_bid      (m_axi_bid),
    .m_axi_bresp    (m_axi_bresp),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_rready   (m_axi_rready)
);
`endif
