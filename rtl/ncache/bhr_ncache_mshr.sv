// Node cache MSHRs and waiting lists
module bhr_ncache_mshr
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input ctx_mask_t commit,

    // Issue stage
    input  logic     [NUM_BANKS-1:0] accept,
    input  request_t                 accept_request[NUM_BANKS],
    output logic     [NUM_BANKS-1:0] replay_valid,
    output request_t                 replay_head   [NUM_BANKS],
    input  logic     [NUM_BANKS-1:0] replay_pop,
    output logic     [NUM_BANKS-1:0] install_valid,
    output op_t                      install_head  [NUM_BANKS],
    input  logic     [NUM_BANKS-1:0] install_pop,
    output logic                     reissue_ok,
    input  logic     [NUM_BANKS-1:0] reissue,
    input  logic     [NUM_BANKS-1:0] hold_waiting,

    // Search stage
    input  op_t                  search_op [NUM_BANKS],
    input  logic [NUM_BANKS-1:0] search_hit,
    output logic [NUM_BANKS-1:0] hold_push,

    // MSHR state
    output line_ptr_t mshr_line   [NUM_MSHR],
    output ctx_mask_t mshr_blocked[NUM_MSHR],

    // Line reads
    output logic     [NUM_MSHR-1:0] open,
    input  logic                    done_valid,
    input  mshr_id_t                done_mshr,
    input  logic                    done_failed,
    input  axi_resp_e               done_resp,

    bhr_pipe_if.src fill_fault
);

  localparam int FREE_COUNT_W = $clog2(NUM_MSHR + 1);

  typedef logic [SLOT_W-1:0] slot_t;

  // MSHR table
  logic     [    NUM_MSHR-1:0] busy;
  logic     [    NUM_MSHR-1:0] failed;
  slot_t                       head                 [ NUM_MSHR];
  slot_t                       tail                 [ NUM_MSHR];
  slot_t                       second               [ NUM_MSHR];
  logic     [    NUM_MSHR-1:0] head_linked;
  slot_t                       next_slot            [NUM_SLOTS];

  // Search and allocation
  logic     [   NUM_BANKS-1:0] miss;
  logic     [   NUM_BANKS-1:0] merge;
  logic     [   NUM_BANKS-1:0] want;
  logic     [   NUM_BANKS-1:0] grant;
  logic     [   NUM_BANKS-1:0] install_done;
  mshr_id_t                    match_id             [NUM_BANKS];
  mshr_id_t                    alloc_id             [NUM_BANKS];
  logic     [    NUM_MSHR-1:0] free_mshrs;
  logic     [FREE_COUNT_W-1:0] free_count;
  logic     [FREE_COUNT_W-1:0] avail;
  logic     [   NUM_BANKS-1:0] reserved_here;
  logic                        reserve_active;
  logic                        reserve_bank;
  logic                        hold_back;
  logic                        first_bank;

  // Replay lists and the stored requests behind them
  logic     [   NUM_BANKS-1:0] replay_nonempty;
  slot_t                       replay_first         [NUM_BANKS];
  slot_t                       replay_last          [NUM_BANKS];
  logic     [   NUM_BANKS-1:0] replay_nonempty_next;
  slot_t                       replay_first_next    [NUM_BANKS];
  slot_t                       replay_last_next     [NUM_BANKS];
  logic     [   NUM_BANKS-1:0] replay_link;
  stored_t                     stored               [NUM_BANKS];

  // Second slot of each replay list, read a cycle ahead of its pop. Its link is kept as a net of its
  // own, so that synthesis reads it before the late pop and does not fold the pop into the read.
  slot_t                       replay_second        [NUM_BANKS];
  slot_t                       replay_second_next   [NUM_BANKS];
  (* keep *)
  slot_t                       replay_third         [NUM_BANKS];

  // Link writes of the merges, one cycle behind the merge
  logic     [   NUM_BANKS-1:0] link_valid;
  slot_t                       link_at              [NUM_BANKS];
  slot_t                       link_to              [NUM_BANKS];

  // Failed MSHRs with their responses, and the walk of their waiting lists
  typedef struct packed {
    mshr_id_t  mshr;
    axi_resp_e resp;
  } failure_t;

  logic                        fault_push;
  logic                        fault_queued;
  failure_t                    fault_next;
  axi_resp_e                   fault_resp;
  logic                        fault_load;
  logic                        fault_active;
  mshr_id_t                    fault_mshr;
  slot_t                       fault_slot;
  logic                        fault_last;
  logic                        fault_nonempty;

  assign free_mshrs = ~busy;

  always_comb begin
    free_count = '0;
    for (int mshr = 0; mshr < NUM_MSHR; mshr++) begin
      free_count = free_count + FREE_COUNT_W'(free_mshrs[mshr]);
    end
  end

  // Search the MSHRs for the missed line. A failed MSHR takes no merge, and one blocked for a
  // context takes none of that context.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic found;
      found = 1'b0;
      match_id[bank] = '0;
      miss[bank] = search_op[bank].valid && (search_op[bank].kind != OP_INSTALL) &&
          !search_hit[bank];
      install_done[bank] = search_op[bank].valid && (search_op[bank].kind == OP_INSTALL);
      for (int mshr = NUM_MSHR - 1; mshr >= 0; mshr--) begin
        if (busy[mshr] && !failed[mshr] && (mshr_line[mshr] == search_op[bank].request.line) &&
            !mshr_blocked[mshr][search_op[bank].request.ctx]) begin
          found = 1'b1;
          match_id[bank] = MSHR_W'(mshr);
        end
      end
      merge[bank] = miss[bank] && found;
      want[bank]  = miss[bank] && !found;
    end
  end

  // Pick free MSHRs from opposite ends so the two banks never take the same one
  always_comb begin
    alloc_id[0] = '0;
    alloc_id[1] = '0;
    for (int mshr = NUM_MSHR - 1; mshr >= 0; mshr--) begin
      if (free_mshrs[mshr]) alloc_id[0] = MSHR_W'(mshr);
    end
    for (int mshr = 0; mshr < NUM_MSHR; mshr++) begin
      if (free_mshrs[mshr]) alloc_id[1] = MSHR_W'(mshr);
    end
  end

  // Keep one MSHR back while a miss is held, and then while the held miss travels from the issue
  // stage, and serve it first in its search. A held miss then needs only a free MSHR to issue.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      reserved_here[bank] = reserve_active && (reserve_bank == 1'(bank)) &&
          search_op[bank].valid && (search_op[bank].kind == OP_REISSUE);
    end
    hold_back  = reserve_active ? (reserved_here == '0) : (hold_waiting != '0);
    first_bank = reserved_here[1];
    avail      = free_count - FREE_COUNT_W'(hold_back && free_count != '0);
    grant      = '0;
    if (want[first_bank] && avail != '0) begin
      grant[first_bank] = 1'b1;
    end
    if (want[!first_bank] && (avail - FREE_COUNT_W'(grant[first_bank])) != '0) begin
      grant[!first_bank] = 1'b1;
    end
    hold_push  = want & ~grant;
    reissue_ok = !reserve_active && (free_count != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_active <= 1'b0;
      reserve_bank   <= 1'b0;
    end else if (reissue != '0) begin
      reserve_active <= 1'b1;
      reserve_bank   <= reissue[1];
    end else if (reserved_here != '0) begin
      reserve_active <= 1'b0;
    end
  end

  always_comb begin
    open = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (grant[bank]) open[alloc_id[bank]] = 1'b1;
    end
  end

  // Update the MSHR table. A failed MSHR stays busy until its last waiter has been faulted, so
  // that its response is still there for each of them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= '0;
      failed      <= '0;
      head_linked <= '0;
      for (int mshr = 0; mshr < NUM_MSHR; mshr++) begin
        mshr_line[mshr]    <= '0;
        mshr_blocked[mshr] <= '0;
        head[mshr]         <= '0;
        tail[mshr]         <= '0;
        second[mshr]       <= '0;
      end
    end else begin
      for (int mshr = 0; mshr < NUM_MSHR; mshr++) begin
        if (busy[mshr]) begin
          mshr_blocked[mshr] <= mshr_blocked[mshr] | commit;
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (grant[bank]) begin
          busy[alloc_id[bank]]         <= 1'b1;
          mshr_line[alloc_id[bank]]    <= search_op[bank].request.line;
          mshr_blocked[alloc_id[bank]] <= commit;
          head[alloc_id[bank]]         <= search_op[bank].request.slot;
          tail[alloc_id[bank]]         <= search_op[bank].request.slot;
          head_linked[alloc_id[bank]]  <= 1'b0;
        end
        if (merge[bank]) begin
          tail[match_id[bank]]        <= search_op[bank].request.slot;
          head_linked[match_id[bank]] <= 1'b1;
        end
        for (int mshr = 0; mshr < NUM_MSHR; mshr++) begin
          if (merge[bank] && (match_id[bank] == MSHR_W'(mshr)) && !head_linked[mshr]) begin
            second[mshr] <= search_op[bank].request.slot;
          end
        end
        if (install_done[bank]) begin
          busy[search_op[bank].mshr] <= 1'b0;
        end
      end
      if (fault_push) begin
        failed[done_mshr] <= 1'b1;
      end
      if (fault_active && fault_last) begin
        busy[fault_mshr]   <= 1'b0;
        failed[fault_mshr] <= 1'b0;
      end
    end
  end

  // Installs wait per bank in completion order
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_install
    logic     push;
    mshr_id_t first;

    assign push = done_valid && !done_failed && (mshr_line[done_mshr][0] == 1'(bank));

    bhr_fifo #(
        .T    (mshr_id_t),
        .DEPTH(NUM_MSHR)
    ) u_installs (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push),
        // One entry per MSHR, so the queue never fills
        // verilator lint_off PINCONNECTEMPTY
        .in_ready (),
        // verilator lint_on PINCONNECTEMPTY
        .in_data  (done_mshr),
        .out_valid(install_valid[bank]),
        .out_ready(install_pop[bank]),
        .out_data (first),
        // verilator lint_off PINCONNECTEMPTY
        .count    (),
        .free     ()
        // verilator lint_on PINCONNECTEMPTY
    );

    always_comb begin
      install_head[bank] = '0;
      install_head[bank].valid = install_valid[bank];
      install_head[bank].kind = OP_INSTALL;
      install_head[bank].mshr = first;
      install_head[bank].request.line = mshr_line[first];
    end
  end

  // Replay lists: pop at issue, splice an installed MSHR's waiters at the tail. The pop is decided
  // late in the issue stage, so each next value is formed for both outcomes from registers and the
  // pop only selects between them.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic  single;
      slot_t installed_head;
      slot_t installed_second;
      slot_t stay_first;
      slot_t stay_second;
      slot_t pop_first;
      slot_t pop_second;

      single = (replay_first[bank] == replay_last[bank]);
      replay_third[bank] = next_slot[replay_second[bank]];
      installed_head = head[search_op[bank].mshr];
      installed_second = second[search_op[bank].mshr];

      // Write the splice link whether or not the pop empties the list. The popped tail is in the
      // pipeline then, and its link is written again before anything reads it.
      replay_link[bank] = install_done[bank] && replay_nonempty[bank];
      replay_last_next[bank] = install_done[bank] ? tail[search_op[bank].mshr] : replay_last[bank];

      // Without a pop
      if (!replay_nonempty[bank] && install_done[bank]) begin
        stay_first  = installed_head;
        stay_second = installed_second;
      end else if (install_done[bank] && single) begin
        stay_first  = replay_first[bank];
        stay_second = installed_head;
      end else begin
        stay_first  = replay_first[bank];
        stay_second = replay_second[bank];
      end

      // With a pop
      if (single) begin
        pop_first  = installed_head;
        pop_second = installed_second;
      end else if (install_done[bank] && (replay_second[bank] == replay_last[bank])) begin
        pop_first  = replay_second[bank];
        pop_second = installed_head;
      end else begin
        pop_first  = replay_second[bank];
        pop_second = replay_third[bank];
      end

      if (replay_pop[bank]) begin
        replay_nonempty_next[bank] = !single || install_done[bank];
        replay_first_next[bank] = pop_first;
        replay_second_next[bank] = pop_second;
      end else begin
        replay_nonempty_next[bank] = replay_nonempty[bank] || install_done[bank];
        replay_first_next[bank] = stay_first;
        replay_second_next[bank] = stay_second;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_nonempty <= '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        replay_first[bank]  <= '0;
        replay_second[bank] <= '0;
        replay_last[bank]   <= '0;
      end
    end else begin
      replay_nonempty <= replay_nonempty_next;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        replay_first[bank]  <= replay_first_next[bank];
        replay_second[bank] <= replay_second_next[bank];
        replay_last[bank]   <= replay_last_next[bank];
      end
    end
  end

  // Read the request of the next replay head one cycle ahead
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_requests
    stored_t written;

    assign written.ctx   = accept_request[bank].ctx;
    assign written.level = accept_request[bank].level;
    assign written.kind  = accept_request[bank].kind;
    assign written.inst_line = accept_request[bank].inst_line;
    assign written.tri_pick = accept_request[bank].tri_pick;
    assign written.line  = accept_request[bank].line;

    bhr_ram_1r1w #(
        .WIDTH($bits(stored_t)),
        .DEPTH(NUM_SLOTS)
    ) u_requests (
        .clk  (clk),
        .re   (rst_n && replay_nonempty_next[bank]),
        .raddr(replay_first_next[bank]),
        .rdata(stored[bank]),
        .we   (rst_n && accept[bank]),
        .waddr(accept_request[bank].slot),
        .wdata(written)
    );

    assign replay_valid[bank]      = replay_nonempty[bank];
    assign replay_head[bank].slot  = replay_first[bank];
    assign replay_head[bank].ctx   = stored[bank].ctx;
    assign replay_head[bank].level = stored[bank].level;
    assign replay_head[bank].kind  = stored[bank].kind;
    assign replay_head[bank].inst_line = stored[bank].inst_line;
    assign replay_head[bank].tri_pick = stored[bank].tri_pick;
    assign replay_head[bank].line  = stored[bank].line;
  end

  // Queue the failed MSHRs. Each is queued at most once while busy, so the queue never fills.
  assign fault_push = done_valid && done_failed;

  bhr_fifo #(
      .T    (failure_t),
      .DEPTH(NUM_MSHR)
  ) u_faults (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fault_push),
      // verilator lint_off PINCONNECTEMPTY
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  ('{mshr: done_mshr, resp: done_resp}),
      .out_valid(fault_queued),
      .out_ready(fault_load),
      .out_data (fault_next),
      // verilator lint_off PINCONNECTEMPTY
      .count    (),
      .free     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Walk the waiting list of one failed MSHR at a time, one slot a cycle to the scheduler, and
  // start the next one in the cycle after its last slot
  assign fault_last = (fault_slot == tail[fault_mshr]);
  assign fault_load = fault_queued && (!fault_active || fault_last);
  assign fault_nonempty = fault_active || fault_queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_active <= 1'b0;
      fault_mshr   <= '0;
      fault_slot   <= '0;
      fault_resp   <= AXI_OKAY;
    end else if (fault_load) begin
      fault_active <= 1'b1;
      fault_mshr   <= fault_next.mshr;
      fault_slot   <= head[fault_next.mshr];
      fault_resp   <= fault_next.resp;
    end else if (fault_active) begin
      fault_active <= !fault_last;
      fault_slot   <= next_slot[fault_slot];
    end
  end

  assign fill_fault.valid = fault_active;
  assign fill_fault.data  = '{slot: fault_slot, resp: fault_resp};

  // Register each merge's link and write it at the old tail a cycle later, which keeps the MSHR
  // search out of the next-slot decode. An install of the merged MSHR in the next cycle takes the
  // head's link from second instead, and every read of next_slot comes two cycles after the merge
  // or later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid <= '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        link_at[bank] <= '0;
        link_to[bank] <= '0;
      end
    end else begin
      link_valid <= merge;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        link_at[bank] <= tail[match_id[bank]];
        link_to[bank] <= search_op[bank].request.slot;
      end
    end
  end

  // Links of the waiting lists
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        next_slot[slot] <= '0;
      end
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (link_valid[bank]) begin
          next_slot[link_at[bank]] <= link_to[bank];
        end
        if (replay_link[bank]) begin
          next_slot[replay_last[bank]] <= head[search_op[bank].mshr];
        end
      end
    end
  end

endmodule
