// Bharal-RTU top level
module bhr_top
  import bhr_pkg::*;
#(
    parameter int unsigned BUILD = 0
) (
    input logic clk,
    input logic rst_n,

    // Ray intake
    input  logic             ray_valid,
    output logic             ray_ready,
    input  logic [RAY_W-1:0] ray_data,

    // Hit return
    output logic             hit_valid,
    input  logic             hit_ready,
    output logic [HIT_W-1:0] hit_data,

    // Candidates and verdicts
    output logic                 cand_valid,
    input  logic                 cand_ready,
    output logic [   CAND_W-1:0] cand_data,
    input  logic                 verdict_valid,
    output logic                 verdict_ready,
    input  logic [VERDICT_W-1:0] verdict_data,

    output logic irq,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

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
    output logic                  m_axi_rready
);

  localparam build_e BUILD_SEL = (BUILD != 0) ? BUILD_SORT : BUILD_FULL;

  // Shared configuration and events
  bhr_cfg_if cfg ();
  bhr_evt_if evt ();

  // Front end
  bhr_vr_if #(.T(ray_t)) ray_in ();
  bhr_vr_if #(.T(keyed_ray_t)) keyed ();
  bhr_vr_if #(.T(hit_t)) invalid_res ();
  bhr_vr_if #(.T(hit_t)) aborted_res ();
  bhr_vr_if #(.T(hit_t)) fault_res ();
  bhr_pkt_if pkt ();
  bhr_pkt_if pkt_idle ();

  // Memory clients
  bhr_axi_rd_if fill_rd ();
  bhr_axi_rd_if refill_rd ();
  bhr_axi_wr_if spill_wr ();

  // Traversal loop
  bhr_pipe_if #(.T(slot_init_t)) slot_init ();
  bhr_pipe_if #(.T(tri_res_t)) tri_res ();
  logic tri_hold;
  bhr_pipe_if #(.T(proc_req_t)) proc_req ();
  bhr_pipe_if #(.T(finish_t)) finish ();
  bhr_pipe_if #(.T(leaf_done_t)) leaf_done ();
  bhr_pipe_if #(.T(logic [SLOT_W-1:0])) slot_free ();
  // Read only by the testers, which the sort-only build lacks
  /* verilator lint_off UNUSEDSIGNAL */
  fp32_t closest_t[NUM_SLOTS];
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset of the units and their outputs before the port gates
  logic rst_n_q;
  logic unit_rst_n;
  logic unit_pready;
  logic unit_irq;
  logic unit_awvalid;
  logic unit_wvalid;
  logic unit_bready;
  logic unit_arvalid;
  logic unit_rready;
  logic unit_hit_valid;
  logic unit_cand_valid;
  logic unit_verdict_ready;

  // Reset the units from a registered copy of rst_n, so that rst_n itself drives only this flop and
  // the port gates below. Gated by rst_n as well, the units' reset logic merges it into every flop in
  // synthesis, and the reset tree then lies between rst_n and the ports. The units enter and leave
  // reset a cycle after rst_n, while the port gates hold every transfer off from the first cycle.
  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  assign unit_rst_n = rst_n_q;

  // Hold the transfer controls low while rst_n is low
  assign ray_ready     = rst_n && ray_in.ready;
  assign pready        = rst_n && unit_pready;
  assign irq           = rst_n && unit_irq;
  assign m_axi_awvalid = rst_n && unit_awvalid;
  assign m_axi_wvalid  = rst_n && unit_wvalid;
  assign m_axi_bready  = rst_n && unit_bready;
  assign m_axi_arvalid = rst_n && unit_arvalid;
  assign m_axi_rready  = rst_n && unit_rready;
  assign hit_valid     = rst_n && unit_hit_valid;
  assign cand_valid    = rst_n && unit_cand_valid;
  assign verdict_ready = rst_n && unit_verdict_ready;

  assign ray_in.valid  = ray_valid;
  assign ray_in.data   = ray_data;

  bhr_ctx #(
      .BUILD(BUILD_SEL)
  ) u_ctx (
      .clk    (clk),
      .rst_n  (unit_rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (unit_pready),
      .pslverr(pslverr),
      .irq    (unit_irq),
      .cfg    (cfg),
      .evt    (evt)
  );

  bhr_key #(
      .BUILD(BUILD_SEL)
  ) u_key (
      .clk        (clk),
      .rst_n      (unit_rst_n),
      .ray_in     (ray_in),
      .keyed_out  (keyed),
      .invalid_out(invalid_res),
      .cfg        (cfg),
      .evt        (evt)
  );

  bhr_bin #(
      .BUILD(BUILD_SEL)
  ) u_bin (
      .clk    (clk),
      .rst_n  (unit_rst_n),
      .ray_in (keyed),
      .pkt    (pkt),
      .aborted(aborted_res),
      .cfg    (cfg),
      .evt    (evt)
  );

  bhr_mem #(
      .BUILD(BUILD_SEL)
  ) u_mem (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(unit_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (unit_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (unit_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(unit_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (unit_rready),
      .fill_rd      (fill_rd),
      .refill_rd    (refill_rd),
      .spill_wr     (spill_wr),
      .pkt          (pkt_idle),
      .fault_res    (fault_res),
      .cfg          (cfg),
      .evt          (evt)
  );

  bhr_hit #(
      .BUILD(BUILD_SEL)
  ) u_hit (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .hit_valid    (unit_hit_valid),
      .hit_ready    (hit_ready),
      .hit_data     (hit_data),
      .cand_valid   (unit_cand_valid),
      .cand_ready   (cand_ready),
      .cand_data    (cand_data),
      .verdict_valid(verdict_valid),
      .verdict_ready(unit_verdict_ready),
      .verdict_data (verdict_data),
      .invalid_res  (invalid_res),
      .aborted_res  (aborted_res),
      .fault_res    (fault_res),
      .slot_init    (slot_init),
      .tri_res      (tri_res),
      .tri_hold     (tri_hold),
      .proc_req     (proc_req),
      .finish       (finish),
      .leaf_done    (leaf_done),
      .slot_free    (slot_free),
      .closest_t    (closest_t),
      .cfg          (cfg),
      .evt          (evt)
  );

  if (BUILD_SEL == BUILD_FULL) begin : g_traversal
    bhr_vr_if #(.T(lookup_req_t)) lookup[2] ();
    bhr_credit_if #(.T(box_in_t)) box_in ();
    bhr_credit_if #(.T(tri_in_t)) tri_in ();
    bhr_credit_if #(.T(inst_in_t)) inst_in ();
    bhr_pipe_if #(.T(fill_fault_t)) fill_fault ();
    bhr_pipe_if #(.T(box_res_t)) box_res ();
    bhr_pipe_if #(.T(inst_res_t)) inst_res ();
    bhr_pipe_if #(.T(ray_setup_wr_t)) world_setup ();
    bhr_pipe_if #(.T(ray_setup_wr_t)) inst_setup ();
    bhr_pipe_if #(.T(world_ray_wr_t)) world_ray ();

    // Collect what no unit of this build reads: the ring settings and the instance flags, which the
    // instance transformer hands to its own ray setup
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_full;
    assign unused_full = ^{cfg.ring, inst_res.data.inst_flags};
    /* verilator lint_on UNUSEDSIGNAL */

    // The packet writer sits idle in this build
    assign pkt_idle.valid      = 1'b0;
    assign pkt_idle.data       = '0;
    assign pkt_idle.head_count = '0;

    bhr_sched u_sched (
        .clk        (clk),
        .rst_n      (unit_rst_n),
        .pkt        (pkt),
        .lookup     (lookup),
        .box_res    (box_res),
        .leaf_done  (leaf_done),
        .inst_res   (inst_res),
        .fill_fault (fill_fault),
        .slot_init  (slot_init),
        .proc_req   (proc_req),
        .finish     (finish),
        .slot_free  (slot_free),
        .world_setup(world_setup),
        .world_ray  (world_ray),
        .closest_t  (closest_t),
        .refill_rd  (refill_rd),
        .spill_wr   (spill_wr),
        .cfg        (cfg),
        .evt        (evt)
    );

    bhr_ncache u_ncache (
        .clk       (clk),
        .rst_n     (unit_rst_n),
        .lookup    (lookup),
        .box_out   (box_in),
        .tri_out   (tri_in),
        .inst_out  (inst_in),
        .fill_fault(fill_fault),
        .fill_rd   (fill_rd),
        .cfg       (cfg),
        .evt       (evt)
    );

    bhr_box u_box (
        .clk         (clk),
        .rst_n       (unit_rst_n),
        .node_in     (box_in),
        .world_ray_wr(world_setup),
        .inst_ray_wr (inst_setup),
        .closest_t   (closest_t),
        .result      (box_res),
        .evt         (evt)
    );

    bhr_tri u_tri (
        .clk         (clk),
        .rst_n       (unit_rst_n),
        .tri_in      (tri_in),
        .world_ray_wr(world_setup),
        .inst_ray_wr (inst_setup),
        .closest_t   (closest_t),
        .result      (tri_res),
        .hold        (tri_hold),
        .evt         (evt)
    );

    bhr_inst u_inst (
        .clk        (clk),
        .rst_n      (unit_rst_n),
        .inst_in    (inst_in),
        .world_ray  (world_ray),
        .inst_ray_wr(inst_setup),
        .result     (inst_res)
    );
  end else begin : g_sort_only
    // Packets go to the ring writer, and the traversal loop is absent
    assign pkt_idle.valid      = pkt.valid;
    assign pkt_idle.data       = pkt.data;
    assign pkt_idle.head_count = pkt.head_count;
    assign pkt.ready           = pkt_idle.ready;
    assign pkt.take            = pkt_idle.take;

    assign fill_rd.ar_valid    = 1'b0;
    assign fill_rd.ar_id       = '0;
    assign fill_rd.ar_addr     = '0;
    assign fill_rd.ar_len      = '0;
    assign refill_rd.ar_valid  = 1'b0;
    assign refill_rd.ar_id     = '0;
    assign refill_rd.ar_addr   = '0;
    assign refill_rd.ar_len    = '0;
    assign spill_wr.aw_valid   = 1'b0;
    assign spill_wr.aw_id      = '0;
    assign spill_wr.aw_addr    = '0;
    assign spill_wr.aw_len     = '0;
    assign spill_wr.w_valid    = 1'b0;
    assign spill_wr.w_data     = '0;
    assign spill_wr.w_strb     = '0;
    assign spill_wr.w_last     = 1'b0;

    assign slot_init.valid     = 1'b0;
    assign slot_init.data      = '0;
    assign tri_res.valid       = 1'b0;
    assign tri_res.data        = '0;
    assign proc_req.valid      = 1'b0;
    assign proc_req.data       = '0;
    assign finish.valid        = 1'b0;
    assign finish.data         = '0;

    assign evt.trav_fault_valid = 1'b0;
    assign evt.trav_fault       = '0;
    assign evt.perf_spill       = 1'b0;
    assign evt.perf_refill      = 1'b0;
    assign evt.perf_cache_hit   = 1'b0;
    assign evt.perf_cache_miss  = 1'b0;
    assign evt.perf_box_node    = 1'b0;
    assign evt.perf_tri_test    = 1'b0;

    // Collect what only the traversal loop reads
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_traversal;
    assign unused_traversal = ^{
      fill_rd.r_valid,
      fill_rd.r_id,
      fill_rd.r_data,
      fill_rd.r_resp,
      fill_rd.r_last,
      fill_rd.ar_ready,
      refill_rd.r_valid,
      refill_rd.r_id,
      refill_rd.r_data,
      refill_rd.r_resp,
      refill_rd.r_last,
      refill_rd.ar_ready,
      spill_wr.aw_ready,
      spill_wr.w_ready,
      spill_wr.b_valid,
      spill_wr.b_id,
      spill_wr.b_resp,
      leaf_done.valid,
      leaf_done.data,
      slot_free.valid,
      slot_free.data,
      tri_hold,
      cfg.global_cfg
    };
    /* verilator lint_on UNUSEDSIGNAL */
  end

endmodule
