// Packet writer cover points
module bhr_mem_writer_cover
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      [  NUM_CTX-1:0][PKT_COUNT_W-1:0] head_count,
    input ring_cfg_t [  NUM_CTX-1:0]                  ring,
    input logic      [  NUM_CTX-1:0][ RING_PTR_W-1:0] ring_rptr,
    input logic      [  NUM_CTX-1:0][ RING_PTR_W-1:0] ring_iptr,
    input logic                                       aw_valid,
    input logic                                       aw_ready,
    input logic      [AXI_LEN_W-1:0]                  aw_len,
    input logic                                       fault_valid,
    input logic                                       fault_ready
);

  // A context with a packet waiting and every entry of its ring issued and unread
  logic ring_full;

  always_comb begin
    ring_full = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (head_count[c] != '0 &&
          ring_iptr[c] - ring_rptr[c] == RING_PTR_W'(1) << ring[c].log2_entries) begin
        ring_full = 1'b1;
      end
    end
  end

  mem_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_full);

  mem_packet_16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_valid && aw_ready && aw_len == AXI_LEN_W'(3 * PACKET_MAX));

  mem_packet_fault :
  cover property (@(posedge clk) disable iff (!rst_n) fault_valid && fault_ready);

endmodule

bind bhr_mem_writer bhr_mem_writer_cover u_writer_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_count (pkt.head_count),
    .ring       (cfg.ring),
    .ring_rptr  (cfg.ring_rptr),
    .ring_iptr  (ring_iptr),
    .aw_valid   (aw_valid),
    .aw_ready   (aw_ready),
    .aw_len     (aw_len),
    .fault_valid(fault_res.valid),
    .fault_ready(fault_res.ready)
);
