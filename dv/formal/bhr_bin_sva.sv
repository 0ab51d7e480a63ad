// Bin manager proof properties in simulation
`ifndef SYNTHESIS
module bhr_bin_sva
  import bhr_pkg::*;
  import bhr_bin_pkg::*;
#(
    parameter  int DEPTH   = 8,
    localparam int INDEX_W = $clog2(DEPTH)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     store_ready,
    input logic                     alloc_ready,
    input logic       [INDEX_W-1:0] alloc_entry,
    input logic                     write_valid,
    input logic                     read_valid,
    input logic       [INDEX_W-1:0] read_entry,
    input logic       [  INDEX_W:0] used,
    input logic                     in_valid,
    input logic                     in_ready,
    input keyed_ray_t               in_data,
    input logic                     pkt_valid,
    input logic                     pkt_ready,
    input pkt_ray_t                 pkt_data,
    input logic                     aborted_valid,
    input logic                     aborted_ready,
    input hit_t                     aborted_data
);

  typedef logic [CTX_W+BIN_W:0] list_key_t;

  logic      [DEPTH-1:0] held;
  int                    held_count;
  list_key_t             packet_list;
  logic                  in_packet;
  logic                  packet_beat;
  logic                  aborted_beat;
  list_key_t             pkt_key;

  // The order checks run at the clock edge, before the lists move, and are asserted a cycle later
  logic                  pkt_out_of_order;
  logic                  aborted_out_of_order;
  logic      [TAG_W-1:0] late_tag;
  logic      [CTX_W-1:0] late_ctx;

  // Tags of the rays of each list in arrival order, and the list of each ray in flight
  logic      [TAG_W-1:0] arrivals             [list_key_t]                    [$];
  list_key_t             list_of              [logic       [CTX_W+TAG_W-1:0]];

  assign packet_beat  = pkt_valid && pkt_ready;
  assign aborted_beat = aborted_valid && aborted_ready;
  assign pkt_key      = {pkt_data.ray.ctx, pkt_data.epoch, pkt_data.bin};
  assign held_count   = $countones(held);

  function automatic bit is_next(list_key_t key, logic [TAG_W-1:0] tag);
    return arrivals.exists(key) && arrivals[key].size() != 0 && arrivals[key][0] == tag;
  endfunction

  function automatic bit aborted_is_next();
    logic [CTX_W+TAG_W-1:0] ray;
    ray = {aborted_data.ctx, aborted_data.tag};
    return list_of.exists(ray) && is_next(list_of[ray], aborted_data.tag);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held                 <= '0;
      in_packet            <= 1'b0;
      pkt_out_of_order     <= 1'b0;
      aborted_out_of_order <= 1'b0;
      arrivals.delete();
      list_of.delete();
    end else begin
      if (read_valid) held[read_entry] <= 1'b0;
      if (write_valid) held[alloc_entry] <= 1'b1;
      if (in_valid && in_ready) begin
        arrivals[{in_data.ray.ctx, in_data.epoch, in_data.bin}].push_back(in_data.ray.tag);
        list_of[{in_data.ray.ctx, in_data.ray.tag}] = {in_data.ray.ctx, in_data.epoch, in_data.bin};
      end
      pkt_out_of_order     <= packet_beat && !is_next(pkt_key, pkt_data.ray.tag);
      aborted_out_of_order <= aborted_beat && !aborted_is_next();
      if (packet_beat) begin
        late_tag <= pkt_data.ray.tag;
        late_ctx <= pkt_data.ray.ctx;
      end else if (aborted_beat) begin
        late_tag <= aborted_data.tag;
        late_ctx <= aborted_data.ctx;
      end
      if (packet_beat) begin
        in_packet <= !pkt_data.eop;
        if (pkt_data.sop) packet_list <= pkt_key;
        if (is_next(pkt_key, pkt_data.ray.tag)) void'(arrivals[pkt_key].pop_front());
        list_of.delete({pkt_data.ray.ctx, pkt_data.ray.tag});
      end
      if (aborted_beat && aborted_is_next()) begin
        void'(arrivals[list_of[{aborted_data.ctx, aborted_data.tag}]].pop_front());
        list_of.delete({aborted_data.ctx, aborted_data.tag});
      end
    end
  end

  // An entry is written only when free and read only while it holds a ray
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> store_ready && alloc_ready && !held[alloc_entry])
  else $error("store entry %0d written while it holds a ray", alloc_entry);

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> held[read_entry])
  else $error("store entry %0d read while it holds no ray", read_entry);

  a_write_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && read_valid |-> alloc_entry != read_entry)
  else $error("store entry %0d written and read in one cycle", alloc_entry);

  // The free lists and the store count every entry that holds no ray
  a_used :
  assert property (@(posedge clk) disable iff (!rst_n) store_ready |-> used == held_count)
  else $error("store reports %0d entries used, %0d hold rays", used, held_count);

  // Every ray leaves once, in arrival order within its list
  a_packet_order :
  assert property (@(posedge clk) disable iff (!rst_n) !pkt_out_of_order)
  else $error("ray %0d of context %0d left its bin out of arrival order", late_tag, late_ctx);

  a_aborted_order :
  assert property (@(posedge clk) disable iff (!rst_n) !aborted_out_of_order)
  else $error("aborted ray %0d of context %0d out of its arrival order", late_tag, late_ctx);

  // A packet starts with sop, ends with eop, and keeps one context, epoch and bin
  a_packet_frame :
  assert property (@(posedge clk) disable iff (!rst_n) packet_beat |-> pkt_data.sop == !in_packet)
  else $error("packet beat with sop %0b inside a packet %0b", pkt_data.sop, in_packet);

  a_packet_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_beat && !pkt_data.sop |-> pkt_key == packet_list)
  else $error("packet mixes lists %h and %h", packet_list, pkt_key);

  // Reach a packet of more than one ray
  c_long_packet :
  cover property (@(posedge clk) disable iff (!rst_n) packet_beat && pkt_data.eop && !pkt_data.sop);

endmodule

bind bhr_bin bhr_bin_sva #(
    .DEPTH(DEPTH)
) u_bin_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .store_ready  (store_ready),
    .alloc_ready  (alloc_ready),
    .alloc_entry  (alloc_entry),
    .write_valid  (write_valid),
    .read_valid   (read_valid),
    .read_entry   (read_entry),
    .used         (used),
    .in_valid     (ray_in.valid),
    .in_ready     (ray_in.ready),
    .in_data      (ray_in.data),
    .pkt_valid    (pkt.valid),
    .pkt_ready    (pkt.ready),
    .pkt_data     (pkt.data),
    .aborted_valid(aborted.valid),
    .aborted_ready(aborted.ready),
    .aborted_data (aborted.data)
);
`endif
