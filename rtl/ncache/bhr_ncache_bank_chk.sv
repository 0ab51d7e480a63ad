// Node cache bank checker
`ifndef SYNTHESIS
module bhr_ncache_bank_chk
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                                                            issue_valid,
    input logic                                                            compare_valid,
    input line_ptr_t                                                       compare_line,
    input logic                                                            compare_install,
    input logic      [            NUM_WAYS-1:0]                            hit_ways,
    input logic      [            NUM_WAYS-1:0]                            present_ways,
    input logic      [               WAY_W-1:0]                            target_way,
    input logic                                                            tag_we,
    input logic      [               SET_W-1:0]                            tag_waddr,
    input logic      [NUM_WAYS*CACHE_TAG_W-1:0]                            tag_wdata,
    input logic      [NUM_WAYS*CACHE_TAG_W-1:0]                            compare_tags,
    input logic      [            NUM_SETS-1:0][NUM_WAYS-1:0][NUM_CTX-1:0] valid,
    input logic                                                            data_valid,
    input op_kind_e                                                        data_kind,
    input line_ptr_t                                                       data_line,
    input logic                                                            search_hit,
    input logic                                                            data_we,
    input logic      [         DATA_ADDR_W-1:0]                            data_addr,
    input logic                                                            hold_push,
    input logic                                                            hold_valid,
    input logic                                                            hold_pop
);

  // Shadow of the tags and of the line each data entry holds
  cache_tag_t [         NUM_WAYS-1:0] shadow_tags        [         NUM_SETS];
  line_ptr_t                          shadow_line        [NUM_SETS*NUM_WAYS];
  logic       [NUM_SETS*NUM_WAYS-1:0] shadow_written;
  logic       [         NUM_SETS-1:0] shadow_set_written;
  logic                               written_install;
  logic       [            SET_W-1:0] written_set;
  logic                               checked_install;
  logic       [            SET_W-1:0] checked_set;
  logic                               duplicate;
  logic                               stale_read;

  initial begin
    shadow_written = '0;
    shadow_set_written = '0;
  end

  always @(posedge clk) begin
    if (tag_we) begin
      shadow_tags[tag_waddr] <= tag_wdata;
      shadow_set_written[tag_waddr] <= 1'b1;
    end
    if (data_we) begin
      shadow_line[data_addr] <= data_line;
      shadow_written[data_addr] <= 1'b1;
    end
  end

  // After each install, look for a line present in two ways of its set. The valid bits are written a
  // cycle after the tags, so the check waits two cycles.
  always @(posedge clk) begin
    written_install <= rst_n && tag_we;
    written_set     <= set_of(compare_line);
    checked_install <= rst_n && written_install;
    checked_set     <= written_set;
  end

  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < NUM_WAYS; first++) begin
      for (int second = first + 1; second < NUM_WAYS; second++) begin
        if (valid[checked_set][first] != '0 && valid[checked_set][second] != '0 &&
            shadow_tags[checked_set][first] == shadow_tags[checked_set][second]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // A hit reads the data of the line whose tag it matched
  assign stale_read = search_hit && (!shadow_written[data_addr] ||
      shadow_line[data_addr] != data_line);

  a_line_in_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) checked_install |-> !duplicate)
  else $error("a line is valid in two ways of set %0d", checked_set);

  a_hit_reads_its_line :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_read)
  else $error("hit on line %h read the data of another line", data_line);

  a_one_hit_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare_valid && !compare_install |-> $onehot0(
      hit_ways
  ))
  else $error("lookup hit in more than one way");

  a_one_present_way :
  assert property (@(posedge clk) disable iff (!rst_n) compare_install |-> $onehot0(present_ways))
  else $error("installed line present in more than one way");

  // The compare stage sees every tag written before it, through the array or the forward. A set that
  // was never written holds whatever the array started with, under valid bits that are all clear.
  a_compare_current_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare_valid && shadow_set_written[set_of(compare_line)] |->
      compare_tags === shadow_tags[set_of(compare_line)])
  else $error("compare of set %0d used stale tags", set_of(compare_line));

  a_install_target_known :
  assert property (@(posedge clk) disable iff (!rst_n) compare_install |-> !$isunknown(target_way))
  else $error("install way unknown");

  // Count the held misses, which the hold queue takes without a ready
  int held;

  always @(posedge clk) begin
    if (!rst_n) held <= 0;
    else held <= held + int'(hold_push) - int'(hold_pop);
  end

  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) held <= HOLD_DEPTH)
  else $error("hold queue overflow, %0d held misses", held);

  a_hold_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) hold_pop |-> hold_valid)
  else $error("held miss issued from an empty queue");

  a_hold_push_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_push |-> data_valid && data_kind != OP_INSTALL && !search_hit)
  else $error("hold of an operation that did not miss");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {issue_valid, compare_valid, data_valid, search_hit, hold_valid}
  ))
  else $error("unknown pipeline control");

endmodule

bind bhr_ncache_bank bhr_ncache_bank_chk u_bank_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .issue_valid    (issue.valid),
    .compare_valid  (compare_op.valid),
    .compare_line   (compare_op.request.line),
    .compare_install(compare_install),
    .hit_ways       (hit_ways),
    .present_ways   (present_ways),
    .target_way     (target_way),
    .tag_we         (tag_we),
    .tag_waddr      (tag_waddr),
    .tag_wdata      (tag_wdata),
    .compare_tags   (tags),
    .valid          (valid),
    .data_valid     (data_op.valid),
    .data_kind      (data_op.kind),
    .data_line      (data_op.request.line),
    .search_hit     (search_hit),
    .data_we        (data_we),
    .data_addr      (data_addr),
    .hold_push      (hold_push),
    .hold_valid     (hold_valid),
    .hold_pop       (hold_pop)
);
`endif
