// Round-robin arbiter bench for one size
module bhr_rr_arb_bench #(
    parameter int N = 4
) (
    input  logic clk,
    input  int   cycles,
    output logic done,
    output int   errors
);

  logic         rst_n;
  logic [N-1:0] request;
  logic         advance;
  logic [N-1:0] grant;

  // Reference pointer: the index that has priority next
  int           pointer;
  int           grants          [N];
  int           request_percent;
  int           advance_percent;

  bhr_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  function automatic logic [N-1:0] expected_grant(logic [N-1:0] requests, int first);
    for (int offset = 0; offset < N; offset++) begin
      int index;
      index = (first + offset) % N;
      if (requests[index]) begin
        return N'(1) << index;
      end
    end
    return '0;
  endfunction

  // Compare with the reference before each edge, then move its pointer
  always @(posedge clk) begin
    if (!rst_n) begin
      pointer = 0;
    end else begin
      logic [N-1:0] expected;
      expected = expected_grant(request, pointer);
      if (grant !== expected) begin
        errors++;
        $error("N=%0d: grant %b for request %b from pointer %0d, expected %b", N, grant, request,
               pointer, expected);
      end
      if (advance && expected != '0) begin
        for (int index = 0; index < N; index++) begin
          if (expected[index]) begin
            pointer = (index + 1) % N;
            grants[index]++;
          end
        end
      end
    end
  end

  task automatic drive_cycle();
    @(negedge clk);
    for (int index = 0; index < N; index++) begin
      request[index] = ($urandom_range(99) < request_percent);
    end
    advance = ($urandom_range(99) < advance_percent);
  endtask

  task automatic run_phase(int percent_request, int percent_advance, int length);
    request_percent = percent_request;
    advance_percent = percent_advance;
    repeat (length) drive_cycle();
  endtask

  task automatic reset_dut(int length);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int fair_grants[N];
    done = 1'b0;
    errors = 0;
    request = '0;
    advance = 1'b0;
    rst_n = 1'b0;
    foreach (grants[index]) grants[index] = 0;
    reset_dut(2);

    // Every requester in turn with all requesting and advance held
    run_phase(100, 100, N);
    @(posedge clk);
    #1;
    foreach (grants[index]) begin
      if (grants[index] != 1) begin
        errors++;
        $error("N=%0d: requester %0d won %0d times in one round", N, index, grants[index]);
      end
    end

    // Without advance the grant stays put
    run_phase(100, 0, 3);

    // Random requests and advances, with a reset in mid-traffic
    run_phase(50, 50, cycles / 4);
    run_phase(20, 90, cycles / 4);
    reset_dut($urandom_range(1, 3));
    run_phase(90, 30, cycles / 4);
    run_phase($urandom_range(100), $urandom_range(100), cycles / 4);

    // Measure fairness under full load
    foreach (grants[index]) grants[index] = 0;
    run_phase(100, 100, 10 * N);
    @(posedge clk);
    #1;
    foreach (grants[index]) begin
      if (grants[index] < 9 || grants[index] > 11) begin
        errors++;
        $error("N=%0d: requester %0d won %0d of %0d rounds", N, index, grants[index], 10);
      end
    end
    $display("arbiter N=%0d: %0d errors", N, errors);
    done = 1'b1;
  end

endmodule
