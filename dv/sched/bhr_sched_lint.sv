// Lint harness of the traversal scheduler
module bhr_sched_lint
  import bhr_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  ctx_cfg_t      [   NUM_CTX-1:0][            1:0] bank,
    input  global_cfg_t                                     global_cfg,
    input  logic          [   NUM_CTX-1:0]                  ctx_abort,
    output logic                                            trav_fault_valid,
    output fault_evt_t                                      trav_fault,
    output logic                                            perf_spill,
    output logic                                            perf_refill,
    input  logic                                            pkt_valid,
    output logic                                            pkt_ready,
    input  pkt_ray_t                                        pkt_data,
    input  logic          [   NUM_CTX-1:0][PKT_COUNT_W-1:0] head_count,
    output logic          [   NUM_CTX-1:0]                  take,
    output logic                                            world_valid,
    output world_ray_wr_t                                   world_data,
    output logic                                            ray_valid,
    output ray_setup_wr_t                                   ray_data,
    output logic                                            init_valid,
    output slot_init_t                                      init_data,
    output logic          [           1:0]                  lookup_valid,
    input  logic          [           1:0]                  lookup_ready,
    output lookup_req_t   [           1:0]                  lookup_data,
    input  logic                                            box_valid,
    input  box_res_t                                        box_data,
    input  logic                                            inst_valid,
    input  inst_res_t                                       inst_data,
    input  logic                                            done_valid,
    input  leaf_done_t                                      done_data,
    input  logic                                            fault_valid,
    input  logic          [    SLOT_W-1:0]                  fault_slot,
    input  logic                                            free_valid,
    input  logic          [    SLOT_W-1:0]                  free_slot,
    output logic                                            proc_valid,
    output proc_req_t                                       proc_data,
    output logic                                            finish_valid,
    output finish_t                                         finish_data,
    input  fp32_t                                           closest_t       [NUM_SLOTS],
    output logic                                            ar_valid,
    input  logic                                            ar_ready,
    output axi_id_t                                         ar_id,
    output addr_t                                           ar_addr,
    output logic          [ AXI_LEN_W-1:0]                  ar_len,
    input  logic                                            r_valid,
    input  axi_id_t                                         r_id,
    input  axi_data_t                                       r_data,
    input  axi_resp_e                                       r_resp,
    input  logic                                            r_last,
    output logic                                            aw_valid,
    input  logic                                            aw_ready,
    output axi_id_t                                         aw_id,
    output addr_t                                           aw_addr,
    output logic          [ AXI_LEN_W-1:0]                  aw_len,
    output logic                                            w_valid,
    input  logic                                            w_ready,
    output axi_data_t                                       w_data,
    output logic          [AXI_STRB_W-1:0]                  w_strb,
    output logic                                            w_last,
    input  logic                                            b_valid,
    input  axi_id_t                                         b_id,
    input  axi_resp_e                                       b_resp
);

  bhr_cfg_if cfg ();
  bhr_evt_if evt ();
  bhr_pkt_if pkt ();
  bhr_pipe_if #(.T(world_ray_wr_t)) world_ray_wr ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) ray_wr ();
  bhr_pipe_if #(.T(slot_init_t)) slot_init ();
  bhr_vr_if #(.T(lookup_req_t)) lookup_bank0 ();
  bhr_vr_if #(.T(lookup_req_t)) lookup_bank1 ();
  bhr_pipe_if #(.T(box_res_t)) box_result ();
  bhr_pipe_if #(.T(inst_res_t)) inst_result ();
  bhr_pipe_if #(.T(leaf_done_t)) leaf_done ();
  bhr_pipe_if #(.T(fill_fault_t)) fill_fault ();
  bhr_pipe_if #(.T(logic [SLOT_W-1:0])) slot_free ();
  bhr_pipe_if #(.T(proc_req_t)) proc_req ();
  bhr_pipe_if #(.T(finish_t)) finish ();
  bhr_axi_rd_if refill ();
  bhr_axi_wr_if spill ();

  assign cfg.bank           = bank;
  assign cfg.ring           = '0;
  assign cfg.global_cfg     = global_cfg;
  assign cfg.epoch          = '0;
  assign cfg.init_done      = '1;
  assign cfg.abort          = ctx_abort;
  assign cfg.flush          = '0;
  assign cfg.commit         = '0;
  assign cfg.ring_rptr      = '0;
  assign trav_fault_valid   = evt.trav_fault_valid;
  assign trav_fault         = evt.trav_fault;
  assign perf_spill         = evt.perf_spill;
  assign perf_refill        = evt.perf_refill;
  assign pkt.valid          = pkt_valid;
  assign pkt.data           = pkt_data;
  assign pkt.head_count     = head_count;
  assign pkt_ready          = pkt.ready;
  assign take               = pkt.take;
  assign world_valid        = world_ray_wr.valid;
  assign world_data         = world_ray_wr.data;
  assign ray_valid          = ray_wr.valid;
  assign ray_data           = ray_wr.data;
  assign init_valid         = slot_init.valid;
  assign init_data          = slot_init.data;
  assign lookup_valid       = {lookup_bank1.valid, lookup_bank0.valid};
  assign lookup_data        = {lookup_bank1.data, lookup_bank0.data};
  assign lookup_bank0.ready = lookup_ready[0];
  assign lookup_bank1.ready = lookup_ready[1];
  assign box_result.valid   = box_valid;
  assign box_result.data    = box_data;
  assign inst_result.valid  = inst_valid;
  assign inst_result.data   = inst_data;
  assign leaf_done.valid    = done_valid;
  assign leaf_done.data     = done_data;
  assign fill_fault.valid   = fault_valid;
  assign fill_fault.data    = '{slot: fault_slot, resp: AXI_SLVERR};
  assign slot_free.valid    = free_valid;
  assign slot_free.data     = free_slot;
  assign proc_valid         = proc_req.valid;
  assign proc_data          = proc_req.data;
  assign finish_valid       = finish.valid;
  assign finish_data        = finish.data;
  assign ar_valid           = refill.ar_valid;
  assign ar_id              = refill.ar_id;
  assign ar_addr            = refill.ar_addr;
  assign ar_len             = refill.ar_len;
  assign refill.ar_ready    = ar_ready;
  assign refill.r_valid     = r_valid;
  assign refill.r_id        = r_id;
  assign refill.r_data      = r_data;
  assign refill.r_resp      = r_resp;
  assign refill.r_last      = r_last;
  assign aw_valid           = spill.aw_valid;
  assign aw_id              = spill.aw_id;
  assign aw_addr            = spill.aw_addr;
  assign aw_len             = spill.aw_len;
  assign spill.aw_ready     = aw_ready;
  assign w_valid            = spill.w_valid;
  assign w_data             = spill.w_data;
  assign w_strb             = spill.w_strb;
  assign w_last             = spill.w_last;
  assign spill.w_ready      = w_ready;
  assign spill.b_valid      = b_valid;
  assign spill.b_id         = b_id;
  assign spill.b_resp       = b_resp;

  bhr_vr_if #(.T(lookup_req_t)) lookup[2] ();

  assign lookup[0].ready = lookup_bank0.ready;
  assign lookup[1].ready = lookup_bank1.ready;
  assign lookup_bank0.valid = lookup[0].valid;
  assign lookup_bank0.data = lookup[0].data;
  assign lookup_bank1.valid = lookup[1].valid;
  assign lookup_bank1.data = lookup[1].data;

  bhr_sched u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .pkt        (pkt),
      .lookup     (lookup),
      .box_res    (box_result),
      .leaf_done  (leaf_done),
      .inst_res   (inst_result),
      .fill_fault (fill_fault),
      .slot_init  (slot_init),
      .proc_req   (proc_req),
      .finish     (finish),
      .slot_free  (slot_free),
      .world_setup(ray_wr),
      .world_ray  (world_ray_wr),
      .closest_t  (closest_t),
      .refill_rd  (refill),
      .spill_wr   (spill),
      .cfg        (cfg),
      .evt        (evt)
  );

endmodule
