// Memory port under test on the AXI memory model
module bhr_mem_harness
  import bhr_pkg::*;
#(
    parameter build_e BUILD          = BUILD_FULL,
    parameter bit     NODE_TRAFFIC   = 1'b1,
    parameter bit     PACKET_TRAFFIC = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Rings and their read pointers, zero in the full build
    input ring_cfg_t [NUM_CTX-1:0]                 ring,
    input logic      [NUM_CTX-1:0][RING_PTR_W-1:0] ring_rptr,
    input logic                                    init_done,

    bhr_axi_rd_if fill_rd,
    bhr_axi_rd_if refill_rd,
    bhr_axi_wr_if spill_wr,
    bhr_pkt_if    pkt,
    bhr_vr_if     fault_res,
    bhr_evt_if    evt
);

  bhr_cfg_if cfg ();

  assign cfg.bank = '0;
  assign cfg.ring = ring;
  assign cfg.global_cfg = '0;
  assign cfg.epoch = '0;
  assign cfg.init_done = {NUM_CTX{init_done}};
  assign cfg.abort = '0;
  assign cfg.flush = '0;
  assign cfg.commit = '0;
  assign cfg.ring_rptr = ring_rptr;

  // AXI wires
  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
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
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  bhr_mem #(
      .BUILD(BUILD)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .fill_rd      (fill_rd),
      .refill_rd    (refill_rd),
      .spill_wr     (spill_wr),
      .pkt          (pkt),
      .fault_res    (fault_res),
      .cfg          (cfg),
      .evt          (evt)
  );

  mem_axi_model u_memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  // Tie off the clients that the testbench leaves idle
  if (!NODE_TRAFFIC) begin : g_no_node_traffic
    assign fill_rd.ar_valid   = 1'b0;
    assign fill_rd.ar_id      = '0;
    assign fill_rd.ar_addr    = '0;
    assign fill_rd.ar_len     = '0;
    assign refill_rd.ar_valid = 1'b0;
    assign refill_rd.ar_id    = '0;
    assign refill_rd.ar_addr  = '0;
    assign refill_rd.ar_len   = '0;
    assign spill_wr.aw_valid  = 1'b0;
    assign spill_wr.aw_id     = '0;
    assign spill_wr.aw_addr   = '0;
    assign spill_wr.aw_len    = '0;
    assign spill_wr.w_valid   = 1'b0;
    assign spill_wr.w_data    = '0;
    assign spill_wr.w_strb    = '0;
    assign spill_wr.w_last    = 1'b0;
  end

  if (!PACKET_TRAFFIC) begin : g_no_packet_traffic
    assign pkt.valid       = 1'b0;
    assign pkt.data        = '0;
    assign pkt.head_count  = '0;
    assign fault_res.ready = 1'b1;
  end

  // Set the ready and valid rates of the memory model, in percent of cycles
  task automatic set_backpressure(int ready_pct, int valid_pct);
    u_memory.aw_ready_pct = ready_pct;
    u_memory.w_ready_pct  = ready_pct;
    u_memory.ar_ready_pct = ready_pct;
    u_memory.r_valid_pct  = valid_pct;
    u_memory.b_valid_pct  = valid_pct;
  endtask

endmodule
