// Lint harness of the node cache
module bhr_ncache_lint
  import bhr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [          1:0] lookup_valid,
    output logic        [          1:0] lookup_ready,
    input  lookup_req_t [          1:0] lookup_data,
    output logic                        box_valid,
    output box_in_t                     box_data,
    input  logic                        box_credit,
    output logic                        tri_valid,
    output tri_in_t                     tri_data,
    input  logic                        tri_credit,
    output logic                        inst_valid,
    output inst_in_t                    inst_data,
    input  logic                        inst_credit,
    output logic                        fault_valid,
    output logic        [   SLOT_W-1:0] fault_slot,
    output axi_resp_e                   fault_resp,
    output logic                        ar_valid,
    input  logic                        ar_ready,
    output axi_id_t                     ar_id,
    output addr_t                       ar_addr,
    output logic        [AXI_LEN_W-1:0] ar_len,
    input  logic                        r_valid,
    input  axi_id_t                     r_id,
    input  axi_data_t                   r_data,
    input  axi_resp_e                   r_resp,
    input  logic                        r_last,
    input  logic        [  NUM_CTX-1:0] commit,
    output logic                        perf_cache_hit,
    output logic                        perf_cache_miss
);

  bhr_vr_if #(.T(lookup_req_t)) lookup[2] ();
  bhr_credit_if #(.T(box_in_t)) box_in ();
  bhr_credit_if #(.T(tri_in_t)) tri_in ();
  bhr_credit_if #(.T(inst_in_t)) inst_in ();
  bhr_pipe_if #(.T(fill_fault_t)) fill_fault ();
  bhr_axi_rd_if fill_rd ();
  bhr_cfg_if cfg ();
  bhr_evt_if evt ();

  for (genvar bank = 0; bank < 2; bank++) begin : g_lookup
    assign lookup[bank].valid = lookup_valid[bank];
    assign lookup[bank].data  = lookup_data[bank];
    assign lookup_ready[bank] = lookup[bank].ready;
  end

  assign box_valid        = box_in.valid;
  assign box_data         = box_in.data;
  assign box_in.credit    = box_credit;
  assign tri_valid        = tri_in.valid;
  assign tri_data         = tri_in.data;
  assign tri_in.credit    = tri_credit;
  assign inst_valid       = inst_in.valid;
  assign inst_data        = inst_in.data;
  assign inst_in.credit   = inst_credit;
  assign fault_valid      = fill_fault.valid;
  assign fault_slot       = fill_fault.data.slot;
  assign fault_resp       = fill_fault.data.resp;
  assign ar_valid         = fill_rd.ar_valid;
  assign fill_rd.ar_ready = ar_ready;
  assign ar_id            = fill_rd.ar_id;
  assign ar_addr          = fill_rd.ar_addr;
  assign ar_len           = fill_rd.ar_len;
  assign fill_rd.r_valid  = r_valid;
  assign fill_rd.r_id     = r_id;
  assign fill_rd.r_data   = r_data;
  assign fill_rd.r_resp   = r_resp;
  assign fill_rd.r_last   = r_last;
  assign cfg.bank         = '0;
  assign cfg.ring         = '0;
  assign cfg.global_cfg   = '0;
  assign cfg.epoch        = '0;
  assign cfg.init_done    = '1;
  assign cfg.abort        = '0;
  assign cfg.flush        = '0;
  assign cfg.commit       = commit;
  assign cfg.ring_rptr    = '0;
  assign perf_cache_hit   = evt.perf_cache_hit;
  assign perf_cache_miss  = evt.perf_cache_miss;

  bhr_ncache u_ncache (
      .clk       (clk),
      .rst_n     (rst_n),
      .lookup    (lookup),
      .box_out   (box_in),
      .tri_out   (tri_in),
      .inst_out  (inst_in),
      .fill_fault(fill_fault),
      .fill_rd   (fill_rd),
      .cfg       (cfg),
      .evt       (evt)
  );

endmodule
