// Skid buffer testbench
module bhr_skid_tb;

  typedef struct packed {
    logic [15:0] tag;
    logic [47:0] payload;
  } item_t;

  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  item_t in_data;
  logic out_valid;
  logic out_ready;
  item_t out_data;

  // Reference order and statistics
  item_t model[$];
  int cycles;
  int errors;
  int in_percent;
  int out_percent;
  int accepted;
  int delivered;
  int streaming_cycles;
  int streaming_transfers;
  bit measure_streaming;
  logic previous_in_ready;
  logic offer_taken;

  bhr_skid #(
      .T(item_t)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Check order, occupancy and the registered ready before each edge
  always @(posedge clk) begin
    offer_taken = in_valid && in_ready;
    if (!rst_n) begin
      model.delete();
    end else begin
      if (out_valid !== (model.size() != 0)) begin
        errors++;
        $error("out_valid %b with %0d entries held", out_valid, model.size());
      end
      if (out_valid && out_data !== model[0]) begin
        errors++;
        $error("out_data %h, expected %h", out_data, model[0]);
      end
      if (in_ready !== (model.size() < 2)) begin
        errors++;
        $error("in_ready %b with %0d entries held", in_ready, model.size());
      end
      if (measure_streaming) begin
        streaming_cycles++;
        if (out_valid && out_ready) begin
          streaming_transfers++;
        end
      end
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        delivered++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        accepted++;
      end
    end
  end

  // Drive on the falling edge, holding an offered item until it is taken
  task automatic drive_cycle();
    @(negedge clk);
    if (!in_valid || offer_taken) begin
      in_valid = ($urandom_range(99) < in_percent);
      in_data  = {$urandom, $urandom};
    end
    out_ready = ($urandom_range(99) < out_percent);
  endtask

  task automatic run_phase(int percent_in, int percent_out, int length);
    in_percent  = percent_in;
    out_percent = percent_out;
    repeat (length) drive_cycle();
  endtask

  task automatic reset_dut(int length);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Check that in_ready never follows out_ready within a cycle
  always @(negedge clk) begin
    previous_in_ready <= in_ready;
  end

  always @(out_ready) begin
    #1;
    if (rst_n && in_ready !== previous_in_ready) begin
      errors++;
      $error("in_ready moved with out_ready inside a cycle");
    end
  end

  initial begin
    int total;
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20_000;
    end
    errors = 0;
    accepted = 0;
    delivered = 0;
    streaming_cycles = 0;
    streaming_transfers = 0;
    measure_streaming = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    offer_taken = 1'b0;
    rst_n = 1'b0;
    reset_dut(3);

    fork
      begin
        // Fill both entries with the output stalled, then drain
        run_phase(100, 0, 4);
        if (!out_valid || in_ready) begin
          errors++;
          $error("skid buffer not full after a stall");
        end
        run_phase(0, 100, 4);

        // Stream at full rate and count the transfers
        run_phase(100, 100, 8);
        measure_streaming = 1'b1;
        run_phase(100, 100, 1000);
        measure_streaming = 1'b0;
        if (streaming_transfers != streaming_cycles) begin
          errors++;
          $error("%0d transfers in %0d streaming cycles", streaming_transfers, streaming_cycles);
        end

        // Random traffic with a reset in mid-traffic
        run_phase(50, 50, cycles / 4);
        run_phase(90, 40, cycles / 4);
        reset_dut($urandom_range(1, 3));
        run_phase(40, 90, cycles / 4);
        run_phase($urandom_range(100), $urandom_range(100), cycles / 4);
        run_phase(0, 100, 4);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        errors++;
        $error("watchdog expired after %0d cycles", WATCHDOG_CYCLES);
      end
    join_any

    $display("skid: %0d accepted, %0d delivered, %0d of %0d streaming cycles moved data", accepted,
             delivered, streaming_transfers, streaming_cycles);
    if (errors == 0) begin
      $display("PASS bhr_skid_tb");
    end else begin
      $display("FAIL bhr_skid_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
