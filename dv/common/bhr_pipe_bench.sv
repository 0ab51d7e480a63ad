// Delay line bench for one depth
module bhr_pipe_bench #(
    parameter type T = logic [7:0],
    parameter int STAGES = 1
) (
    input  logic clk,
    input  int   cycles,
    output logic done,
    output int   errors
);

  localparam int DATA_W = $bits(T);

  logic rst_n;
  logic in_valid;
  T     in_data;
  logic out_valid;
  T     out_data;

  // Reference: the inputs of the last STAGES cycles, oldest first
  logic expected_valid[$];
  T     expected_data [$];
  int   valid_percent;
  int   delivered;

  bhr_pipe #(
      .T(T),
      .STAGES(STAGES)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data)
  );

  function automatic T random_data();
    logic [DATA_W+31:0] bits;
    for (int word = 0; word * 32 < DATA_W; word++) begin
      bits[word*32+:32] = $urandom;
    end
    return T'(bits[DATA_W-1:0]);
  endfunction

  // Queue each cycle's input and compare the output due this cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      expected_valid.delete();
      expected_data.delete();
      repeat (STAGES) begin
        expected_valid.push_back(1'b0);
        expected_data.push_back('0);
      end
    end else begin
      logic due_valid;
      T     due_data;
      expected_valid.push_back(in_valid);
      expected_data.push_back(in_data);
      due_valid = expected_valid.pop_front();
      due_data  = expected_data.pop_front();
      if (out_valid !== due_valid) begin
        errors++;
        $error("STAGES=%0d: out_valid %b, expected %b", STAGES, out_valid, due_valid);
      end else if (out_valid && out_data !== due_data) begin
        errors++;
        $error("STAGES=%0d: out_data %h, expected %h", STAGES, out_data, due_data);
      end
      if (out_valid) begin
        delivered++;
      end
    end
  end

  task automatic run_phase(int percent, int length);
    valid_percent = percent;
    repeat (length) begin
      @(negedge clk);
      in_valid = ($urandom_range(99) < valid_percent);
      in_data  = random_data();
    end
  endtask

  task automatic reset_dut(int length);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    delivered = 0;
    in_valid = 1'b0;
    in_data = '0;
    rst_n = 1'b0;
    reset_dut(2);

    // A single beat, then a solid burst
    run_phase(100, 1);
    run_phase(0, STAGES + 2);
    run_phase(100, 3 * STAGES + 5);

    // Random traffic with a reset in mid-traffic, which must drop every beat in flight
    run_phase(50, cycles / 2);
    reset_dut($urandom_range(1, 3));
    run_phase($urandom_range(100), cycles / 2);
    run_phase(0, STAGES + 2);
    @(posedge clk);
    #1;

    $display("pipe STAGES=%0d: %0d beats delivered, %0d errors", STAGES, delivered, errors);
    done = 1'b1;
  end

endmodule
