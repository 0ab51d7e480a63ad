// Reciprocal sweep testbench
module tb_fp_rcp_sweep;
  import bhr_pkg::*;

  localparam int SIGNIFICANDS = 1 << FP_MAN_W;
  localparam int MAX_REPORTS = 10;
  localparam int PROGRESS_STEP = 1 << 20;

  logic         clk;
  fp32_t        rcp_a;
  fp32_t        rcp_y;
  logic         rcp_overflow;
  logic  [31:0] expected     [SIGNIFICANDS];

  bhr_fp_rcp u_rcp (
      .clk     (clk),
      .a       (rcp_a),
      .y       (rcp_y),
      .overflow(rcp_overflow)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    string path;
    int    failed;
    int    checked;
    int    index;

    if (!$value$plusargs("sweep=%s", path)) $fatal(1, "tb_fp_rcp_sweep: no +sweep file");
    $readmemh(path, expected);
    if ($isunknown(expected[0]) || $isunknown(expected[SIGNIFICANDS-1])) begin
      $fatal(1, "tb_fp_rcp_sweep: %s does not hold %0d results", path, SIGNIFICANDS);
    end
    $display("tb_fp_rcp_sweep: %0d results from %s", SIGNIFICANDS, path);

    // Present 1.m for every m and compare each result FP_RCP_LAT cycles later
    failed  = 0;
    checked = 0;
    for (int cycle = 0; cycle < SIGNIFICANDS + FP_RCP_LAT; cycle++) begin
      rcp_a <= {1'b0, 8'd127, FP_MAN_W'(cycle)};
      @(posedge clk);
      #1;
      index = cycle - (FP_RCP_LAT - 1);
      if (index >= 0 && index < SIGNIFICANDS) begin
        checked++;
        if (rcp_y !== expected[index] || rcp_overflow !== 1'b0) begin
          failed++;
          if (failed <= MAX_REPORTS) begin
            $error("significand %06x: got %08x overflow %b, expected %08x", index, rcp_y,
                   rcp_overflow, expected[index]);
          end
        end
      end
      if (cycle % PROGRESS_STEP == 0) $display("tb_fp_rcp_sweep: cycle %0d", cycle);
    end

    $display("tb_fp_rcp_sweep: checked %0d, failed %0d", checked, failed);
    if (checked != SIGNIFICANDS || failed != 0) $fatal(1, "tb_fp_rcp_sweep: FAIL");
    $display("tb_fp_rcp_sweep: PASS");
    $finish;
  end

endmodule
