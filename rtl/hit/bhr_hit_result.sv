// Traversal result formatting
module bhr_hit_result
  import bhr_pkg::*;
  import bhr_hit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot admission and ray endings
    input logic       init_valid,
    input slot_init_t init_data,
    input logic       finish_valid,
    input finish_t    finish_data,

    input logic [NUM_SLOTS-1:0] has_hit,
    input logic [NUM_SLOTS-1:0] aborted,
    input logic                 read_stall,

    // Hit RAM read
    output logic                    read_valid,
    output logic       [SLOT_W-1:0] read_slot,
    input  hit_entry_t              read_entry,

    // Results to the return arbiter
    output logic              result_valid,
    input  logic              result_ready,
    output hit_t              result_data,
    output logic [SLOT_W-1:0] result_slot
);

  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    hit_t              result;
  } out_t;

  logic         [  NUM_SLOTS-1:0] finished_q;
  end_e                           end_q          [NUM_SLOTS];
  logic                           pick_valid;
  logic         [     SLOT_W-1:0] pick_slot;
  logic                           pick_load;
  logic                           pick_q_valid;
  logic         [     SLOT_W-1:0] pick_q_slot;
  logic                           read_q_valid;
  logic         [     SLOT_W-1:0] read_q_slot;
  end_e                           read_q_end;
  logic                           read_q_has_hit;
  logic                           read_q_aborted;
  result_info_t                   info_rdata;
  out_t                           formatted;
  out_t                           out_data;
  logic         [OUT_COUNT_W-1:0] out_free;
  logic         [OUT_COUNT_W-1:0] out_count;
  logic                           out_ready;
  logic                           unused_out;

  // Note each ending until its slot is picked
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (finish_valid && (finish_data.slot == SLOT_W'(slot))) begin
          finished_q[slot] <= 1'b1;
        end else if (pick_load && (pick_slot == SLOT_W'(slot))) begin
          finished_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (finish_valid && (finish_data.slot == SLOT_W'(slot))) begin
        case (finish_data.status)
          ST_FAULT: end_q[slot] <= END_FAULT;
          ST_ABORTED: end_q[slot] <= END_ABORTED;
          default: end_q[slot] <= END_CLOSEST;
        endcase
      end
    end
  end

  // Pick a finished slot
  bhr_hit_pick #(
      .N(NUM_SLOTS)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(finished_q),
      .advance(pick_load),
      .valid  (pick_valid),
      .index  (pick_slot)
  );

  // Read its hit once the output buffer has room and no slot release waits for a free cycle
  assign read_valid = pick_q_valid && !read_stall && (out_free > OUT_COUNT_W'(read_q_valid));
  assign read_slot  = pick_q_slot;
  assign pick_load  = (!pick_q_valid || read_valid) && pick_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_q_valid <= 1'b0;
      read_q_valid <= 1'b0;
    end else begin
      if (pick_load) begin
        pick_q_valid <= 1'b1;
      end else if (read_valid) begin
        pick_q_valid <= 1'b0;
      end
      read_q_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_load) begin
      pick_q_slot <= pick_slot;
    end
    if (read_valid) begin
      read_q_slot    <= pick_q_slot;
      read_q_end     <= end_q[pick_q_slot];
      read_q_has_hit <= has_hit[pick_q_slot];
      read_q_aborted <= aborted[pick_q_slot];
    end
  end

  bhr_ram_1r1w #(
      .WIDTH($bits(result_info_t)),
      .DEPTH(NUM_SLOTS)
  ) u_info_ram (
      .clk  (clk),
      .re   (rst_n && read_valid),
      .raddr(pick_q_slot),
      .rdata(info_rdata),
      .we   (rst_n && init_valid),
      .waddr(init_data.slot),
      .wdata({init_data.tag, init_data.ctx, init_data.epoch})
  );

  // Format the result. A ray ended by an abort returns ABORTED whatever the scheduler asked.
  always_comb begin
    formatted = '0;
    formatted.slot = read_q_slot;
    formatted.result.tag = info_rdata.tag;
    formatted.result.ctx = info_rdata.ctx;
    formatted.result.epoch = info_rdata.epoch;
    formatted.result.inst_id = INST_NONE;
    if (read_q_aborted || (read_q_end == END_ABORTED)) begin
      formatted.result.status = ST_ABORTED;
    end else if (read_q_end == END_FAULT) begin
      formatted.result.status = ST_FAULT;
    end else if (!read_q_has_hit) begin
      formatted.result.status = ST_MISS;
    end else begin
      formatted.result.status = ST_HIT;
      formatted.result.front_face = read_entry.front_face;
      formatted.result.inst_id = read_entry.inst_id;
      formatted.result.prim_id = read_entry.prim_id;
      formatted.result.v = read_entry.v;
      formatted.result.u = read_entry.u;
      formatted.result.t = read_entry.t;
    end
  end

  bhr_hit_out_queue #(
      .T    (out_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_q_valid),
      .in_ready (out_ready),
      .in_data  (formatted),
      .out_valid(result_valid),
      .out_ready(result_ready),
      .out_data (out_data),
      .count    (out_count),
      .free     (out_free)
  );

  // The reservation above keeps room for every read, so the buffer is never full on a push
  assign unused_out  = ^{out_ready, out_count, init_data.flags, init_data.tmin, init_data.tmax};
  assign result_data = out_data.result;
  assign result_slot = out_data.slot;

endmodule
