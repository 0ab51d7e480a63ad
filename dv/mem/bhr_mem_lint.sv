// Lint harness of the memory port
module bhr_mem_lint
  import bhr_pkg::*;
#(
    parameter bit SORT_BUILD = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // AXI4 master
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // Read requesters
    input  logic                      fill_ar_valid,
    output logic                      fill_ar_ready,
    input  axi_id_t                   fill_ar_id,
    input  addr_t                     fill_ar_addr,
    input  logic      [AXI_LEN_W-1:0] fill_ar_len,
    output logic                      fill_r_valid,
    output axi_id_t                   fill_r_id,
    output axi_data_t                 fill_r_data,
    output axi_resp_e                 fill_r_resp,
    output logic                      fill_r_last,
    input  logic                      refill_ar_valid,
    output logic                      refill_ar_ready,
    input  axi_id_t                   refill_ar_id,
    input  addr_t                     refill_ar_addr,
    input  logic      [AXI_LEN_W-1:0] refill_ar_len,
    output logic                      refill_r_valid,
    output axi_id_t                   refill_r_id,
    output axi_data_t                 refill_r_data,
    output axi_resp_e                 refill_r_resp,
    output logic                      refill_r_last,

    // Spill requester
    input  logic                       spill_aw_valid,
    output logic                       spill_aw_ready,
    input  axi_id_t                    spill_aw_id,
    input  addr_t                      spill_aw_addr,
    input  logic      [ AXI_LEN_W-1:0] spill_aw_len,
    input  logic                       spill_w_valid,
    output logic                       spill_w_ready,
    input  axi_data_t                  spill_w_data,
    input  logic      [AXI_STRB_W-1:0] spill_w_strb,
    input  logic                       spill_w_last,
    output logic                       spill_b_valid,
    output axi_id_t                    spill_b_id,
    output axi_resp_e                  spill_b_resp,

    // Packets
    input  logic                                    pkt_valid,
    output logic                                    pkt_ready,
    input  pkt_ray_t                                pkt_data,
    input  logic     [NUM_CTX-1:0][PKT_COUNT_W-1:0] pkt_head_count,
    output logic     [NUM_CTX-1:0]                  pkt_take,
    output logic                                    fault_valid,
    input  logic                                    fault_ready,
    output hit_t                                    fault_data,

    // Configuration and events
    input  ring_cfg_t  [    NUM_CTX-1:0]                 ring,
    input  logic       [    NUM_CTX-1:0]                 init_done,
    input  logic       [    NUM_CTX-1:0][RING_PTR_W-1:0] ring_rptr,
    output logic                                         publish_valid,
    output logic       [      CTX_W-1:0]                 publish_ctx,
    output logic                                         publish_epoch,
    output logic       [PKT_COUNT_W-1:0]                 publish_count,
    output logic                                         mem_fault_valid,
    output fault_evt_t                                   mem_fault,
    output logic       [    NUM_CTX-1:0][RING_PTR_W-1:0] ring_wptr,
    output logic       [    NUM_CTX-1:0][RING_PTR_W-1:0] ring_iptr,
    output logic                                         perf_node_fetch
);

  bhr_axi_rd_if fill_rd ();
  bhr_axi_rd_if refill_rd ();
  bhr_axi_wr_if spill_wr ();
  bhr_pkt_if pkt ();
  bhr_vr_if #(.T(hit_t)) fault_res ();
  bhr_cfg_if cfg ();
  bhr_evt_if evt ();

  // Read requesters
  assign fill_rd.ar_valid = fill_ar_valid;
  assign fill_rd.ar_id = fill_ar_id;
  assign fill_rd.ar_addr = fill_ar_addr;
  assign fill_rd.ar_len = fill_ar_len;
  assign fill_ar_ready = fill_rd.ar_ready;
  assign fill_r_valid = fill_rd.r_valid;
  assign fill_r_id = fill_rd.r_id;
  assign fill_r_data = fill_rd.r_data;
  assign fill_r_resp = fill_rd.r_resp;
  assign fill_r_last = fill_rd.r_last;
  assign refill_rd.ar_valid = refill_ar_valid;
  assign refill_rd.ar_id = refill_ar_id;
  assign refill_rd.ar_addr = refill_ar_addr;
  assign refill_rd.ar_len = refill_ar_len;
  assign refill_ar_ready = refill_rd.ar_ready;
  assign refill_r_valid = refill_rd.r_valid;
  assign refill_r_id = refill_rd.r_id;
  assign refill_r_data = refill_rd.r_data;
  assign refill_r_resp = refill_rd.r_resp;
  assign refill_r_last = refill_rd.r_last;

  // Spill requester
  assign spill_wr.aw_valid = spill_aw_valid;
  assign spill_wr.aw_id = spill_aw_id;
  assign spill_wr.aw_addr = spill_aw_addr;
  assign spill_wr.aw_len = spill_aw_len;
  assign spill_aw_ready = spill_wr.aw_ready;
  assign spill_wr.w_valid = spill_w_valid;
  assign spill_wr.w_data = spill_w_data;
  assign spill_wr.w_strb = spill_w_strb;
  assign spill_wr.w_last = spill_w_last;
  assign spill_w_ready = spill_wr.w_ready;
  assign spill_b_valid = spill_wr.b_valid;
  assign spill_b_id = spill_wr.b_id;
  assign spill_b_resp = spill_wr.b_resp;

  // Packets and results
  assign pkt.valid = pkt_valid;
  assign pkt.data = pkt_data;
  assign pkt.head_count = pkt_head_count;
  assign pkt_ready = pkt.ready;
  assign pkt_take = pkt.take;
  assign fault_valid = fault_res.valid;
  assign fault_data = fault_res.data;
  assign fault_res.ready = fault_ready;

  // Members that belong to other units are tied here and read below, so that the harness holds
  // whole interfaces without unused signals
  logic unused_members;

  assign evt.accept_valid = 1'b0;
  assign evt.accept_ctx = '0;
  assign evt.accept_epoch = 1'b0;
  assign evt.retire_valid = 1'b0;
  assign evt.retire_ctx = '0;
  assign evt.retire_epoch = 1'b0;
  assign evt.store_valid = 1'b0;
  assign evt.store_ctx = '0;
  assign evt.invalid_valid = 1'b0;
  assign evt.invalid_ctx = '0;
  assign evt.trav_fault_valid = 1'b0;
  assign evt.trav_fault = '0;
  assign evt.flush_busy = '0;
  assign evt.store_init_done = 1'b0;
  assign evt.perf_intake_stall = 1'b0;
  assign evt.perf_packet = 1'b0;
  assign evt.perf_box_node = 1'b0;
  assign evt.perf_tri_test = 1'b0;
  assign evt.perf_cache_hit = 1'b0;
  assign evt.perf_cache_miss = 1'b0;
  assign evt.perf_spill = 1'b0;
  assign evt.perf_refill = 1'b0;
  assign evt.perf_age_release = 1'b0;
  assign unused_members = ^{
          evt.accept_valid,
          evt.accept_ctx,
          evt.accept_epoch,
          evt.retire_valid,
          evt.retire_ctx,
          evt.retire_epoch,
          evt.store_valid,
          evt.store_ctx,
          evt.invalid_valid,
          evt.invalid_ctx,
          evt.trav_fault_valid,
          evt.trav_fault,
          evt.flush_busy,
          evt.store_init_done,
          evt.perf_intake_stall,
          evt.perf_packet,
          evt.perf_box_node,
          evt.perf_tri_test,
          evt.perf_cache_hit,
          evt.perf_cache_miss,
          evt.perf_spill,
          evt.perf_refill,
          evt.perf_age_release,
          cfg.bank,
          cfg.global_cfg,
          cfg.epoch,
          cfg.abort,
          cfg.flush,
          cfg.commit,
          cfg.ring,
          cfg.ring_rptr,
          pkt.valid,
          pkt.data,
          pkt.head_count,
          fault_res.ready,
          spill_wr.w_last
        };

  // Configuration
  assign cfg.bank = '0;
  assign cfg.ring = ring;
  assign cfg.global_cfg = '0;
  assign cfg.epoch = '0;
  assign cfg.init_done = init_done;
  assign cfg.abort = '0;
  assign cfg.flush = '0;
  assign cfg.commit = '0;
  assign cfg.ring_rptr = ring_rptr;

  // Events
  assign publish_valid = evt.publish_valid;
  assign publish_ctx = evt.publish_ctx;
  assign publish_epoch = evt.publish_epoch;
  assign publish_count = evt.publish_count;
  assign mem_fault_valid = evt.mem_fault_valid;
  assign mem_fault = evt.mem_fault;
  assign ring_wptr = evt.ring_wptr;
  assign ring_iptr = evt.ring_iptr;
  assign perf_node_fetch = evt.perf_node_fetch;

  bhr_mem #(
      .BUILD(SORT_BUILD ? BUILD_SORT : BUILD_FULL)
  ) u_mem (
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

endmodule
