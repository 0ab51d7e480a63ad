// Bharal-RTU memory port
module bhr_mem
  import bhr_pkg::*;
#(
    parameter build_e BUILD = BUILD_FULL
) (
    input logic clk,
    input logic rst_n,

    // AXI4 write address
    output logic [ AXI_ID_W-1:0] m_axi_awid,
    output logic [   ADDR_W-1:0] m_axi_awaddr,
    output logic [AXI_LEN_W-1:0] m_axi_awlen,
    output logic [          2:0] m_axi_awsize,
    output logic [          1:0] m_axi_awburst,
    output logic [          3:0] m_axi_awcache,
    output logic [          2:0] m_axi_awprot,
    output logic                 m_axi_awvalid,
    input  logic                 m_axi_awready,

    // AXI4 write data
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,

    // AXI4 write response
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

    // AXI4 read address
    output logic [ AXI_ID_W-1:0] m_axi_arid,
    output logic [   ADDR_W-1:0] m_axi_araddr,
    output logic [AXI_LEN_W-1:0] m_axi_arlen,
    output logic [          2:0] m_axi_arsize,
    output logic [          1:0] m_axi_arburst,
    output logic [          3:0] m_axi_arcache,
    output logic [          2:0] m_axi_arprot,
    output logic                 m_axi_arvalid,
    input  logic                 m_axi_arready,

    // AXI4 read data
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // Node cache fills, stack refills and spills
    bhr_axi_rd_if.port fill_rd,
    bhr_axi_rd_if.port refill_rd,
    bhr_axi_wr_if.port spill_wr,

    // Packets from the bin manager and their FAULT results
    bhr_pkt_if.dst pkt,
    bhr_vr_if.src  fault_res,

    bhr_cfg_if.unit cfg,
    bhr_evt_if.mem  evt
);

  localparam bit TRAVERSAL = (BUILD == BUILD_FULL);
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam int ORDER_DEPTH = 4;
  localparam int SRC_SPILL = 0;
  localparam int SRC_PACKET = 1;

  typedef struct packed {
    axi_id_t id;
    addr_t addr;
    logic [AXI_LEN_W-1:0] len;
  } addr_req_t;

  typedef struct packed {
    axi_data_t data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } write_beat_t;

  // Source and length of each write burst, in address order
  typedef struct packed {
    logic packet;
    logic [AXI_LEN_W-1:0] len;
  } write_order_t;

  logic enable_q;

  // Read address
  logic [1:0] ar_request;
  logic [1:0] ar_grant;
  logic ar_open;
  logic ar_fire;
  logic ar_skid_ready;
  logic ar_skid_valid;
  addr_req_t ar_in;
  addr_req_t ar_out;

  // Read data
  logic r_valid_q;
  axi_id_t r_id_q;
  axi_data_t r_data_q;
  axi_resp_e r_resp_q;
  logic r_last_q;

  // Write address
  logic packet_aw_valid;
  logic packet_aw_ready;
  axi_id_t packet_aw_id;
  addr_t packet_aw_addr;
  logic [AXI_LEN_W-1:0] packet_aw_len;
  logic [1:0] aw_request;
  logic [1:0] aw_grant;
  logic aw_open;
  logic aw_fire;
  logic aw_skid_ready;
  logic aw_skid_valid;
  logic order_in_ready;
  addr_req_t aw_in;
  addr_req_t aw_out;
  write_order_t order_in;

  // Write data
  logic packet_w_valid;
  logic packet_w_ready;
  axi_data_t packet_w_data;
  logic order_valid;
  logic order_pop;
  write_order_t order_head;
  logic [AXI_LEN_W-1:0] beat_count_q;
  logic w_source_valid;
  logic w_skid_ready;
  logic w_skid_valid;
  logic w_fire;
  logic w_burst_end;
  write_beat_t w_in;
  write_beat_t w_out;

  // Write response
  logic b_valid_q;
  axi_id_t b_id_q;
  axi_resp_e b_resp_q;
  logic b_packet;

  // Open the port once initialization is done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= &cfg.init_done;
    end
  end

  // Close the port from the first cycle of a reset, before the flops clear
  assign m_axi_rready = rst_n && enable_q;
  assign m_axi_bready = rst_n && enable_q;

  // Arbitrate read addresses round robin
  assign ar_request = TRAVERSAL ? {refill_rd.ar_valid, fill_rd.ar_valid} : 2'b00;
  assign ar_open = enable_q && ar_skid_ready;
  assign ar_fire = ar_open && (ar_request != '0);
  assign fill_rd.ar_ready = ar_open && ar_grant[0];
  assign refill_rd.ar_ready = ar_open && ar_grant[1];

  bhr_rr_arb #(
      .N(2)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(ar_request),
      .advance(ar_fire),
      .grant  (ar_grant)
  );

  always_comb begin
    if (ar_grant[1]) begin
      ar_in.id   = refill_rd.ar_id;
      ar_in.addr = refill_rd.ar_addr;
      ar_in.len  = refill_rd.ar_len;
    end else begin
      ar_in.id   = fill_rd.ar_id;
      ar_in.addr = fill_rd.ar_addr;
      ar_in.len  = fill_rd.ar_len;
    end
  end

  bhr_skid #(
      .T(addr_req_t)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_fire),
      .in_ready (ar_skid_ready),
      .in_data  (ar_in),
      .out_valid(ar_skid_valid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign m_axi_arvalid = rst_n && ar_skid_valid;
  assign m_axi_arid = ar_out.id;
  assign m_axi_araddr = ar_out.addr;
  assign m_axi_arlen = ar_out.len;
  assign m_axi_arsize = AXI_SIZE_16B;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot = 3'b000;

  // Count node-line reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.perf_node_fetch <= 1'b0;
    end else begin
      evt.perf_node_fetch <= m_axi_arvalid && m_axi_arready &&
          (m_axi_arid < axi_id_t'(AXI_RID_FILL_BASE + NUM_MSHR));
    end
  end

  // Register read data and route it by ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r_id_q   <= m_axi_rid;
      r_data_q <= m_axi_rdata;
      r_resp_q <= axi_resp_e'(m_axi_rresp);
      r_last_q <= m_axi_rlast;
    end
  end

  assign fill_rd.r_valid = TRAVERSAL && r_valid_q &&
      (r_id_q < axi_id_t'(AXI_RID_FILL_BASE + NUM_MSHR));
  assign fill_rd.r_id = r_id_q;
  assign fill_rd.r_data = r_data_q;
  assign fill_rd.r_resp = r_resp_q;
  assign fill_rd.r_last = r_last_q;

  assign refill_rd.r_valid = TRAVERSAL && r_valid_q &&
      (r_id_q >= axi_id_t'(AXI_RID_REFILL_BASE)) &&
      (r_id_q < axi_id_t'(AXI_RID_REFILL_BASE + NUM_REFILL_IDS));
  assign refill_rd.r_id = r_id_q;
  assign refill_rd.r_data = r_data_q;
  assign refill_rd.r_resp = r_resp_q;
  assign refill_rd.r_last = r_last_q;

  // Arbitrate write addresses round robin and note each burst's source for the data
  assign aw_request = {packet_aw_valid, TRAVERSAL && spill_wr.aw_valid};
  assign aw_open = enable_q && aw_skid_ready && order_in_ready;
  assign aw_fire = aw_open && (aw_request != '0);
  assign spill_wr.aw_ready = aw_open && aw_grant[SRC_SPILL];
  assign packet_aw_ready = aw_open && aw_grant[SRC_PACKET];

  bhr_rr_arb #(
      .N(2)
  ) u_aw_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(aw_request),
      .advance(aw_fire),
      .grant  (aw_grant)
  );

  always_comb begin
    if (aw_grant[SRC_PACKET]) begin
      aw_in.id   = packet_aw_id;
      aw_in.addr = packet_aw_addr;
      aw_in.len  = packet_aw_len;
    end else begin
      aw_in.id   = spill_wr.aw_id;
      aw_in.addr = spill_wr.aw_addr;
      aw_in.len  = spill_wr.aw_len;
    end
    order_in.packet = aw_grant[SRC_PACKET];
    order_in.len = aw_in.len;
  end

  bhr_skid #(
      .T(addr_req_t)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (aw_skid_ready),
      .in_data  (aw_in),
      .out_valid(aw_skid_valid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awvalid = rst_n && aw_skid_valid;
  assign m_axi_awid = aw_out.id;
  assign m_axi_awaddr = aw_out.addr;
  assign m_axi_awlen = aw_out.len;
  assign m_axi_awsize = AXI_SIZE_16B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot = 3'b000;

  // Keep the data in address order. A burst may go out before the slave takes its address.
  bhr_fifo #(
      .T    (write_order_t),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      // The occupancy outputs are not needed
      // verilator lint_off PINCONNECTEMPTY
      .count    (),
      .free     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Pass the head burst's beats and end it by count
  always_comb begin
    w_in.last = (beat_count_q == order_head.len);
    if (order_head.packet) begin
      w_source_valid = packet_w_valid;
      w_in.data = packet_w_data;
      w_in.strb = '1;
    end else begin
      w_source_valid = TRAVERSAL && spill_wr.w_valid;
      w_in.data = spill_wr.w_data;
      w_in.strb = spill_wr.w_strb;
    end
  end

  assign w_fire = order_valid && w_source_valid && w_skid_ready;
  assign w_burst_end = w_fire && w_in.last;
  assign order_pop = w_burst_end;
  assign spill_wr.w_ready = order_valid && !order_head.packet && w_skid_ready;
  assign packet_w_ready = order_valid && order_head.packet && w_skid_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (w_burst_end) begin
      beat_count_q <= '0;
    end else if (w_fire) begin
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  bhr_skid #(
      .T(write_beat_t)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_fire),
      .in_ready (w_skid_ready),
      .in_data  (w_in),
      .out_valid(w_skid_valid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wvalid = rst_n && w_skid_valid;
  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;

  // Register write responses and route them by ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id_q   <= m_axi_bid;
      b_resp_q <= axi_resp_e'(m_axi_bresp);
    end
  end

  assign spill_wr.b_valid = TRAVERSAL && b_valid_q &&
      (b_id_q < axi_id_t'(AXI_WID_SPILL_BASE + NUM_SPILL_IDS));
  assign spill_wr.b_id = b_id_q;
  assign spill_wr.b_resp = b_resp_q;
  assign b_packet = b_valid_q && (b_id_q >= axi_id_t'(AXI_WID_PACKET_BASE)) &&
      (b_id_q < axi_id_t'(AXI_WID_PACKET_BASE + NUM_CTX));

  // Packet writer of the sort-only build
  if (BUILD == BUILD_SORT) begin : g_writer
    bhr_mem_writer u_writer (
        .clk          (clk),
        .rst_n        (rst_n),
        .enable       (enable_q),
        .pkt          (pkt),
        .cfg          (cfg),
        .aw_valid     (packet_aw_valid),
        .aw_ready     (packet_aw_ready),
        .aw_id        (packet_aw_id),
        .aw_addr      (packet_aw_addr),
        .aw_len       (packet_aw_len),
        .w_valid      (packet_w_valid),
        .w_ready      (packet_w_ready),
        .w_data       (packet_w_data),
        .b_valid      (b_packet),
        .b_ctx        (b_id_q[CTX_W-1:0]),
        .b_resp       (b_resp_q),
        .fault_res    (fault_res),
        .publish_valid(evt.publish_valid),
        .publish_ctx  (evt.publish_ctx),
        .publish_epoch(evt.publish_epoch),
        .publish_count(evt.publish_count),
        .fault_valid  (evt.mem_fault_valid),
        .fault        (evt.mem_fault),
        .ring_wptr    (evt.ring_wptr),
        .ring_iptr    (evt.ring_iptr)
    );
  end else begin : g_no_writer
    logic unused_writer_inputs;

    assign unused_writer_inputs = ^{packet_aw_ready, packet_w_ready, b_packet};
    assign packet_aw_valid = 1'b0;
    assign packet_aw_id = '0;
    assign packet_aw_addr = '0;
    assign packet_aw_len = '0;
    assign packet_w_valid = 1'b0;
    assign packet_w_data = '0;
    assign pkt.ready = 1'b0;
    assign pkt.take = '0;
    assign fault_res.valid = 1'b0;
    assign fault_res.data = '0;
    assign evt.publish_valid = 1'b0;
    assign evt.publish_ctx = '0;
    assign evt.publish_epoch = 1'b0;
    assign evt.publish_count = '0;
    assign evt.mem_fault_valid = 1'b0;
    assign evt.mem_fault = '0;
    assign evt.ring_wptr = '0;
    assign evt.ring_iptr = '0;
  end

endmodule
