// Memory port checker
`ifndef SYNTHESIS
module bhr_mem_chk
  import bhr_pkg::*;
#(
    parameter build_e BUILD = BUILD_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic enable_q,

    // AXI4 master
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [    ADDR_W-1:0] m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [    ADDR_W-1:0] m_axi_araddr,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,

    // Requester side
    input logic                      fill_ar_valid,
    input logic                      fill_ar_ready,
    input axi_id_t                   fill_ar_id,
    input addr_t                     fill_ar_addr,
    input logic      [AXI_LEN_W-1:0] fill_ar_len,
    input logic                      refill_ar_valid,
    input logic                      refill_ar_ready,
    input axi_id_t                   refill_ar_id,
    input addr_t                     refill_ar_addr,
    input logic      [AXI_LEN_W-1:0] refill_ar_len,
    input logic                      spill_aw_valid,
    input logic                      spill_aw_ready,
    input axi_id_t                   spill_aw_id,
    input addr_t                     spill_aw_addr,
    input logic      [AXI_LEN_W-1:0] spill_aw_len,
    input logic                      spill_w_valid,
    input logic                      spill_w_ready,
    input axi_data_t                 spill_w_data,
    input logic                      spill_w_last,
    input logic                      spill_w_fire_last,
    input logic                      perf_node_fetch
);

  localparam int MAX_BEATS = 256;
  localparam int BOUNDARY_BYTES = 4096;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_W = 13;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam int NUM_IDS = 1 << AXI_ID_W;

  // Allowed write burst lengths: 2-beat spills and 1 + 3n beat ring entries
  function automatic logic write_len_ok(axi_id_t id, logic [AXI_LEN_W-1:0] len);
    if (id < axi_id_t'(AXI_WID_SPILL_BASE + NUM_SPILL_IDS)) begin
      return (BUILD == BUILD_FULL) && (len == AXI_LEN_W'(1));
    end
    if (id < axi_id_t'(AXI_WID_PACKET_BASE + NUM_CTX)) begin
      for (int rays = 1; rays <= PACKET_MAX; rays++) begin
        if (len == AXI_LEN_W'(rays * RAY_BEATS)) begin
          return BUILD == BUILD_SORT;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic logic read_len_ok(axi_id_t id, logic [AXI_LEN_W-1:0] len);
    if (BUILD != BUILD_FULL) begin
      return 1'b0;
    end
    if (id < axi_id_t'(AXI_RID_FILL_BASE + NUM_MSHR)) begin
      return len == AXI_LEN_W'(BEATS_PER_LINE - 1);
    end
    if (id < axi_id_t'(AXI_RID_REFILL_BASE + NUM_REFILL_IDS)) begin
      return len == AXI_LEN_W'(1);
    end
    return 1'b0;
  endfunction

  // Bytes from the start address to the end of the burst, within one 4 KB page
  function automatic logic within_page(logic [11:0] offset, logic [AXI_LEN_W-1:0] len);
    logic [PAGE_W-1:0] burst_end;
    burst_end = PAGE_W'(offset) + PAGE_W'((int'(len) + 1) * BEAT_BYTES);
    return burst_end <= PAGE_W'(BOUNDARY_BYTES);
  endfunction

  // Stable payload while a valid waits
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else $error("AW changed while waiting");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("W changed while waiting");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else $error("AR changed while waiting");

  // Requesters hold their requests too
  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_ar_valid && !fill_ar_ready |=> fill_ar_valid &&
      $stable(
      {fill_ar_id, fill_ar_addr, fill_ar_len}
  ))
  else $error("fill request changed while waiting");

  a_refill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      refill_ar_valid && !refill_ar_ready |=> refill_ar_valid &&
      $stable(
      {refill_ar_id, refill_ar_addr, refill_ar_len}
  ))
  else $error("refill request changed while waiting");

  a_spill_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_aw_valid && !spill_aw_ready |=> spill_aw_valid &&
      $stable(
      {spill_aw_id, spill_aw_addr, spill_aw_len}
  ))
  else $error("spill address changed while waiting");

  a_spill_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_w_valid && !spill_w_ready |=> spill_w_valid &&
      $stable(
      {spill_w_data, spill_w_last}
  ))
  else $error("spill data changed while waiting");

  // Fixed burst attributes
  a_aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == AXI_SIZE_16B && m_axi_awburst == AXI_BURST_INCR &&
      m_axi_awcache == CACHE_MODIFIABLE && m_axi_awprot == 3'b000)
  else
    $error(
        "AW attributes size %0d burst %0d cache %0d prot %0d",
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot
    );

  a_ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == AXI_SIZE_16B && m_axi_arburst == AXI_BURST_INCR &&
      m_axi_arcache == CACHE_MODIFIABLE && m_axi_arprot == 3'b000)
  else
    $error(
        "AR attributes size %0d burst %0d cache %0d prot %0d",
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
    );

  // IDs and burst lengths
  a_aw_id_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> write_len_ok(
      m_axi_awid, m_axi_awlen
  ))
  else $error("write ID %0d with length %0d", m_axi_awid, m_axi_awlen);

  a_ar_id_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> read_len_ok(
      m_axi_arid, m_axi_arlen
  ))
  else $error("read ID %0d with length %0d", m_axi_arid, m_axi_arlen);

  a_fill_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_ar_valid |-> fill_ar_id < axi_id_t'(AXI_RID_FILL_BASE + NUM_MSHR) &&
      fill_ar_addr[LINE_OFFSET_W-1:0] == '0)
  else $error("fill request ID %0d address %h", fill_ar_id, fill_ar_addr);

  a_refill_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      refill_ar_valid |-> refill_ar_id >= axi_id_t'(AXI_RID_REFILL_BASE) &&
      refill_ar_id < axi_id_t'(AXI_RID_REFILL_BASE + NUM_REFILL_IDS))
  else $error("refill request ID %0d", refill_ar_id);

  a_spill_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_aw_valid |-> spill_aw_id < axi_id_t'(AXI_WID_SPILL_BASE + NUM_SPILL_IDS))
  else $error("spill request ID %0d", spill_aw_id);

  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> m_axi_rid < axi_id_t'(AXI_RID_REFILL_BASE + NUM_REFILL_IDS))
  else $error("read data with ID %0d", m_axi_rid);

  a_bid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> m_axi_bid < axi_id_t'(AXI_WID_PACKET_BASE + NUM_CTX))
  else $error("write response with ID %0d", m_axi_bid);

  // No burst crosses a 4 KB boundary; beats are 16-byte aligned
  logic aw_in_page;
  logic ar_in_page;

  assign aw_in_page = within_page(m_axi_awaddr[11:0], m_axi_awlen) && m_axi_awaddr[3:0] == '0;
  assign ar_in_page = within_page(m_axi_araddr[11:0], m_axi_arlen) && m_axi_araddr[3:0] == '0;

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> aw_in_page)
  else $error("write burst at %h length %0d crosses 4 KB", m_axi_awaddr, m_axi_awlen);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> ar_in_page)
  else $error("read burst at %h length %0d crosses 4 KB", m_axi_araddr, m_axi_arlen);

  // Closed port until initialization ends, always ready afterwards
  a_closed_before_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enable_q |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_rready &&
      !m_axi_bready)
  else $error("port active before initialization ended");

  a_responses_taken :
  assert property (@(posedge clk) disable iff (!rst_n) enable_q |-> m_axi_rready && m_axi_bready)
  else $error("response channel not ready");

  // The spill's own last flag agrees with the counted end of its burst
  a_spill_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_w_valid && spill_w_ready |-> spill_w_last == spill_w_fire_last)
  else $error("spill last flag %0b at counted last %0b", spill_w_last, spill_w_fire_last);

  // One fetch event per node-line read
  a_node_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 perf_node_fetch == $past(
      m_axi_arvalid && m_axi_arready && m_axi_arid < axi_id_t'(NUM_MSHR)
  ))
  else $error("node fetch event does not match the read");

  // Match write bursts to addresses in order, and read beats to their IDs' bursts
  int unsigned aw_lens[$];
  int unsigned w_lens[$];
  int unsigned w_beats;
  int unsigned read_lens[NUM_IDS][$];
  int unsigned read_beats[NUM_IDS];
  int unsigned write_open[NUM_IDS];
  logic wlast_wrong;
  logic rlast_wrong;
  logic read_unexpected;
  logic write_unexpected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_beats <= 0;
      wlast_wrong <= 1'b0;
      rlast_wrong <= 1'b0;
      read_unexpected <= 1'b0;
      write_unexpected <= 1'b0;
      for (int id = 0; id < NUM_IDS; id++) begin
        read_lens[id].delete();
        read_beats[id] <= 0;
        write_open[id] <= 0;
      end
    end else begin
      wlast_wrong <= 1'b0;
      rlast_wrong <= 1'b0;
      read_unexpected <= 1'b0;
      write_unexpected <= 1'b0;

      if (m_axi_awvalid && m_axi_awready) begin
        aw_lens.push_back(int'(m_axi_awlen) + 1);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_lens.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
          if (w_beats + 1 >= MAX_BEATS) begin
            wlast_wrong <= 1'b1;
          end
        end
      end
      if (aw_lens.size() > 0 && w_lens.size() > 0) begin
        if (aw_lens[0] != w_lens[0]) begin
          wlast_wrong <= 1'b1;
        end
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end

      if (m_axi_arvalid && m_axi_arready) begin
        read_lens[m_axi_arid].push_back(int'(m_axi_arlen) + 1);
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (read_lens[m_axi_rid].size() == 0) begin
          read_unexpected <= 1'b1;
        end else if (m_axi_rlast) begin
          if (read_beats[m_axi_rid] + 1 != read_lens[m_axi_rid][0]) begin
            rlast_wrong <= 1'b1;
          end
          void'(read_lens[m_axi_rid].pop_front());
          read_beats[m_axi_rid] <= 0;
        end else begin
          read_beats[m_axi_rid] <= read_beats[m_axi_rid] + 1;
        end
      end

      if (m_axi_awvalid && m_axi_awready && !(m_axi_bvalid && m_axi_bready &&
                                               m_axi_bid == m_axi_awid)) begin
        write_open[m_axi_awid] <= write_open[m_axi_awid] + 1;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (write_open[m_axi_bid] == 0 && !(m_axi_awvalid && m_axi_awready &&
                                            m_axi_awid == m_axi_bid)) begin
          write_unexpected <= 1'b1;
        end else if (!(m_axi_awvalid && m_axi_awready && m_axi_awid == m_axi_bid)) begin
          write_open[m_axi_bid] <= write_open[m_axi_bid] - 1;
        end
      end
    end
  end

  a_wlast_position :
  assert property (@(posedge clk) disable iff (!rst_n) !wlast_wrong)
  else $error("write burst length does not match its address");

  a_rlast_position :
  assert property (@(posedge clk) disable iff (!rst_n) !rlast_wrong)
  else $error("read burst length does not match its address");

  a_read_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !read_unexpected)
  else $error("read data for an ID with no read outstanding");

  a_write_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !write_unexpected)
  else $error("write response for an ID with no write outstanding");

endmodule

bind bhr_mem bhr_mem_chk #(
    .BUILD(BUILD)
) u_mem_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .enable_q         (enable_q),
    .m_axi_awid       (m_axi_awid),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awsize     (m_axi_awsize),
    .m_axi_awburst    (m_axi_awburst),
    .m_axi_awcache    (m_axi_awcache),
    .m_axi_awprot     (m_axi_awprot),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_bid        (m_axi_bid),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .m_axi_arid       (m_axi_arid),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_arsize     (m_axi_arsize),
    .m_axi_arburst    (m_axi_arburst),
    .m_axi_arcache    (m_axi_arcache),
    .m_axi_arprot     (m_axi_arprot),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rid        (m_axi_rid),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .fill_ar_valid    (fill_rd.ar_valid),
    .fill_ar_ready    (fill_rd.ar_ready),
    .fill_ar_id       (fill_rd.ar_id),
    .fill_ar_addr     (fill_rd.ar_addr),
    .fill_ar_len      (fill_rd.ar_len),
    .refill_ar_valid  (refill_rd.ar_valid),
    .refill_ar_ready  (refill_rd.ar_ready),
    .refill_ar_id     (refill_rd.ar_id),
    .refill_ar_addr   (refill_rd.ar_addr),
    .refill_ar_len    (refill_rd.ar_len),
    .spill_aw_valid   (spill_wr.aw_valid),
    .spill_aw_ready   (spill_wr.aw_ready),
    .spill_aw_id      (spill_wr.aw_id),
    .spill_aw_addr    (spill_wr.aw_addr),
    .spill_aw_len     (spill_wr.aw_len),
    .spill_w_valid    (spill_wr.w_valid),
    .spill_w_ready    (spill_wr.w_ready),
    .spill_w_data     (spill_wr.w_data),
    .spill_w_last     (spill_wr.w_last),
    .spill_w_fire_last(w_in.last),
    .perf_node_fetch  (evt.perf_node_fetch)
);
`endif
