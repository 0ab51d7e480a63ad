// Lint harness of the shared primitives
module bhr_common_lint
  import bhr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Single-port RAMs
    input  logic              ram_en,
    input  logic              ram_we,
    input  logic [       9:0] ram_addr,
    input  logic [ RAY_W-1:0] ram_wdata,
    output logic [      31:0] small_ram_rdata,
    output logic [ RAY_W-1:0] store_ram_rdata,
    output logic [LINE_W-1:0] line_ram_rdata,

    // Register files
    input  logic              regfile_re,
    input  logic [       7:0] regfile_raddr,
    input  logic              regfile_we,
    input  logic [       7:0] regfile_waddr,
    input  logic [LINE_W-1:0] regfile_wdata,
    output logic [      15:0] small_regfile_rdata,
    output logic [LINE_W-1:0] stack_regfile_rdata,
    output logic [LINE_W-1:0] fill_regfile_rdata,

    // Queues
    input  logic             in_valid,
    input  hit_t             in_hit,
    input  logic             out_ready,
    output logic             fifo_in_ready,
    output logic             fifo_out_valid,
    output hit_t             fifo_out_hit,
    output logic [      2:0] fifo_count,
    output logic [      2:0] fifo_free,
    output logic             odd_fifo_in_ready,
    output logic             odd_fifo_out_valid,
    output logic [      7:0] odd_fifo_out_data,
    output logic [      1:0] odd_fifo_count,
    output logic [      1:0] odd_fifo_free,
    output logic             ray_fifo_in_ready,
    output logic             ray_fifo_out_valid,
    output logic [RAY_W-1:0] ray_fifo_out_data,
    output logic [      4:0] ray_fifo_count,
    output logic [      4:0] ray_fifo_free,
    output logic             skid_in_ready,
    output logic             skid_out_valid,
    output hit_t             skid_out_hit,

    // Arbiters and age
    input  logic [ 4:0] request,
    input  logic        advance,
    output logic [ 4:0] grant,
    input  logic        age_insert,
    input  logic [ 5:0] age_insert_index,
    input  logic [63:0] age_remove,
    input  logic [63:0] age_request,
    output logic [63:0] age_valid,
    output logic [63:0] age_oldest,

    // Delay lines
    output logic       pipe_out_valid,
    output hit_t       pipe_out_hit,
    output logic       wire_out_valid,
    output hit_t       wire_out_hit,
    output logic       single_out_valid,
    output logic [7:0] single_out_data
);

  // Single-port RAMs
  bhr_ram_1p #(
      .WIDTH(32),
      .DEPTH(16)
  ) u_small_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr[3:0]),
      .wdata(ram_wdata[31:0]),
      .rdata(small_ram_rdata)
  );

  bhr_ram_1p #(
      .WIDTH(RAY_W),
      .DEPTH(STORE_DEPTH_SORT / 2)
  ) u_store_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr[9:0]),
      .wdata(ram_wdata),
      .rdata(store_ram_rdata)
  );

  bhr_ram_1p #(
      .WIDTH(LINE_W),
      .DEPTH(256)
  ) u_line_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr[7:0]),
      .wdata({ram_wdata[LINE_W-RAY_W-1:0], ram_wdata}),
      .rdata(line_ram_rdata)
  );

  // Register files
  bhr_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(12)
  ) u_small_regfile (
      .clk  (clk),
      .re   (regfile_re),
      .raddr(regfile_raddr[3:0]),
      .rdata(small_regfile_rdata),
      .we   (regfile_we),
      .waddr(regfile_waddr[3:0]),
      .wdata(regfile_wdata[15:0])
  );

  bhr_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(NUM_SLOTS)
  ) u_stack_regfile (
      .clk  (clk),
      .re   (regfile_re),
      .raddr(regfile_raddr),
      .rdata(stack_regfile_rdata),
      .we   (regfile_we),
      .waddr(regfile_waddr),
      .wdata(regfile_wdata)
  );

  bhr_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(NUM_MSHR)
  ) u_fill_regfile (
      .clk  (clk),
      .re   (regfile_re),
      .raddr(regfile_raddr[4:0]),
      .rdata(fill_regfile_rdata),
      .we   (regfile_we),
      .waddr(regfile_waddr[4:0]),
      .wdata(regfile_wdata)
  );

  // Queues
  bhr_fifo #(
      .T(hit_t),
      .DEPTH(4)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (in_hit),
      .out_valid(fifo_out_valid),
      .out_ready(out_ready),
      .out_data (fifo_out_hit),
      .count    (fifo_count),
      .free     (fifo_free)
  );

  bhr_fifo #(
      .T(logic [7:0]),
      .DEPTH(3)
  ) u_odd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (odd_fifo_in_ready),
      .in_data  (in_hit.tag[7:0]),
      .out_valid(odd_fifo_out_valid),
      .out_ready(out_ready),
      .out_data (odd_fifo_out_data),
      .count    (odd_fifo_count),
      .free     (odd_fifo_free)
  );

  // Over 4,096 bits, so held in a RAM
  bhr_fifo #(
      .T(logic [RAY_W-1:0]),
      .DEPTH(16)
  ) u_ray_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (ray_fifo_in_ready),
      .in_data  (ram_wdata),
      .out_valid(ray_fifo_out_valid),
      .out_ready(out_ready),
      .out_data (ray_fifo_out_data),
      .count    (ray_fifo_count),
      .free     (ray_fifo_free)
  );

  bhr_skid #(
      .T(hit_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (skid_in_ready),
      .in_data  (in_hit),
      .out_valid(skid_out_valid),
      .out_ready(out_ready),
      .out_data (skid_out_hit)
  );

  // Arbiters and age
  bhr_rr_arb #(
      .N(5)
  ) u_rr_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  bhr_age_matrix #(
      .N(64)
  ) u_age_matrix (
      .clk         (clk),
      .rst_n       (rst_n),
      .insert      (age_insert),
      .insert_index(age_insert_index),
      .remove      (age_remove),
      .request     (age_request),
      .valid       (age_valid),
      .oldest      (age_oldest)
  );

  // Delay lines
  bhr_pipe #(
      .T(hit_t),
      .STAGES(3)
  ) u_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_hit),
      .out_valid(pipe_out_valid),
      .out_data (pipe_out_hit)
  );

  bhr_pipe #(
      .T(hit_t),
      .STAGES(0)
  ) u_wire (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_hit),
      .out_valid(wire_out_valid),
      .out_data (wire_out_hit)
  );

  bhr_pipe #(
      .T(logic [7:0]),
      .STAGES(1)
  ) u_single (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_hit.tag[15:8]),
      .out_valid(single_out_valid),
      .out_data (single_out_data)
  );

endmodule
