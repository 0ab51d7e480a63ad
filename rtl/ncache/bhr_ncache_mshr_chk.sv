// Node cache MSHR checker
`ifndef SYNTHESIS
module bhr_ncache_mshr_chk
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input op_t                       search_op      [NUM_BANKS],
    input logic      [NUM_BANKS-1:0] search_hit,
    input logic      [NUM_BANKS-1:0] merge,
    input logic      [NUM_BANKS-1:0] grant,
    input logic      [NUM_BANKS-1:0] hold_push,
    input logic      [NUM_BANKS-1:0] install_done,
    input mshr_id_t                  match_id       [NUM_BANKS],
    input mshr_id_t                  alloc_id       [NUM_BANKS],
    input logic      [NUM_BANKS-1:0] replay_pop,
    input logic      [NUM_BANKS-1:0] replay_nonempty,
    input logic      [   SLOT_W-1:0] replay_first   [NUM_BANKS],
    input logic      [   SLOT_W-1:0] replay_second  [NUM_BANKS],
    input logic      [   SLOT_W-1:0] replay_last    [NUM_BANKS],
    input logic      [NUM_BANKS-1:0] replay_link,
    input logic      [NUM_BANKS-1:0] link_valid,
    input logic      [   SLOT_W-1:0] link_at        [NUM_BANKS],
    input logic      [   SLOT_W-1:0] link_to        [NUM_BANKS],
    input logic      [   SLOT_W-1:0] head           [ NUM_MSHR],
    input logic      [   SLOT_W-1:0] tail           [ NUM_MSHR],
    input logic      [   SLOT_W-1:0] second         [ NUM_MSHR],
    input logic      [ NUM_MSHR-1:0] head_linked,
    input logic      [   SLOT_W-1:0] next_slot      [NUM_SLOTS],
    input logic                      done_valid,
    input mshr_id_t                  done_mshr,
    input logic                      done_failed,
    input logic                      fault_nonempty,
    input logic                      fault_active,
    input logic      [   SLOT_W-1:0] fault_slot,
    input logic      [ NUM_MSHR-1:0] busy,
    input logic      [ NUM_MSHR-1:0] failed,
    input line_ptr_t                 mshr_line      [ NUM_MSHR],
    input ctx_mask_t                 mshr_blocked   [ NUM_MSHR],
    input logic                      reserve_active
);

  // Where each slot waits: nowhere, in a bank pipeline, held, on an MSHR, replaying or faulting
  typedef enum int {
    AT_NONE,
    AT_PIPE,
    AT_HOLD,
    AT_MSHR,
    AT_REPLAY,
    AT_FAULT
  } place_e;

  place_e place       [NUM_SLOTS];
  int     owner       [NUM_SLOTS];
  int     bank_of     [NUM_SLOTS];
  logic   misplaced;
  logic   lost;
  logic   empty_mshr;
  logic   double_mshr;
  string  problem;

  initial begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) place[slot] = AT_NONE;
  end

  // Follow every slot through the lists and flag a move from the wrong place. The cycle's events
  // are applied in order, which takes blocking updates of the shadow.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    misplaced  <= 1'b0;
    empty_mshr <= 1'b0;
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) place[slot] = AT_NONE;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (replay_pop[bank]) begin
          int slot;
          slot = int'(replay_first[bank]);
          if (place[slot] != AT_REPLAY || bank_of[slot] != bank) begin
            misplaced <= 1'b1;
            problem = $sformatf("slot %0d replayed from %s", slot, place[slot].name());
          end
          place[slot] = AT_PIPE;
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (search_op[bank].valid && search_op[bank].kind != OP_INSTALL) begin
          int slot;
          slot = int'(search_op[bank].request.slot);
          case (search_op[bank].kind)
            OP_LOOKUP: begin
              if (place[slot] != AT_NONE) begin
                misplaced <= 1'b1;
                problem = $sformatf("slot %0d looked up while %s", slot, place[slot].name());
              end
            end
            OP_REPLAY: begin
              if (place[slot] != AT_PIPE) begin
                misplaced <= 1'b1;
                problem = $sformatf("slot %0d replay found it %s", slot, place[slot].name());
              end
            end
            default: begin
              if (place[slot] != AT_HOLD || bank_of[slot] != bank) begin
                misplaced <= 1'b1;
                problem = $sformatf("slot %0d reissued from %s", slot, place[slot].name());
              end
            end
          endcase
          bank_of[slot] = bank;
          if (search_hit[bank]) begin
            place[slot] = AT_NONE;
          end else if (merge[bank]) begin
            place[slot] = AT_MSHR;
            owner[slot] = int'(match_id[bank]);
          end else if (grant[bank]) begin
            place[slot] = AT_MSHR;
            owner[slot] = int'(alloc_id[bank]);
          end else if (hold_push[bank]) begin
            place[slot] = AT_HOLD;
          end else begin
            misplaced <= 1'b1;
            problem = $sformatf("slot %0d missed and went nowhere", slot);
          end
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (install_done[bank]) begin
          int waiters;
          waiters = 0;
          for (int slot = 0; slot < NUM_SLOTS; slot++) begin
            if (place[slot] == AT_MSHR && owner[slot] == int'(search_op[bank].mshr)) begin
              place[slot]   = AT_REPLAY;
              bank_of[slot] = bank;
              waiters++;
            end
          end
          if (waiters == 0) empty_mshr <= 1'b1;
        end
      end
      if (done_valid && done_failed) begin
        int waiters;
        waiters = 0;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (place[slot] == AT_MSHR && owner[slot] == int'(done_mshr)) begin
            place[slot] = AT_FAULT;
            waiters++;
          end
        end
        if (waiters == 0) empty_mshr <= 1'b1;
      end
      if (fault_active) begin
        int slot;
        slot = int'(fault_slot);
        if (place[slot] != AT_FAULT) begin
          misplaced <= 1'b1;
          problem = $sformatf("slot %0d faulted from %s", slot, place[slot].name());
        end
        place[slot] = AT_NONE;
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // An empty list holds no slot
  always_comb begin
    lost = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (place[slot] == AT_REPLAY && !replay_nonempty[bank_of[slot]]) lost = 1'b1;
      if (place[slot] == AT_FAULT && !fault_nonempty) lost = 1'b1;
      if (place[slot] == AT_MSHR && !busy[owner[slot]]) lost = 1'b1;
    end
  end

  // An allocated line has no other MSHR that could have taken the lookup as a merge
  always_comb begin
    double_mshr = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (grant[bank]) begin
        for (int mshr = 0; mshr < NUM_MSHR; mshr++) begin
          if (busy[mshr] && !failed[mshr] && mshr_line[mshr] == search_op[bank].request.line &&
              !mshr_blocked[mshr][search_op[bank].request.ctx]) begin
            double_mshr = 1'b1;
          end
        end
      end
    end
  end

  // No read of the links hits a merge's link write that is still pending, and the registers that
  // hold the second slot of a list agree with its link
  logic early_read;
  logic links_clash;
  logic second_stale;
  string link_problem;
  logic [SLOT_W-1:0] link;

  always_comb begin
    early_read   = 1'b0;
    links_clash  = 1'b0;
    second_stale = 1'b0;
    link_problem = "";
    link         = '0;
    for (int writer = 0; writer < NUM_BANKS; writer++) begin
      if (link_valid[writer]) begin
        if (fault_active && fault_slot == link_at[writer]) begin
          early_read   = 1'b1;
          link_problem = $sformatf("fault walk at slot %0d before its link", fault_slot);
        end
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (replay_pop[bank] && replay_first[bank] != replay_last[bank] &&
              replay_second[bank] == link_at[writer]) begin
            early_read = 1'b1;
            link_problem = $sformatf("bank %0d replay read slot %0d before its link", bank,
                                     replay_second[bank]);
          end
          if (replay_link[bank] && replay_last[bank] == link_at[writer]) links_clash = 1'b1;
        end
      end
    end
    if (link_valid == '1 && link_at[0] == link_at[1]) links_clash = 1'b1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (replay_nonempty[bank] && replay_first[bank] != replay_last[bank] &&
          replay_second[bank] != next_slot[replay_first[bank]]) begin
        second_stale = 1'b1;
      end
    end
    for (int mshr = 0; mshr < NUM_MSHR; mshr++) begin
      link = next_slot[head[mshr]];
      if (busy[mshr]) begin
        for (int writer = 0; writer < NUM_BANKS; writer++) begin
          if (link_valid[writer] && link_at[writer] == head[mshr]) link = link_to[writer];
        end
        if (head_linked[mshr] != (head[mshr] != tail[mshr]) ||
            (head_linked[mshr] && second[mshr] != link)) begin
          second_stale = 1'b1;
        end
      end
    end
  end

  a_link_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !early_read)
  else $error("%s", link_problem);

  a_link_writes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !links_clash)
  else $error("two link writes to one slot in a cycle");

  a_replay_second_linked :
  assert property (@(posedge clk) disable iff (!rst_n) !second_stale)
  else $error("the register of a list's second slot differs from its link");

  a_slot_in_place :
  assert property (@(posedge clk) disable iff (!rst_n) !misplaced)
  else $error("%s", problem);

  a_slot_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 !lost)
  else $error("a slot waits on a list that is empty");

  a_mshr_has_waiter :
  assert property (@(posedge clk) disable iff (!rst_n) !empty_mshr)
  else $error("an MSHR completed without a waiter");

  a_one_mshr_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !double_mshr)
  else $error("second MSHR for a line that is open for the same context");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant[0] |-> !busy[alloc_id[0]])
  else $error("bank 0 allocated a busy MSHR");

  a_alloc_free1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant[1] |-> !busy[alloc_id[1]] && !(grant[0] && alloc_id[0] == alloc_id[1]))
  else $error("bank 1 allocated a busy or shared MSHR");

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> busy[done_mshr] && !failed[done_mshr])
  else $error("read completed for a free or failed MSHR");

  a_install_busy :
  assert property (@(posedge clk) disable iff (!rst_n) install_done[0] |-> busy[search_op[0].mshr])
  else $error("bank 0 installed a free MSHR");

  a_install_busy1 :
  assert property (@(posedge clk) disable iff (!rst_n) install_done[1] |-> busy[search_op[1].mshr])
  else $error("bank 1 installed a free MSHR");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {busy, failed, merge, grant, hold_push, replay_nonempty, fault_nonempty, reserve_active}
  ))
  else $error("unknown MSHR control");

endmodule

bind bhr_ncache_mshr bhr_ncache_mshr_chk u_mshr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .search_op      (search_op),
    .search_hit     (search_hit),
    .merge          (merge),
    .grant          (grant),
    .hold_push      (hold_push),
    .install_done   (install_done),
    .match_id       (match_id),
    .alloc_id       (alloc_id),
    .replay_pop     (replay_pop),
    .replay_nonempty(replay_nonempty),
    .replay_first   (replay_first),
    .replay_second  (replay_second),
    .replay_last    (replay_last),
    .replay_link    (replay_link),
    .link_valid     (link_valid),
    .link_at        (link_at),
    .link_to        (link_to),
    .head           (head),
    .tail           (tail),
    .second         (second),
    .head_linked    (head_linked),
    .next_slot      (next_slot),
    .done_valid     (done_valid),
    .done_mshr      (done_mshr),
    .done_failed    (done_failed),
    .fault_nonempty (fault_nonempty),
    .fault_active   (fault_active),
    .fault_slot     (fault_slot),
    .busy           (busy),
    .failed         (failed),
    .mshr_line      (mshr_line),
    .mshr_blocked   (mshr_blocked),
    .reserve_active (reserve_active)
);
`endif
