// Node cache cover points
module bhr_ncache_cover
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      [1:0] lookup_valid,
    input logic      [1:0] lookup_ready,
    input logic            cache_hit,
    input logic            fill_ar_valid,
    input logic            fill_ar_ready,
    input logic            fill_r_valid,
    input logic            fill_r_last,
    input axi_resp_e       fill_r_resp,
    input logic            fill_fault_valid,
    input op_t             search_op       [2],
    input logic      [1:0] search_hit
);

  // Replays that answer an instance lookup of line 0 or line 1 of a motion record
  logic [1:0] motion_replay;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      motion_replay[b] = search_op[b].valid && search_op[b].kind == OP_REPLAY && search_hit[b] &&
          search_op[b].request.kind == STEP_INST &&
          search_op[b].request.inst_line inside {INST_LINE_MOTION0, INST_LINE_MOTION1};
    end
  end

  ncache_motion_replay :
  cover property (@(posedge clk) disable iff (!rst_n) motion_replay != '0);

  // Count the fills in flight
  int fills;

  always_ff @(posedge clk) begin
    if (!rst_n) fills <= 0;
    else fills <= fills + int'(fill_ar_valid && fill_ar_ready) - int'(fill_r_valid && fill_r_last);
  end

  ncache_hit_under_miss :
  cover property (@(posedge clk) disable iff (!rst_n) cache_hit && fills != 0);

  ncache_lookup_stall :
  cover property (@(posedge clk) disable iff (!rst_n) (lookup_valid & ~lookup_ready) != '0);

  ncache_fill_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) fill_r_valid && fill_r_resp == AXI_SLVERR);

  ncache_fill_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) fill_r_valid && fill_r_resp == AXI_DECERR);

  ncache_fill_fault :
  cover property (@(posedge clk) disable iff (!rst_n) fill_fault_valid);

endmodule

bind bhr_ncache bhr_ncache_cover u_ncache_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .lookup_valid    ({lookup[1].valid, lookup[0].valid}),
    .lookup_ready    ({lookup[1].ready, lookup[0].ready}),
    .cache_hit       (evt.perf_cache_hit),
    .fill_ar_valid   (fill_rd.ar_valid),
    .fill_ar_ready   (fill_rd.ar_ready),
    .fill_r_valid    (fill_rd.r_valid),
    .fill_r_last     (fill_rd.r_last),
    .fill_r_resp     (fill_rd.r_resp),
    .fill_fault_valid(fill_fault.valid),
    .search_op       (search_op),
    .search_hit      (search_hit)
);
