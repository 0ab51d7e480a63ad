// Memory port cover points
module bhr_mem_cover
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      arvalid,
    input logic      arready,
    input logic      awvalid,
    input logic      awready,
    input logic      wvalid,
    input logic      wready,
    input logic      rvalid,
    input logic      rready,
    input axi_id_t   rid,
    input logic      rlast,
    input axi_resp_e rresp,
    input logic      bvalid,
    input logic      bready,
    input axi_resp_e bresp,
    input logic      fill_ar_valid,
    input logic      refill_ar_valid
);

  // Note a read burst left open by the last beat, to see another ID's beat arrive inside it
  logic    burst_open;
  axi_id_t burst_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open <= 1'b0;
      burst_id   <= '0;
    end else if (rvalid && rready) begin
      burst_open <= !rlast;
      burst_id   <= rid;
    end
  end

  mem_r_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && rready && rresp == AXI_SLVERR);

  mem_r_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && rready && rresp == AXI_DECERR);

  mem_b_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp == AXI_SLVERR);

  mem_b_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp == AXI_DECERR);

  mem_ar_stall :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && !arready);

  mem_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready);

  mem_w_stall :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && !wready);

  mem_r_interleave :
  cover property (@(posedge clk) disable iff (!rst_n)
      rvalid && rready && burst_open && rid != burst_id);

  mem_read_contention :
  cover property (@(posedge clk) disable iff (!rst_n) fill_ar_valid && refill_ar_valid);

endmodule

bind bhr_mem bhr_mem_cover u_mem_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .arvalid        (m_axi_arvalid),
    .arready        (m_axi_arready),
    .awvalid        (m_axi_awvalid),
    .awready        (m_axi_awready),
    .wvalid         (m_axi_wvalid),
    .wready         (m_axi_wready),
    .rvalid         (m_axi_rvalid),
    .rready         (m_axi_rready),
    .rid            (m_axi_rid),
    .rlast          (m_axi_rlast),
    .rresp          (axi_resp_e'(m_axi_rresp)),
    .bvalid         (m_axi_bvalid),
    .bready         (m_axi_bready),
    .bresp          (axi_resp_e'(m_axi_bresp)),
    .fill_ar_valid  (fill_rd.ar_valid),
    .refill_ar_valid(refill_rd.ar_valid)
);
