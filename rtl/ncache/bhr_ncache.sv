// Node cache
module bhr_ncache
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    bhr_vr_if.dst lookup[NUM_BANKS],

    bhr_credit_if.src box_out,
    bhr_credit_if.src tri_out,
    bhr_credit_if.src inst_out,

    bhr_pipe_if.src fill_fault,

    bhr_axi_rd_if.req fill_rd,

    bhr_cfg_if.unit   cfg,
    bhr_evt_if.ncache evt
);

  // Lookup ports and the skid buffers behind them
  logic        [  NUM_BANKS-1:0]               port_valid;
  logic        [  NUM_BANKS-1:0]               port_ready;
  lookup_req_t                                 port_data          [NUM_BANKS];
  logic        [  NUM_BANKS-1:0]               lookup_valid;
  logic        [  NUM_BANKS-1:0]               lookup_ready;
  lookup_req_t                                 lookup_data        [NUM_BANKS];
  request_t                                    new_request        [NUM_BANKS];

  // Issue stage
  op_t                                         candidate          [NUM_BANKS];
  logic        [  NUM_BANKS-1:0]               candidate_valid;
  logic        [  NUM_BANKS-1:0]               candidate_internal;
  tester_e                                     candidate_tester   [NUM_BANKS];
  logic        [  NUM_BANKS-1:0]               want_install;
  logic        [  NUM_BANKS-1:0]               install_grant;
  logic        [  NUM_BANKS-1:0]               want_reissue;
  logic        [  NUM_BANKS-1:0]               reissue_grant;
  logic        [  NUM_BANKS-1:0]               tester_win;
  logic        [  NUM_BANKS-1:0]               credit_left;
  logic        [  NUM_BANKS-1:0]               issue_ok;
  op_t                                         issue              [NUM_BANKS];
  logic                                        install_prefer1;
  logic                                        reissue_prefer1;
  logic                                        tester_prefer1;
  logic                                        tester_clash;

  // Credits of the testers
  logic        [NUM_TESTERS-1:0][CREDIT_W-1:0] credits;
  logic        [NUM_TESTERS-1:0][         1:0] credit_take;
  logic        [NUM_TESTERS-1:0][         1:0] credit_give;
  logic        [NUM_TESTERS-1:0]               credit_return;

  // Bank and MSHR connections
  logic        [  NUM_BANKS-1:0]               fill_read;
  mshr_id_t                                    fill_mshr          [NUM_BANKS];
  line_t                                       fill_line;
  logic                                        fill_read_any;
  mshr_id_t                                    fill_read_mshr;
  op_t                                         search_op          [NUM_BANKS];
  logic        [  NUM_BANKS-1:0]               search_hit;
  logic        [  NUM_BANKS-1:0]               hold_push;
  logic        [  NUM_BANKS-1:0]               hold_valid;
  request_t                                    hold_head          [NUM_BANKS];
  logic        [  NUM_BANKS-1:0]               hold_pop;
  logic        [  NUM_BANKS-1:0]               out_valid;
  request_t                                    out_request        [NUM_BANKS];
  line_t                                       out_line           [NUM_BANKS];
  logic        [  NUM_BANKS-1:0]               accept;
  logic        [  NUM_BANKS-1:0]               replay_valid;
  request_t                                    replay_head        [NUM_BANKS];
  logic        [  NUM_BANKS-1:0]               replay_pop;
  logic        [  NUM_BANKS-1:0]               install_valid;
  op_t                                         install_head       [NUM_BANKS];
  logic        [  NUM_BANKS-1:0]               install_pop;
  logic                                        reissue_ok;
  logic        [  NUM_BANKS-1:0]               reissue;
  line_ptr_t                                   mshr_line          [ NUM_MSHR];
  ctx_mask_t                                   mshr_blocked       [ NUM_MSHR];
  logic        [   NUM_MSHR-1:0]               mshr_open;
  logic                                        done_valid;
  mshr_id_t                                    done_mshr;
  logic                                        done_failed;
  axi_resp_e                                   done_resp;
  ctx_mask_t                                   commit;

  assign commit = cfg.commit;

  // Take each lookup port through a skid buffer, so that ready comes from a flop
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_port
    logic skid_ready;

    assign port_valid[bank] = lookup[bank].valid;
    assign port_data[bank] = lookup[bank].data;
    assign port_ready[bank] = rst_n && skid_ready;
    assign lookup[bank].ready = port_ready[bank];

    bhr_skid #(
        .T(lookup_req_t)
    ) u_lookup_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (port_valid[bank] && rst_n),
        .in_ready (skid_ready),
        .in_data  (port_data[bank]),
        .out_valid(lookup_valid[bank]),
        .out_ready(lookup_ready[bank]),
        .out_data (lookup_data[bank])
    );

    assign new_request[bank].slot = lookup_data[bank].slot;
    assign new_request[bank].ctx = lookup_data[bank].ctx;
    assign new_request[bank].level = lookup_data[bank].level;
    assign new_request[bank].kind = lookup_data[bank].kind;
    assign new_request[bank].inst_line = lookup_data[bank].inst_line;
    assign new_request[bank].tri_pick = lookup_data[bank].tri_pick;
    assign new_request[bank].line = lookup_data[bank].line;
  end

  // Pick one install at a time, because both banks share the fill buffer read port
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      want_install[bank] = install_valid[bank];
    end
    install_grant = want_install;
    if (want_install == '1) begin
      install_grant = install_prefer1 ? 2'b10 : 2'b01;
    end
  end

  // A bank with held misses sends only those, one at a time, while a free MSHR exists
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      want_reissue[bank] = hold_valid[bank] && reissue_ok && !install_grant[bank];
    end
    reissue_grant = want_reissue;
    if (want_reissue == '1) begin
      reissue_grant = reissue_prefer1 ? 2'b10 : 2'b01;
    end
  end

  // Choose each bank's operation: install, held miss, replay, then a new lookup
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      candidate[bank] = '0;
      candidate_internal[bank] = 1'b0;
      if (install_grant[bank]) begin
        candidate[bank] = install_head[bank];
        candidate_internal[bank] = 1'b1;
      end else if (hold_valid[bank]) begin
        candidate[bank].valid = reissue_grant[bank];
        candidate[bank].kind = OP_REISSUE;
        candidate[bank].request = hold_head[bank];
        candidate_internal[bank] = 1'b1;
      end else if (replay_valid[bank]) begin
        candidate[bank].valid = 1'b1;
        candidate[bank].kind = OP_REPLAY;
        candidate[bank].request = replay_head[bank];
        candidate_internal[bank] = 1'b1;
      end else begin
        candidate[bank].valid = lookup_valid[bank];
        candidate[bank].kind = OP_LOOKUP;
        candidate[bank].request = new_request[bank];
      end
      candidate_valid[bank]  = candidate[bank].valid;
      candidate_tester[bank] = tester_of(candidate[bank].request.kind);
    end
  end

  // Look up the credit of each candidate's tester
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      credit_left[bank] = 1'b0;
      for (int tester = 0; tester < NUM_TESTERS; tester++) begin
        if (candidate_tester[bank] == tester_e'(tester) && credits[tester] != '0) begin
          credit_left[bank] = 1'b1;
        end
      end
    end
  end

  // Send at most one operation a cycle to the triangle and the instance tester, so the banks' hits
  // never meet at their outputs. Both banks may take a box step, when the box tester has a credit
  // for each, because their hits meet in the box queue. Waiting work goes ahead of new lookups, and
  // the banks alternate otherwise.
  always_comb begin
    logic both_tested;
    logic both_box;
    both_tested = candidate_valid[0] && candidate_valid[1] &&
        (candidate[0].kind != OP_INSTALL) && (candidate[1].kind != OP_INSTALL);
    both_box = (candidate_tester[0] == TESTER_BOX) && (candidate_tester[1] == TESTER_BOX);
    tester_clash = both_tested && (candidate_tester[0] == candidate_tester[1]) &&
        (!both_box || (credits[TESTER_BOX] < CREDIT_W'(2)));
    tester_win = '1;
    if (tester_clash) begin
      if (candidate_internal[0] != candidate_internal[1]) begin
        tester_win = candidate_internal;
      end else begin
        tester_win = tester_prefer1 ? 2'b10 : 2'b01;
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      // Take nothing in reset, where the credits already read full
      if (candidate[bank].kind == OP_INSTALL) begin
        issue_ok[bank] = rst_n && candidate_valid[bank];
      end else begin
        issue_ok[bank] = rst_n && candidate_valid[bank] && tester_win[bank] && credit_left[bank];
      end
      issue[bank] = candidate[bank];
      issue[bank].valid = issue_ok[bank];
      install_pop[bank] = issue_ok[bank] && (candidate[bank].kind == OP_INSTALL);
      hold_pop[bank] = issue_ok[bank] && (candidate[bank].kind == OP_REISSUE);
      replay_pop[bank] = issue_ok[bank] && (candidate[bank].kind == OP_REPLAY);
      accept[bank] = issue_ok[bank] && (candidate[bank].kind == OP_LOOKUP);
    end
    lookup_ready = accept;
    reissue = hold_pop;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_prefer1 <= 1'b0;
      reissue_prefer1 <= 1'b0;
      tester_prefer1  <= 1'b0;
    end else begin
      if (want_install == '1) install_prefer1 <= !install_prefer1;
      if (want_reissue == '1) reissue_prefer1 <= !reissue_prefer1;
      if (tester_clash && (candidate_internal[0] == candidate_internal[1])) begin
        tester_prefer1 <= !tester_prefer1;
      end
    end
  end

  // Take a credit at issue and give it back when the lookup misses, up to two of each a cycle
  always_comb begin
    credit_take = '0;
    credit_give = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (issue_ok[bank] && (candidate[bank].kind != OP_INSTALL)) begin
        for (int tester = 0; tester < NUM_TESTERS; tester++) begin
          if (candidate_tester[bank] == tester_e'(tester)) credit_take[tester] += 2'd1;
        end
      end
      if (search_op[bank].valid && (search_op[bank].kind != OP_INSTALL) && !search_hit[bank]) begin
        for (int tester = 0; tester < NUM_TESTERS; tester++) begin
          if (tester_of(search_op[bank].request.kind) == tester_e'(tester)) begin
            credit_give[tester] += 2'd1;
          end
        end
      end
    end
    credit_return[TESTER_BOX]  = box_out.credit;
    credit_return[TESTER_TRI]  = tri_out.credit;
    credit_return[TESTER_INST] = inst_out.credit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tester = 0; tester < NUM_TESTERS; tester++) begin
        credits[tester] <= CREDIT_W'(TESTER_CREDITS);
      end
    end else begin
      for (int tester = 0; tester < NUM_TESTERS; tester++) begin
        credits[tester] <= credits[tester] - CREDIT_W'(credit_take[tester]) +
            CREDIT_W'(credit_give[tester]) + CREDIT_W'(credit_return[tester]);
      end
    end
  end

  // Banks
  assign fill_read_any  = fill_read != '0;
  assign fill_read_mshr = fill_read[1] ? fill_mshr[1] : fill_mshr[0];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    bhr_ncache_bank u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .issue       (issue[bank]),
        .commit      (commit),
        .mshr_blocked(mshr_blocked),
        .fill_read   (fill_read[bank]),
        .fill_mshr   (fill_mshr[bank]),
        .fill_line   (fill_line),
        .search_op   (search_op[bank]),
        .search_hit  (search_hit[bank]),
        .hold_push   (hold_push[bank]),
        .hold_valid  (hold_valid[bank]),
        .hold_head   (hold_head[bank]),
        .hold_pop    (hold_pop[bank]),
        .out_valid   (out_valid[bank]),
        .out_request (out_request[bank]),
        .out_line    (out_line[bank])
    );
  end

  bhr_ncache_mshr u_mshr (
      .clk           (clk),
      .rst_n         (rst_n),
      .commit        (commit),
      .accept        (accept),
      .accept_request(new_request),
      .replay_valid  (replay_valid),
      .replay_head   (replay_head),
      .replay_pop    (replay_pop),
      .install_valid (install_valid),
      .install_head  (install_head),
      .install_pop   (install_pop),
      .reissue_ok    (reissue_ok),
      .reissue       (reissue),
      .hold_waiting  (hold_valid),
      .search_op     (search_op),
      .search_hit    (search_hit),
      .hold_push     (hold_push),
      .mshr_line     (mshr_line),
      .mshr_blocked  (mshr_blocked),
      .open          (mshr_open),
      .done_valid    (done_valid),
      .done_mshr     (done_mshr),
      .done_failed   (done_failed),
      .done_resp     (done_resp),
      .fill_fault    (fill_fault)
  );

  bhr_ncache_fill u_fill (
      .clk        (clk),
      .rst_n      (rst_n),
      .open       (mshr_open),
      .mshr_line  (mshr_line),
      .fill_rd    (fill_rd),
      .done_valid (done_valid),
      .done_mshr  (done_mshr),
      .done_failed(done_failed),
      .done_resp  (done_resp),
      .read_enable(fill_read_any),
      .read_mshr  (fill_read_mshr),
      .read_line  (fill_line)
  );

  // Route the hits toward the testers; at most one bank has a hit for the triangle and the
  // instance tester
  logic [NUM_BANKS-1:0] to_box;
  logic [NUM_BANKS-1:0] to_tri;
  logic [NUM_BANKS-1:0] to_inst;
  logic                 tri_bank;
  logic                 inst_bank;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      to_box[bank]  = out_valid[bank] && (tester_of(out_request[bank].kind) == TESTER_BOX);
      to_tri[bank]  = out_valid[bank] && (tester_of(out_request[bank].kind) == TESTER_TRI);
      to_inst[bank] = out_valid[bank] && (tester_of(out_request[bank].kind) == TESTER_INST);
    end
  end

  assign tri_bank  = to_tri[1];
  assign inst_bank = to_inst[1];

  // Box queue. Each cycle the oldest of the queue's head, bank 0's hit and bank 1's hit goes to the
  // box tester and the others are written behind the queue's tail. Every entry holds a box credit,
  // so the queue never holds more than the tester's 16. Even and odd entries are in separate RAMs,
  // so that both banks' hits can be written in one cycle.
  box_in_t                   box_hit       [NUM_BANKS];
  logic    [BOX_QUEUE_W-1:0] box_head;
  logic    [BOX_QUEUE_W-1:0] box_tail;
  logic    [BOX_QUEUE_W-1:0] box_tail_next;
  logic    [  BOX_QUEUE_W:0] box_count;
  logic                      box_queued;
  logic    [            1:0] box_push;
  logic                      box_send;
  box_in_t                   box_first;
  box_in_t                   box_second;
  box_in_t                   box_bypass;
  logic                      box_from_ram;
  logic                      box_read_odd;
  logic    [            1:0] box_we;
  logic    [BOX_QUEUE_W-2:0] box_waddr     [        2];
  box_in_t                   box_wdata     [        2];
  box_in_t                   box_rdata     [        2];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_box_hit
    assign box_hit[bank].slot  = out_request[bank].slot;
    assign box_hit[bank].level = out_request[bank].level;
    assign box_hit[bank].node  = box_node_t'(out_line[bank]);
  end

  assign box_queued    = box_count != '0;
  assign box_send      = box_queued || (to_box != '0);
  assign box_tail_next = box_tail + BOX_QUEUE_W'(1);

  // Pass the first hit by the queue when it is empty, and queue the rest
  always_comb begin
    box_first  = to_box[0] ? box_hit[0] : box_hit[1];
    box_second = box_hit[1];
    box_push   = 2'(to_box[0]) + 2'(to_box[1]);
    if (!box_queued) begin
      box_push  = 2'(to_box == 2'b11);
      box_first = box_second;
    end
  end

  // Write the first queued hit at the tail, in the RAM of the tail's parity, and the second in the
  // other RAM
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      box_we[half]    = 1'b0;
      box_waddr[half] = '0;
      box_wdata[half] = box_first;
      if (box_push != '0 && box_tail[0] == 1'(half)) begin
        box_we[half]    = 1'b1;
        box_waddr[half] = box_tail[BOX_QUEUE_W-1:1];
      end
      if (box_push == 2'd2 && box_tail_next[0] == 1'(half)) begin
        box_we[half]    = 1'b1;
        box_waddr[half] = box_tail_next[BOX_QUEUE_W-1:1];
        box_wdata[half] = box_second;
      end
    end
  end

  // Read the head a cycle before it leaves
  for (genvar half = 0; half < 2; half++) begin : g_box_ram
    bhr_ram_1r1w #(
        .WIDTH($bits(box_in_t)),
        .DEPTH(BOX_QUEUE_DEPTH / 2)
    ) u_box_queue (
        .clk  (clk),
        .re   (rst_n && box_queued && (box_head[0] == 1'(half))),
        .raddr(box_head[BOX_QUEUE_W-1:1]),
        .rdata(box_rdata[half]),
        .we   (rst_n && box_we[half]),
        .waddr(box_waddr[half]),
        .wdata(box_wdata[half])
    );
  end

  // Advance the pointers and the count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      box_head  <= '0;
      box_tail  <= '0;
      box_count <= '0;
    end else begin
      box_head  <= box_head + BOX_QUEUE_W'(box_queued);
      box_tail  <= box_tail + BOX_QUEUE_W'(box_push);
      box_count <= box_count + (BOX_QUEUE_W + 1)'(box_push) - (BOX_QUEUE_W + 1)'(box_queued);
    end
  end

  // Remember which register holds the next box line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      box_from_ram <= 1'b0;
      box_read_odd <= 1'b0;
    end else begin
      box_from_ram <= box_queued;
      box_read_odd <= box_head[0];
    end
  end

  // Hold the hit that passes the queue
  always_ff @(posedge clk) begin
    if (!box_queued && (to_box != '0)) begin
      box_bypass <= to_box[0] ? box_hit[0] : box_hit[1];
    end
  end

  // Drive the box line from the RAM's read register or the bypass register, with no flop behind the
  // select, so that a hit that passes the empty queue keeps the five-cycle latency
  assign box_out.data = !box_from_ram ? box_bypass : box_read_odd ? box_rdata[1] : box_rdata[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      box_out.valid  <= 1'b0;
      tri_out.valid  <= 1'b0;
      inst_out.valid <= 1'b0;
    end else begin
      box_out.valid  <= box_send;
      tri_out.valid  <= to_tri != '0;
      inst_out.valid <= to_inst != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (to_tri != '0) begin
      tri_out.data.slot  <= out_request[tri_bank].slot;
      tri_out.data.level <= out_request[tri_bank].level;
      tri_out.data.pick  <= out_request[tri_bank].tri_pick;
      tri_out.data.rec   <= tri_rec_t'(out_line[tri_bank]);
    end
    if (to_inst != '0) begin
      inst_out.data.slot <= out_request[inst_bank].slot;
      inst_out.data.line <= out_request[inst_bank].inst_line;
      inst_out.data.rec  <= inst_rec_t'(out_line[inst_bank]);
    end
  end

  // Count hits and misses of new lookups; two in a cycle leave as pulses in later cycles
  logic [1:0] hit_count;
  logic [1:0] miss_count;

  always_comb begin
    hit_count  = '0;
    miss_count = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (search_op[bank].valid && (search_op[bank].kind == OP_LOOKUP)) begin
        hit_count  = hit_count + 2'(search_hit[bank]);
        miss_count = miss_count + 2'(!search_hit[bank]);
      end
    end
  end

  bhr_ncache_perf u_hit_perf (
      .clk   (clk),
      .rst_n (rst_n),
      .events(hit_count),
      .pulse (evt.perf_cache_hit)
  );

  bhr_ncache_perf u_miss_perf (
      .clk   (clk),
      .rst_n (rst_n),
      .events(miss_count),
      .pulse (evt.perf_cache_miss)
  );

endmodule
