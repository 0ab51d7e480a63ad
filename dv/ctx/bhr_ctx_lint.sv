// Lint harness of the context manager, both builds
module bhr_ctx_lint
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic [           1:0]       psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [APB_ADDR_W-1:0]       paddr,
    input  logic [          31:0]       pwdata,
    input  logic [           3:0]       pstrb,
    input  logic [           2:0]       pprot,
    output logic [           1:0][31:0] prdata,
    output logic [           1:0]       pready,
    output logic [           1:0]       pslverr,
    output logic [           1:0]       irq,

    // Events
    input logic                                         accept_valid,
    input logic       [      CTX_W-1:0]                 accept_ctx,
    input logic                                         accept_epoch,
    input logic                                         retire_valid,
    input logic       [      CTX_W-1:0]                 retire_ctx,
    input logic                                         retire_epoch,
    input logic                                         publish_valid,
    input logic       [      CTX_W-1:0]                 publish_ctx,
    input logic                                         publish_epoch,
    input logic       [PKT_COUNT_W-1:0]                 publish_count,
    input logic                                         store_valid,
    input logic       [      CTX_W-1:0]                 store_ctx,
    input logic                                         invalid_valid,
    input logic       [      CTX_W-1:0]                 invalid_ctx,
    input logic                                         trav_fault_valid,
    input fault_evt_t                                   trav_fault,
    input logic                                         mem_fault_valid,
    input fault_evt_t                                   mem_fault,
    input logic       [    NUM_CTX-1:0][RING_PTR_W-1:0] ring_wptr,
    input logic       [    NUM_CTX-1:0][RING_PTR_W-1:0] ring_iptr,
    input logic       [    NUM_CTX-1:0]                 flush_busy,
    input logic                                         store_init_done,
    input logic       [   NUM_PERF-1:2]                 perf,

    // Configuration of each build
    output ctx_cfg_t    [1:0][NUM_CTX-1:0][           1:0] bank,
    output ring_cfg_t   [1:0][NUM_CTX-1:0]                 ring,
    output global_cfg_t [1:0]                              global_cfg,
    output logic        [1:0][NUM_CTX-1:0]                 epoch,
    output logic        [1:0][NUM_CTX-1:0]                 init_done,
    output logic        [1:0][NUM_CTX-1:0]                 abort_busy,
    output logic        [1:0][NUM_CTX-1:0]                 flush,
    output logic        [1:0][NUM_CTX-1:0]                 commit,
    output logic        [1:0][NUM_CTX-1:0][RING_PTR_W-1:0] ring_rptr
);

  for (genvar b = 0; b < 2; b++) begin : g_build
    bhr_cfg_if cfg ();
    bhr_evt_if evt ();

    assign evt.accept_valid = accept_valid;
    assign evt.accept_ctx = accept_ctx;
    assign evt.accept_epoch = accept_epoch;
    assign evt.retire_valid = retire_valid;
    assign evt.retire_ctx = retire_ctx;
    assign evt.retire_epoch = retire_epoch;
    assign evt.publish_valid = publish_valid;
    assign evt.publish_ctx = publish_ctx;
    assign evt.publish_epoch = publish_epoch;
    assign evt.publish_count = publish_count;
    assign evt.store_valid = store_valid;
    assign evt.store_ctx = store_ctx;
    assign evt.invalid_valid = invalid_valid;
    assign evt.invalid_ctx = invalid_ctx;
    assign evt.trav_fault_valid = trav_fault_valid;
    assign evt.trav_fault = trav_fault;
    assign evt.mem_fault_valid = mem_fault_valid;
    assign evt.mem_fault = mem_fault;
    assign evt.ring_wptr = ring_wptr;
    assign evt.ring_iptr = ring_iptr;
    assign evt.flush_busy = flush_busy;
    assign evt.store_init_done = store_init_done;
    assign evt.perf_intake_stall = perf[PERF_INTAKE_STALL];
    assign evt.perf_packet = perf[PERF_PACKETS];
    assign evt.perf_node_fetch = perf[PERF_NODE_FETCHES];
    assign evt.perf_box_node = perf[PERF_BOX_NODES];
    assign evt.perf_tri_test = perf[PERF_TRI_TESTS];
    assign evt.perf_cache_hit = perf[PERF_CACHE_HITS];
    assign evt.perf_cache_miss = perf[PERF_CACHE_MISSES];
    assign evt.perf_spill = perf[PERF_SPILLS];
    assign evt.perf_refill = perf[PERF_REFILLS];
    assign evt.perf_age_release = perf[PERF_AGE_RELEASES];

    assign bank[b] = cfg.bank;
    assign ring[b] = cfg.ring;
    assign global_cfg[b] = cfg.global_cfg;
    assign epoch[b] = cfg.epoch;
    assign init_done[b] = cfg.init_done;
    assign abort_busy[b] = cfg.abort;
    assign flush[b] = cfg.flush;
    assign commit[b] = cfg.commit;
    assign ring_rptr[b] = cfg.ring_rptr;

    bhr_ctx #(
        .BUILD(build_e'(b))
    ) u_ctx (
        .clk(clk),
        .rst_n(rst_n),
        .psel(psel[b]),
        .penable(penable),
        .pwrite(pwrite),
        .paddr(paddr),
        .pwdata(pwdata),
        .pstrb(pstrb),
        .pprot(pprot),
        .prdata(prdata[b]),
        .pready(pready[b]),
        .pslverr(pslverr[b]),
        .irq(irq[b]),
        .cfg(cfg.ctx),
        .evt(evt.ctx)
    );
  end

endmodule
