// Node cache bank tag proof harness
module bhr_ncache_bank_formal
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 issue_valid,
    input op_kind_e             issue_kind,
    input logic                 issue_mshr,
    input logic     [CTX_W-1:0] issue_ctx,
    input logic                 issue_set,
    input logic     [      2:0] issue_tag,
    input logic                 issue_parity,

    input ctx_mask_t commit,
    input ctx_mask_t blocked0,
    input ctx_mask_t blocked1
);

  localparam int SETS = 2;

  op_t issue;
  ctx_mask_t mshr_blocked[NUM_MSHR];

  // Outputs outside the tag rule stay open
  /* verilator lint_off UNUSEDSIGNAL */
  logic fill_read;
  mshr_id_t fill_mshr;
  op_t search_op;
  logic search_hit;
  logic hold_valid;
  request_t hold_head;
  logic out_valid;
  request_t out_request;
  line_t out_line;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lines of sets 0 and 1 with eight tags, so that installs evict; MSHRs 0 and 1
  always_comb begin
    issue = '0;
    issue.valid = issue_valid;
    issue.kind = issue_kind;
    issue.mshr = mshr_id_t'(issue_mshr);
    issue.request.ctx = issue_ctx;
    issue.request.line = line_ptr_t'({issue_tag, 5'd0, issue_set, issue_parity});
    for (int m = 0; m < NUM_MSHR; m++) mshr_blocked[m] = '0;
    mshr_blocked[0] = blocked0;
    mshr_blocked[1] = blocked1;
  end

  bhr_ncache_bank u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .commit      (commit),
      .mshr_blocked(mshr_blocked),
      .fill_read   (fill_read),
      .fill_mshr   (fill_mshr),
      .fill_line   ('0),
      .search_op   (search_op),
      .search_hit  (search_hit),
      .hold_push   (1'b0),
      .hold_valid  (hold_valid),
      .hold_head   (hold_head),
      .hold_pop    (1'b0),
      .out_valid   (out_valid),
      .out_request (out_request),
      .out_line    (out_line)
  );

  // Proofs start from the declared value, which Yosys honours
  // verilator lint_off PROCASSINIT
  logic started = 1'b0;
  // verilator lint_on PROCASSINIT

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Shadow of the tag rows of the two sets
  set_tags_t [SETS-1:0] shadow;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SETS; s++) begin
      if (u_dut.tag_we && u_dut.tag_waddr == SET_W'(s)) shadow[s] <= u_dut.tag_wdata;
    end
  end

  // A line is valid in at most one way of its set
  logic [SETS-1:0] duplicate;

  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      duplicate[s] = 1'b0;
      for (int first = 0; first < NUM_WAYS; first++) begin
        for (int second = first + 1; second < NUM_WAYS; second++) begin
          if (u_dut.valid[s][first] != '0 && u_dut.valid[s][second] != '0 &&
              shadow[s][CACHE_TAG_W*first+:CACHE_TAG_W] == shadow[s][CACHE_TAG_W*second+:CACHE_TAG_W]) begin
            duplicate[s] = 1'b1;
          end
        end
      end
    end
  end

  a_line_in_one_way :
  assert property (@(posedge clk) !rst_n || duplicate == '0);

  // Reach a full set that evicts a way, and an install of a line already present
  c_evict :
  cover property (@(posedge clk) rst_n && u_dut.install_write && !u_dut.present && !u_dut.empty);

  c_present :
  cover property (@(posedge clk) rst_n && u_dut.install_write && u_dut.present);

endmodule
