// Node cache bank statistics
`ifndef SYNTHESIS
module bhr_ncache_stats
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_BANKS-1:0] lookup_valid,
    input logic [NUM_BANKS-1:0] lookup_ready,
    input logic [NUM_BANKS-1:0] candidate_valid,
    input logic [NUM_BANKS-1:0] issue_ok,
    input logic [NUM_BANKS-1:0] install,
    input logic [NUM_BANKS-1:0] credit_left,
    input tester_e              tester      [NUM_BANKS],
    input logic [NUM_BANKS-1:0] hold_valid,
    input op_t                  search_op   [NUM_BANKS],
    input logic [NUM_BANKS-1:0] search_hit,
    input logic [ NUM_MSHR-1:0] busy,
    input line_ptr_t            mshr_line   [ NUM_MSHR]
);

  // Counts since reset or the last clear, read by hierarchical reference
  longint cycles;
  longint ready_low     [NUM_BANKS];
  longint stalled       [NUM_BANKS];
  longint lookups       [NUM_BANKS];
  longint hits          [NUM_BANKS];
  longint replays       [NUM_BANKS];
  longint installs      [NUM_BANKS];
  longint mshr_busy_sum [NUM_BANKS];
  longint idle_empty    [NUM_BANKS];
  longint idle_held     [NUM_BANKS];
  longint idle_credit   [NUM_BANKS];
  longint idle_tester   [NUM_BANKS];
  longint issued        [NUM_BANKS][NUM_TESTERS];

  function automatic void clear();
    cycles = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      ready_low[bank]     = 0;
      stalled[bank]       = 0;
      lookups[bank]       = 0;
      hits[bank]          = 0;
      replays[bank]       = 0;
      installs[bank]      = 0;
      mshr_busy_sum[bank] = 0;
      idle_empty[bank]    = 0;
      idle_held[bank]     = 0;
      idle_credit[bank]   = 0;
      idle_tester[bank]   = 0;
      for (int target = 0; target < NUM_TESTERS; target++) issued[bank][target] = 0;
    end
  endfunction

  function automatic real ratio(longint part, longint whole);
    return (whole == 0) ? 0.0 : real'(part) / real'(whole);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic real ready_low_fraction(int bank);
    return ratio(ready_low[bank], cycles);
  endfunction

  function automatic real hit_rate(int bank);
    return ratio(hits[bank], lookups[bank]);
  endfunction

  function automatic real mshr_occupancy(int bank);
    return ratio(mshr_busy_sum[bank], cycles);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Print one line per bank
  function automatic void report(string label);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      $display("%s: node cache bank %0d: lookup ready low %0.3f, stalled %0.3f, hit rate %0.3f of %0d lookups, busy MSHRs %0.2f, %0d installs over %0d cycles",
               label, bank, ready_low_fraction(bank), ratio(stalled[bank], cycles),
               hit_rate(bank), lookups[bank], mshr_occupancy(bank), installs[bank], cycles);
      $display("%s: node cache bank %0d: issue idle %0.3f with nothing to issue, %0.3f holding misses, %0.3f without a tester credit, %0.3f with the tester taken by the other bank",
               label, bank, ratio(idle_empty[bank], cycles), ratio(idle_held[bank], cycles),
               ratio(idle_credit[bank], cycles), ratio(idle_tester[bank], cycles));
      $display("%s: node cache bank %0d: lookups and replays issued to the box, triangle and instance testers in %0.3f, %0.3f and %0.3f of cycles, installs in %0.3f",
               label, bank, ratio(issued[bank][TESTER_BOX], cycles),
               ratio(issued[bank][TESTER_TRI], cycles), ratio(issued[bank][TESTER_INST], cycles),
               ratio(installs[bank], cycles));
    end
  endfunction

  initial clear();

  // Count every cycle out of reset. Counters are read at any time, so they take blocking updates.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      clear();
    end else begin
      cycles++;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (!lookup_ready[bank]) ready_low[bank]++;
        if (lookup_valid[bank] && !lookup_ready[bank]) stalled[bank]++;
        if (issue_ok[bank] && !install[bank]) issued[bank][int'(tester[bank])]++;
        if (!issue_ok[bank]) begin
          if (candidate_valid[bank] && !credit_left[bank]) idle_credit[bank]++;
          else if (candidate_valid[bank]) idle_tester[bank]++;
          else if (hold_valid[bank]) idle_held[bank]++;
          else idle_empty[bank]++;
        end
        if (search_op[bank].valid) begin
          case (search_op[bank].kind)
            OP_LOOKUP: begin
              lookups[bank]++;
              if (search_hit[bank]) hits[bank]++;
            end
            OP_INSTALL: installs[bank]++;
            default: replays[bank]++;
          endcase
        end
      end
      for (int mshr = 0; mshr < NUM_MSHR; mshr++) begin
        if (busy[mshr]) mshr_busy_sum[int'(mshr_line[mshr][0])]++;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind bhr_ncache bhr_ncache_stats u_ncache_stats (
    .clk         (clk),
    .rst_n       (rst_n),
    .lookup_valid(port_valid),
    .lookup_ready(port_ready),
    .candidate_valid(candidate_valid),
    .issue_ok    (issue_ok),
    .credit_left (credit_left),
    .tester      (candidate_tester),
    .install     (install_pop),
    .hold_valid  (hold_valid),
    .search_op   (search_op),
    .search_hit  (search_hit),
    .busy        (u_mshr.busy),
    .mshr_line   (mshr_line)
);
`endif
