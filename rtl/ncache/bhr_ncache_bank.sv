// Node cache bank pipeline
module bhr_ncache_bank
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Issue into the tag read stage
    input op_t issue,

    // Context state
    input ctx_mask_t commit,
    input ctx_mask_t mshr_blocked[NUM_MSHR],

    // Fill buffer read for the install in the compare stage
    output logic     fill_read,
    output mshr_id_t fill_mshr,
    input  line_t    fill_line,

    // Search stage, seen by the MSHRs
    output op_t  search_op,
    output logic search_hit,

    // Misses waiting for a free MSHR
    input  logic     hold_push,
    output logic     hold_valid,
    output request_t hold_head,
    input  logic     hold_pop,

    // Hit data
    output logic     out_valid,
    output request_t out_request,
    output line_t    out_line
);

  localparam int TAGS_W = NUM_WAYS * CACHE_TAG_W;

  // Stage registers
  op_t                                                     compare_op;
  op_t                                                     data_op;
  logic                                                    data_hit;
  logic       [      WAY_W-1:0]                            data_way;
  set_tags_t                                               data_tags;

  // Per-set state in flops
  logic       [   NUM_SETS-1:0][NUM_WAYS-1:0][NUM_CTX-1:0] valid;
  plru_t      [   NUM_SETS-1:0]                            plru;

  // Valid bits of an install, written a cycle after the compare
  logic                                                    install_q;
  logic       [      SET_W-1:0]                            install_set_q;
  logic       [      WAY_W-1:0]                            install_way_q;
  ctx_mask_t                                               install_valid_q;
  logic       [   NUM_WAYS-1:0][ NUM_CTX-1:0]              set_valid;

  // Tag array
  logic                                                    tag_re;
  logic                                                    tag_we;
  logic       [      SET_W-1:0]                            tag_waddr;
  set_tags_t                                               tag_wdata;
  set_tags_t                                               tag_rdata;
  logic                                                    tag_forward;
  cache_tag_t [   NUM_WAYS-1:0]                            tags;

  // Compare stage
  logic                                                    compare_install;
  logic       [      SET_W-1:0]                            compare_set;
  cache_tag_t                                              compare_tag;
  logic       [   NUM_WAYS-1:0]                            tag_match;
  logic       [   NUM_WAYS-1:0]                            hit_ways;
  logic       [   NUM_WAYS-1:0]                            present_ways;
  logic       [      WAY_W-1:0]                            hit_way;
  logic       [      WAY_W-1:0]                            present_way;
  logic       [      WAY_W-1:0]                            target_way;
  logic                                                    present;
  logic                                                    empty;
  logic       [      WAY_W-1:0]                            empty_way;
  ctx_mask_t                                               blocked_now;
  ctx_mask_t                                               new_valid;
  logic                                                    install_write;
  logic                                                    data_install;

  // Data array
  logic                                                    data_en;
  logic                                                    data_we;
  logic       [DATA_ADDR_W-1:0]                            data_addr;
  line_t                                                   data_rdata;

  assign compare_install = compare_op.valid && (compare_op.kind == OP_INSTALL);

  // Read the tags at issue and write them from the compare stage of an install. The enables are
  // held low in reset, where the stage registers start unknown.
  assign tag_re = rst_n && issue.valid;
  assign tag_we = rst_n && install_write;
  assign tag_waddr = compare_set;

  bhr_ram_1r1w #(
      .WIDTH(TAGS_W),
      .DEPTH(NUM_SETS)
  ) u_tags (
      .clk  (clk),
      .re   (tag_re),
      .raddr(set_of(issue.request.line)),
      .rdata(tag_rdata),
      .we   (tag_we),
      .waddr(tag_waddr),
      .wdata(tag_wdata)
  );

  // Forward the tags that an install one stage ahead wrote in the cycle of this tag read, which
  // the array does not return yet
  assign tag_forward = data_op.valid && (data_op.kind == OP_INSTALL) && data_install && (set_of(
      data_op.request.line
  ) == compare_set);
  assign tags = tag_forward ? data_tags : tag_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_op.valid <= 1'b0;
    end else begin
      compare_op.valid <= issue.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue.valid) begin
      compare_op.kind    <= issue.kind;
      compare_op.mshr    <= issue.mshr;
      compare_op.request <= issue.request;
    end
  end

  // Compare the tags and the valid bit of the lookup's context
  assign compare_set = set_of(compare_op.request.line);
  assign compare_tag = tag_of(compare_op.request.line);

  // Forward the valid bits of an install in the previous cycle, which the flops do not hold yet
  always_comb begin
    set_valid = valid[compare_set];
    if (install_q && (install_set_q == compare_set)) begin
      set_valid[install_way_q] = install_valid_q;
    end
  end

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      tag_match[way] = (tags[way] == compare_tag);
      hit_ways[way] = tag_match[way] && set_valid[way][compare_op.request.ctx];
      present_ways[way] = tag_match[way] && (set_valid[way] != '0);
    end
  end

  always_comb begin
    hit_way = '0;
    present_way = '0;
    empty = 1'b0;
    empty_way = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (hit_ways[way]) hit_way = WAY_W'(way);
      if (present_ways[way]) present_way = WAY_W'(way);
    end
    for (int way = NUM_WAYS - 1; way >= 0; way--) begin
      if (set_valid[way] == '0) begin
        empty = 1'b1;
        empty_way = WAY_W'(way);
      end
    end
  end

  // Install into the way that holds the line for any context, else into an empty way, else into the
  // pseudo-LRU way. Empty ways go first because the tree can point at a full way while another is
  // empty. The line becomes valid for every context that has not committed since the read was
  // opened, because it was read after that context's latest commit. With every context committed
  // it is dropped.
  assign present       = (present_ways != '0);
  assign target_way    = present ? present_way : empty ? empty_way : plru_victim(plru[compare_set]);
  assign blocked_now   = mshr_blocked[compare_op.mshr] | commit;
  assign new_valid     = ~blocked_now;
  assign install_write = compare_install && (new_valid != '0);

  always_comb begin
    cache_tag_t [NUM_WAYS-1:0] new_tags;
    new_tags = tags;
    new_tags[target_way] = compare_tag;
    tag_wdata = new_tags;
  end

  assign fill_read = compare_install;
  assign fill_mshr = compare_op.mshr;

  // Register the installed line's bits. The tag compare, the way select and a write decoded over
  // every set do not fit one cycle, so the write waits a cycle and the compare stage forwards it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_q <= 1'b0;
    end else begin
      install_q <= install_write;
    end
  end

  always_ff @(posedge clk) begin
    install_set_q   <= compare_set;
    install_way_q   <= target_way;
    install_valid_q <= new_valid;
  end

  // Clear committed contexts and set the installed line's bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      for (int set = 0; set < NUM_SETS; set++) begin
        for (int way = 0; way < NUM_WAYS; way++) begin
          valid[set][way] <= valid[set][way] & ~commit;
        end
      end
      if (install_q) begin
        valid[install_set_q][install_way_q] <= install_valid_q & ~commit;
      end
    end
  end

  // Mark the way of a hit or an install as most recently used, a cycle later. The set and way are
  // registered first, because the tag compare, the way select and a write decoded over every set do
  // not fit one cycle. The touch reads the tree as it is when applied, so touches of one set in
  // consecutive cycles all take effect, and only a victim chosen in the next cycle can miss one.
  logic             touch_valid;
  logic [SET_W-1:0] touch_set;
  logic [WAY_W-1:0] touch_way;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touch_valid <= 1'b0;
    end else begin
      touch_valid <= install_write || (compare_op.valid && !compare_install && (hit_ways != '0));
    end
  end

  always_ff @(posedge clk) begin
    touch_set <= compare_set;
    touch_way <= install_write ? target_way : hit_way;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plru <= '0;
    end else if (touch_valid) begin
      plru[touch_set] <= plru_touch(plru[touch_set], touch_way);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_op.valid <= 1'b0;
    end else begin
      data_op.valid <= compare_op.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_op.valid) begin
      data_op.kind    <= compare_op.kind;
      data_op.mshr    <= compare_op.mshr;
      data_op.request <= compare_op.request;
      data_hit        <= !compare_install && (hit_ways != '0);
      data_way        <= compare_install ? target_way : hit_way;
      data_tags       <= tag_wdata;
      data_install    <= install_write;
    end
  end

  // Search stage: a hit reads its way, an install writes the fill
  assign search_op  = data_op;
  assign search_hit = data_op.valid && data_hit;
  assign data_we    = rst_n && data_op.valid && (data_op.kind == OP_INSTALL) && data_install;
  assign data_en    = rst_n && (search_hit || data_we);
  assign data_addr  = {set_of(data_op.request.line), data_way};

  bhr_ram_1p #(
      .WIDTH(LINE_W),
      .DEPTH(NUM_SETS * NUM_WAYS)
  ) u_data (
      .clk  (clk),
      .en   (data_en),
      .we   (data_we),
      .addr (data_addr),
      .wdata(fill_line),
      .rdata(data_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= search_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (search_hit) begin
      out_request <= data_op.request;
    end
  end

  assign out_line = data_rdata;

  // Misses that found no free MSHR
  bhr_fifo #(
      .T    (request_t),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hold_push),
      // Only the lookups in the pipeline when the first miss is held can join it, so it never fills
      // verilator lint_off PINCONNECTEMPTY
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  (data_op.request),
      .out_valid(hold_valid),
      .out_ready(hold_pop),
      .out_data (hold_head),
      // verilator lint_off PINCONNECTEMPTY
      .count    (),
      .free     ()
      // verilator lint_on PINCONNECTEMPTY
  );

endmodule
