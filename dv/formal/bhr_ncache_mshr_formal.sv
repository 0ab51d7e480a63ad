// Node cache MSHR proof harness
module bhr_ncache_mshr_formal
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ctx_mask_t                 commit,
    input logic      [NUM_BANKS-1:0] accept,
    input logic      [NUM_BANKS-1:0] replay_pop,
    input logic      [NUM_BANKS-1:0] install_pop,
    input logic      [NUM_BANKS-1:0] reissue,
    input logic      [NUM_BANKS-1:0] hold_waiting,
    input logic      [NUM_BANKS-1:0] search_valid,
    input op_kind_e                  search_kind [NUM_BANKS],
    input logic      [NUM_BANKS-1:0] search_hit,
    input logic      [   SLOT_W-1:0] search_slot [NUM_BANKS],
    input logic      [    CTX_W-1:0] search_ctx  [NUM_BANKS],
    input logic      [          1:0] search_line [NUM_BANKS],
    input mshr_id_t                  search_mshr [NUM_BANKS],
    input logic                      done_valid,
    input mshr_id_t                  done_mshr,
    input logic                      done_failed
);

  request_t                  accept_request[NUM_BANKS];
  op_t                       search_op     [NUM_BANKS];
  logic      [NUM_BANKS-1:0] replay_valid;
  request_t                  replay_head   [NUM_BANKS];
  logic      [NUM_BANKS-1:0] install_valid;
  op_t                       install_head  [NUM_BANKS];
  logic                      reissue_ok;
  logic      [NUM_BANKS-1:0] hold_push;
  line_ptr_t                 mshr_line     [ NUM_MSHR];
  ctx_mask_t                 mshr_blocked  [ NUM_MSHR];
  logic      [ NUM_MSHR-1:0] open;
  logic      [ NUM_MSHR-1:0] reading;
  logic      [ NUM_MSHR-1:0] filled;

  bhr_pipe_if #(.T(fill_fault_t)) fill_fault ();

  // Proofs start from the declared value, which Yosys honours
  // verilator lint_off PROCASSINIT
  logic started = 1'b0;
  // verilator lint_on PROCASSINIT

  bhr_ncache_mshr u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .commit        (commit),
      .accept        (accept),
      .accept_request(accept_request),
      .replay_valid  (replay_valid),
      .replay_head   (replay_head),
      .replay_pop    (replay_pop),
      .install_valid (install_valid),
      .install_head  (install_head),
      .install_pop   (install_pop),
      .reissue_ok    (reissue_ok),
      .reissue       (reissue),
      .hold_waiting  (hold_waiting),
      .search_op     (search_op),
      .search_hit    (search_hit),
      .hold_push     (hold_push),
      .mshr_line     (mshr_line),
      .mshr_blocked  (mshr_blocked),
      .open          (open),
      .done_valid    (done_valid),
      .done_mshr     (done_mshr),
      .done_failed   (done_failed),
      .done_resp     (done_failed ? AXI_SLVERR : AXI_OKAY),
      .fill_fault    (fill_fault)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Lines 0 to 3, each bank taking the lines of its parity. An install carries its MSHR's line.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    always_comb begin
      search_op[bank] = '0;
      search_op[bank].valid = search_valid[bank];
      search_op[bank].kind = search_kind[bank];
      search_op[bank].mshr = search_mshr[bank];
      search_op[bank].request.slot = search_slot[bank];
      search_op[bank].request.ctx = search_ctx[bank];
      search_op[bank].request.line  = (search_kind[bank] == OP_INSTALL) ?
          mshr_line[search_mshr[bank]] : LINE_PTR_W'(search_line[bank]);
      accept_request[bank] = '0;
      accept_request[bank].slot = search_slot[bank];
      accept_request[bank].ctx = search_ctx[bank];
      accept_request[bank].line = LINE_PTR_W'(search_line[bank]);
    end

    always_comb begin
      if (rst_n && search_valid[bank]) begin
        assume (search_line[bank][0] == 1'(bank));
        if (search_kind[bank] == OP_INSTALL) begin
          assume (filled[search_mshr[bank]] && mshr_line[search_mshr[bank]][0] == 1'(bank));
        end
      end
      if (rst_n) begin
        if (replay_pop[bank]) assume (replay_valid[bank]);
        if (install_pop[bank]) assume (install_valid[bank]);
      end
    end
  end

  // A read completes once, only for an MSHR that opened it, and two installs never name one MSHR
  always_comb begin
    if (rst_n) begin
      if (done_valid) assume (reading[done_mshr]);
      if (search_valid == 2'b11 && search_kind[0] == OP_INSTALL && search_kind[1] == OP_INSTALL) begin
        assume (search_mshr[0] != search_mshr[1]);
      end
      if (reissue != '0) assume (reissue_ok && reissue != 2'b11);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= '0;
      filled  <= '0;
    end else begin
      reading <= reading | open;
      if (done_valid) begin
        reading[done_mshr] <= 1'b0;
        if (!done_failed) filled[done_mshr] <= 1'b1;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (search_valid[bank] && search_kind[bank] == OP_INSTALL)
          filled[search_mshr[bank]] <= 1'b0;
      end
    end
  end

endmodule
