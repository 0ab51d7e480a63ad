// Node cache line reads and fill buffers
module bhr_ncache_fill
  import bhr_pkg::*;
  import bhr_ncache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // MSHRs opened this cycle and their lines
    input logic      [NUM_MSHR-1:0] open,
    input line_ptr_t                mshr_line[NUM_MSHR],

    bhr_axi_rd_if.req fill_rd,

    // Last beat of a line, one cycle after it arrived
    output logic     done_valid,
    output mshr_id_t done_mshr,
    output logic     done_failed,
    output axi_resp_e done_resp,

    // Fill buffer read for an install
    input  logic     read_enable,
    input  mshr_id_t read_mshr,
    output line_t    read_line
);

  localparam logic [AXI_LEN_W-1:0] LINE_LEN = AXI_LEN_W'(BEATS_PER_LINE - 1);

  logic      [NUM_MSHR-1:0]             pending;
  logic      [NUM_MSHR-1:0]             pending_first;
  mshr_id_t                             pending_id;
  logic                                 ar_load;
  logic      [NUM_MSHR-1:0][BEAT_W-1:0] beats;
  logic      [NUM_MSHR-1:0]             failed;
  axi_resp_e                            failed_resp[NUM_MSHR];
  mshr_id_t                             beat_mshr;
  logic                                 beat_error;
  logic                                 beat_valid;
  logic                                 beat_last;
  axi_data_t                            beat_data;
  axi_resp_e                            beat_resp;

  // Send the lowest pending read; an MSHR waits at most one pass of the others
  assign pending_first = pending & (~pending + 1'b1);

  always_comb begin
    pending_id = '0;
    for (int mshr = 0; mshr < NUM_MSHR; mshr++) begin
      if (pending_first[mshr]) pending_id = MSHR_W'(mshr);
    end
  end

  assign ar_load = (!fill_rd.ar_valid || fill_rd.ar_ready) && (pending != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      fill_rd.ar_valid <= 1'b0;
    end else begin
      pending <= (pending & ~(ar_load ? pending_first : '0)) | open;
      if (ar_load) begin
        fill_rd.ar_valid <= 1'b1;
      end else if (fill_rd.ar_ready) begin
        fill_rd.ar_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_rd.ar_id   <= '0;
      fill_rd.ar_addr <= '0;
    end else if (ar_load) begin
      fill_rd.ar_id   <= axi_id_t'(AXI_RID_FILL_BASE + int'(pending_id));
      fill_rd.ar_addr <= {mshr_line[pending_id], LINE_OFFSET_W'(0)};
    end
  end

  assign fill_rd.ar_len = LINE_LEN;

  // Register each beat of the node cache's IDs before it is counted and written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= fill_rd.r_valid && (fill_rd.r_id[AXI_ID_W-1:MSHR_W] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (fill_rd.r_valid) begin
      beat_mshr  <= fill_rd.r_id[MSHR_W-1:0];
      beat_data  <= fill_rd.r_data;
      beat_last  <= fill_rd.r_last;
      beat_error <= (fill_rd.r_resp == AXI_SLVERR) || (fill_rd.r_resp == AXI_DECERR);
      beat_resp  <= fill_rd.r_resp;
    end
  end

  // Count the beats of each MSHR and remember the first error response among them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats  <= '0;
      failed <= '0;
    end else if (beat_valid) begin
      if (beat_last) begin
        beats[beat_mshr]  <= '0;
        failed[beat_mshr] <= 1'b0;
      end else begin
        beats[beat_mshr]  <= beats[beat_mshr] + 1'b1;
        failed[beat_mshr] <= failed[beat_mshr] || beat_error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_error && !failed[beat_mshr]) begin
      failed_resp[beat_mshr] <= beat_resp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= beat_valid && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_last) begin
      done_mshr   <= beat_mshr;
      done_failed <= failed[beat_mshr] || beat_error;
      done_resp   <= failed[beat_mshr] ? failed_resp[beat_mshr] : beat_resp;
    end
  end

  // Fill buffers, one per beat position, so that an install reads the whole line at once
  for (genvar beat = 0; beat < BEATS_PER_LINE; beat++) begin : g_beat
    logic write;

    assign write = rst_n && beat_valid && (beats[beat_mshr] == BEAT_W'(beat));

    bhr_ram_1r1w #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(NUM_MSHR)
    ) u_buffer (
        .clk  (clk),
        .re   (rst_n && read_enable),
        .raddr(read_mshr),
        .rdata(read_line[beat*AXI_DATA_W+:AXI_DATA_W]),
        .we   (write),
        .waddr(beat_mshr),
        .wdata(beat_data)
    );
  end

endmodule
