// FIFO bench for one configuration
module bhr_fifo_bench #(
    parameter type T = logic [7:0],
    parameter int DEPTH = 4,
    parameter string NAME = "fifo"
) (
    input  logic clk,
    input  int   cycles,
    output logic done,
    output int   errors
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int DATA_W = $bits(T);

  logic               rst_n;
  logic               in_valid;
  logic               in_ready;
  T                   in_data;
  logic               out_valid;
  logic               out_ready;
  T                   out_data;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] free;

  // Reference contents and stimulus settings
  T                   model          [$];
  int                 in_percent;
  int                 out_percent;
  bit                 hold_input;
  logic               offer_taken;
  int                 pushes;
  int                 pops;
  int                 full_cycles;
  int                 full_push_pops;

  bhr_fifo #(
      .T(T),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count),
      .free     (free)
  );

  function automatic T random_data();
    logic [DATA_W+31:0] bits;
    for (int word = 0; word * 32 < DATA_W; word++) begin
      bits[word*32+:32] = $urandom;
    end
    return T'(bits[DATA_W-1:0]);
  endfunction

  // Compare outputs with the reference just before each edge, then update it
  always @(posedge clk) begin
    offer_taken = in_valid && in_ready;
    if (!rst_n) begin
      model.delete();
    end else begin
      if (out_valid !== (model.size() != 0)) begin
        errors++;
        $error("%s: out_valid %b with %0d entries held", NAME, out_valid, model.size());
      end
      if (out_valid && out_data !== model[0]) begin
        errors++;
        $error("%s: out_data %h, expected %h", NAME, out_data, model[0]);
      end
      if (int'(count) != model.size() || int'(free) != DEPTH - model.size()) begin
        errors++;
        $error("%s: count %0d free %0d with %0d entries held", NAME, count, free, model.size());
      end
      if (in_ready !== (model.size() < DEPTH || out_ready)) begin
        errors++;
        $error("%s: in_ready %b with %0d entries, out_ready %b", NAME, in_ready, model.size(),
               out_ready);
      end
      if (model.size() == DEPTH) begin
        full_cycles++;
        if (in_valid && out_ready) begin
          full_push_pops++;
        end
      end
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
    end
  end

  // Drive the next input on the falling edge
  task automatic drive_cycle();
    @(negedge clk);
    if (!in_valid || offer_taken || !hold_input) begin
      in_valid = ($urandom_range(99) < in_percent);
      in_data  = random_data();
    end
    out_ready = ($urandom_range(99) < out_percent);
  endtask

  task automatic reset_dut(int length);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_phase(int percent_in, int percent_out, int length);
    in_percent  = percent_in;
    out_percent = percent_out;
    repeat (length) drive_cycle();
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    full_push_pops = 0;
    hold_input = 1'b1;
    offer_taken = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    rst_n = 1'b0;
    reset_dut(3);

    // Fill with the output stalled, push into the full FIFO while popping, then drain
    run_phase(100, 0, DEPTH + 3);
    if (count != COUNT_W'(DEPTH) || in_ready) begin
      errors++;
      $error("%s: not full after %0d pushes", NAME, DEPTH + 3);
    end
    run_phase(100, 100, 2 * DEPTH + 4);
    run_phase(0, 100, DEPTH + 2);
    if (count != '0 || out_valid) begin
      errors++;
      $error("%s: not empty after draining", NAME);
    end

    // Random traffic in phases of different load, with a reset in mid-traffic
    hold_input = 1'b0;
    run_phase(50, 50, cycles / 8);
    hold_input = 1'b1;
    run_phase(90, 30, cycles / 8);
    run_phase(30, 90, cycles / 8);
    run_phase(100, 100, cycles / 8);
    reset_dut($urandom_range(1, 3));
    run_phase(80, 60, cycles / 4);
    run_phase($urandom_range(100), $urandom_range(100), cycles / 4);
    run_phase(0, 100, DEPTH + 2);

    if (full_push_pops == 0) begin
      errors++;
      $error("%s: no push into a full FIFO while popping was seen", NAME);
    end
    $display("%s: %0d pushes, %0d pops, %0d full cycles, %0d push-pops when full, %0d errors",
             NAME, pushes, pops, full_cycles, full_push_pops, errors);
    done = 1'b1;
  end

endmodule
