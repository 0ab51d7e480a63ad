// Top-level cover points
module bhr_top_cover (
    input logic clk,
    input logic rst_n,

    input logic ray_valid,
    input logic ray_ready,
    input logic hit_valid,
    input logic hit_ready,
    input logic cand_valid,
    input logic cand_ready,
    input logic verdict_valid,
    input logic verdict_ready,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic arvalid,
    input logic awvalid
);

  // Note the first ray taken, so that the stall of initialization does not count
  logic started;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b0;
    else if (ray_valid && ray_ready) started <= 1'b1;
  end

  top_ray_stall :
  cover property (@(posedge clk) disable iff (!rst_n) started && ray_valid && !ray_ready);

  top_hit_stall :
  cover property (@(posedge clk) disable iff (!rst_n) hit_valid && !hit_ready);

  top_cand_stall :
  cover property (@(posedge clk) disable iff (!rst_n) cand_valid && !cand_ready);

  top_verdict_stall :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_valid && !verdict_ready);

  top_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);

  top_irq :
  cover property (@(posedge clk) disable iff (!rst_n) !irq ##1 irq);

  // Reset while rays or bursts are on the ports, and a ray offered in the first cycle after it
  top_reset_in_traffic :
  cover property (@(posedge clk)
      rst_n && (ray_valid || hit_valid || arvalid || awvalid) ##1 !rst_n);

  top_ray_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && ray_valid);

endmodule

bind bhr_top bhr_top_cover u_top_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .ray_valid    (ray_valid),
    .ray_ready    (ray_ready),
    .hit_valid    (hit_valid),
    .hit_ready    (hit_ready),
    .cand_valid   (cand_valid),
    .cand_ready   (cand_ready),
    .verdict_valid(verdict_valid),
    .verdict_ready(verdict_ready),
    .psel         (psel),
    .penable      (penable),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq),
    .arvalid      (m_axi_arvalid),
    .awvalid      (m_axi_awvalid)
);
