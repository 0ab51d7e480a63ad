// Age matrix bench for one size
module bhr_age_matrix_bench #(
    parameter int N = 8
) (
    input  logic clk,
    input  int   cycles,
    output logic done,
    output int   errors
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic                 rst_n;
  logic                 insert;
  logic   [INDEX_W-1:0] insert_index;
  logic   [      N-1:0] remove;
  logic   [      N-1:0] request;
  logic   [      N-1:0] valid;
  logic   [      N-1:0] oldest;

  // Reference: insertion sequence number of every valid entry
  logic   [      N-1:0] model_valid;
  longint               stamp           [N];
  longint               sequence_number;
  int                   insert_percent;
  int                   remove_percent;
  int                   request_percent;
  int                   checked;
  int                   reinserts;

  bhr_age_matrix #(
      .N(N)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .insert      (insert),
      .insert_index(insert_index),
      .remove      (remove),
      .request     (request),
      .valid       (valid),
      .oldest      (oldest)
  );

  function automatic logic [N-1:0] expected_oldest(logic [N-1:0] live);
    int best;
    best = -1;
    for (int index = 0; index < N; index++) begin
      if (live[index] && (best < 0 || stamp[index] < stamp[best])) begin
        best = index;
      end
    end
    return (best < 0) ? '0 : N'(1) << best;
  endfunction

  // Compare with the reference before each edge, then apply removals and the insert
  always @(posedge clk) begin
    if (!rst_n) begin
      model_valid = '0;
    end else begin
      logic [N-1:0] expected;
      expected = expected_oldest(request & model_valid);
      if (valid !== model_valid) begin
        errors++;
        $error("N=%0d: valid %b, expected %b", N, valid, model_valid);
      end
      if (oldest !== expected) begin
        errors++;
        $error("N=%0d: oldest %b for requests %b, expected %b", N, oldest, request & model_valid,
               expected);
      end
      if ((request & model_valid) != '0) begin
        checked++;
      end
      model_valid &= ~remove;
      if (insert) begin
        model_valid[insert_index] = 1'b1;
        stamp[insert_index] = sequence_number;
        sequence_number++;
      end
    end
  end

  // Insert a free entry, or now and then one that leaves in the same cycle
  task automatic drive_cycle();
    logic [N-1:0] free_after;
    @(negedge clk);
    for (int index = 0; index < N; index++) begin
      remove[index]  = model_valid[index] && ($urandom_range(99) < remove_percent);
      request[index] = ($urandom_range(99) < request_percent);
    end
    free_after = ~model_valid | remove;
    insert = 1'b0;
    insert_index = '0;
    if ($urandom_range(99) < insert_percent && free_after != '0) begin
      int start;
      start = $urandom_range(N - 1);
      for (int offset = 0; offset < N && !insert; offset++) begin
        int index;
        index = (start + offset) % N;
        if (free_after[index]) begin
          insert = 1'b1;
          insert_index = INDEX_W'(index);
          if (model_valid[index]) begin
            reinserts++;
          end
        end
      end
    end
  endtask

  task automatic run_phase(int percent_insert, int percent_remove, int percent_request, int length);
    insert_percent  = percent_insert;
    remove_percent  = percent_remove;
    request_percent = percent_request;
    repeat (length) drive_cycle();
  endtask

  task automatic reset_dut(int length);
    @(negedge clk);
    rst_n  = 1'b0;
    insert = 1'b0;
    remove = '0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic directed_cycle(logic do_insert, int index, logic [N-1:0] leave,
                                logic [N-1:0] want);
    @(negedge clk);
    insert = do_insert;
    insert_index = INDEX_W'(index);
    remove = leave;
    request = want;
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    checked = 0;
    reinserts = 0;
    sequence_number = 0;
    insert = 1'b0;
    insert_index = '0;
    remove = '0;
    request = '0;
    rst_n = 1'b0;
    reset_dut(2);

    // Insert in descending order, so the highest index is the oldest
    for (int index = N - 1; index >= 0; index--) begin
      directed_cycle(1'b1, index, '0, '1);
    end

    // Remove the oldest each cycle while every entry requests
    for (int index = N - 1; index >= 0; index--) begin
      directed_cycle(1'b0, 0, N'(1) << index, '1);
    end

    // Random traffic at several loads, with a reset in mid-traffic
    run_phase(80, 10, 50, cycles / 4);
    run_phase(50, 50, 30, cycles / 4);
    reset_dut($urandom_range(1, 3));
    run_phase(90, 5, 90, cycles / 4);
    run_phase($urandom_range(100), $urandom_range(60), $urandom_range(100), cycles / 4);
    directed_cycle(1'b0, 0, '0, '0);
    @(posedge clk);
    #1;

    $display("age matrix N=%0d: %0d checks with requests, %0d same-cycle reinserts, %0d errors", N,
             checked, reinserts, errors);
    done = 1'b1;
  end

endmodule
