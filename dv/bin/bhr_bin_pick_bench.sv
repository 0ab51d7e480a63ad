// Release picker bench for one size
module bhr_bin_pick_bench #(
    parameter int WIDTH    = 8,
    parameter int PICKS    = 2,
    parameter int SEGMENTS = 1
) (
    input  logic clk,
    input  int   cycles,
    output logic done,
    output int   errors
);

  localparam int SEGMENT_W = WIDTH / SEGMENTS;
  localparam int EXHAUSTIVE_WIDTH = 16;
  localparam int SINGLES_WIDTH = 64;
  localparam int LISTED_BITS = 8;

  typedef logic [WIDTH-1:0] vector_t;

  vector_t                           request;
  logic    [PICKS-1:0][   WIDTH-1:0] grant;
  logic    [PICKS-1:0]               granted;
  logic    [PICKS-1:0][SEGMENTS-1:0] segment;
  logic    [SEGMENTS-1:0]            overflow;

  bhr_bin_pick #(
      .WIDTH   (WIDTH),
      .PICKS   (PICKS),
      .SEGMENTS(SEGMENTS)
  ) u_dut (
      .request (request),
      .grant   (grant),
      .granted (granted),
      .segment (segment),
      .overflow(overflow)
  );

  string size_name;
  string pattern_name;
  bit    checking;
  int    patterns;
  int    checked;

  // Outcomes seen, each of which the run must reach
  int    seen_segment    [PICKS][SEGMENTS];
  int    seen_granted    [PICKS][2];
  int    seen_overflow   [SEGMENTS][2];

  // Reference model: walk the requests from bit 0 and count them
  vector_t                           expected_grant   [PICKS];
  logic    [PICKS-1:0]               expected_granted;
  logic    [SEGMENTS-1:0]            expected_segment [PICKS];
  logic    [SEGMENTS-1:0]            expected_overflow;
  int                                request_count;

  function automatic void run_model(vector_t requests);
    int count;
    int segment_index;
    int segment_bit;
    count = 0;
    segment_index = 0;
    segment_bit = 0;
    expected_granted = '0;
    expected_overflow = '0;
    for (int p = 0; p < PICKS; p++) begin
      expected_grant[p]   = '0;
      expected_segment[p] = '0;
    end
    for (int index = 0; index < WIDTH; index++) begin
      if (requests[index]) begin
        if (count < PICKS) begin
          expected_grant[count][index] = 1'b1;
          expected_granted[count] = 1'b1;
          expected_segment[count][segment_index] = 1'b1;
        end
        count++;
      end
      segment_bit++;
      if (segment_bit == SEGMENT_W) begin
        expected_overflow[segment_index] = (count > PICKS);
        segment_bit = 0;
        segment_index++;
      end
    end
    request_count = count;
  endfunction

  // List the set bits of a vector, lowest first
  function automatic string bit_list(vector_t value);
    string text;
    int listed;
    text = "";
    listed = 0;
    for (int index = 0; index < WIDTH; index++) begin
      if (value[index] === 1'b1) begin
        if (listed == LISTED_BITS) begin
          return {text, " ..."};
        end
        text = (listed == 0) ? $sformatf("%0d", index) : $sformatf("%s %0d", text, index);
        listed++;
      end else if (value[index] !== 1'b0) begin
        text = (listed == 0) ? $sformatf("%0d:x", index) : $sformatf("%s %0d:x", text, index);
        listed++;
      end
    end
    return (listed == 0) ? "none" : text;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("picker %s: pattern '%s' (request count %0d, lowest at %s): %s", size_name,
           pattern_name, request_count, bit_list(request), what);
  endfunction

  // Compare every output with the model
  function automatic void check();
    checked++;
    run_model(request);
    for (int p = 0; p < PICKS; p++) begin
      if (grant[p] !== expected_grant[p]) begin
        fail($sformatf("pick %0d grant at bits %s, expected at bits %s", p, bit_list(grant[p]),
                       bit_list(expected_grant[p])));
      end
      if (granted[p] !== expected_granted[p]) begin
        fail($sformatf("pick %0d granted is %b, expected %b", p, granted[p], expected_granted[p]));
      end
      if (segment[p] !== expected_segment[p]) begin
        fail($sformatf("pick %0d segment is %b, expected %b", p, segment[p], expected_segment[p]));
      end
      seen_granted[p][expected_granted[p]]++;
      for (int s = 0; s < SEGMENTS; s++) begin
        seen_segment[p][s] += int'(expected_segment[p][s]);
      end
    end
    for (int s = 0; s < SEGMENTS; s++) begin
      if (overflow[s] !== expected_overflow[s]) begin
        fail($sformatf("segment %0d overflow is %b, expected %b", s, overflow[s],
                       expected_overflow[s]));
      end
      seen_overflow[s][expected_overflow[s]]++;
    end
  endfunction

  always @(posedge clk) begin
    if (checking) begin
      check();
    end
  end

  task automatic apply(vector_t value, string name);
    @(negedge clk);
    request = value;
    pattern_name = name;
    checking = 1'b1;
    patterns++;
  endtask

  // Bits low to high of a vector, clipped to the width
  function automatic vector_t run_of(int low, int high);
    vector_t value;
    value = '0;
    for (int index = (low < 0 ? 0 : low); index <= high && index < WIDTH; index++) begin
      value[index] = 1'b1;
    end
    return value;
  endfunction

  // Exactly count distinct random bits between low and high
  function automatic vector_t random_bits(int count, int low, int high);
    vector_t value;
    int placed;
    value = '0;
    placed = 0;
    if (count > high - low + 1) begin
      return run_of(low, high);
    end
    while (placed < count) begin
      int index;
      index = $urandom_range(high, low);
      if (!value[index]) begin
        value[index] = 1'b1;
        placed++;
      end
    end
    return value;
  endfunction

  // Each bit between low and high set with the given chance in a million
  function automatic vector_t random_density(int per_million, int low, int high);
    vector_t value;
    value = '0;
    for (int index = low; index <= high; index++) begin
      value[index] = ($urandom_range(999_999) < per_million);
    end
    return value;
  endfunction

  task automatic run_directed();
    apply('0, "none");
    apply('1, "all");

    // Exactly k requests, at the bottom, at the top and spread
    for (int count = 1; count <= PICKS + 2 && count <= WIDTH; count++) begin
      apply(run_of(0, count - 1), $sformatf("lowest %0d", count));
      apply(run_of(WIDTH - count, WIDTH - 1), $sformatf("highest %0d", count));
      repeat (8) begin
        apply(random_bits(count, 0, WIDTH - 1), $sformatf("%0d random", count));
      end
    end

    // Every pattern of a small width
    if (WIDTH <= EXHAUSTIVE_WIDTH) begin
      for (int value = 0; value < (1 << WIDTH); value++) begin
        apply(vector_t'(value), $sformatf("every pattern, %0d", value));
      end
    end

    // Place a single request at every bit of a narrow picker, and at each segment's ends
    if (WIDTH <= SINGLES_WIDTH) begin
      for (int index = 0; index < WIDTH; index++) begin
        apply(vector_t'(1) << index, $sformatf("single at bit %0d", index));
      end
    end
    for (int s = 0; s < SEGMENTS; s++) begin
      apply(vector_t'(1) << (s * SEGMENT_W), $sformatf("single at first bit of segment %0d", s));
      apply(vector_t'(1) << ((s + 1) * SEGMENT_W - 1),
            $sformatf("single at last bit of segment %0d", s));
    end

    // Run requests across each segment end
    for (int s = 0; s < SEGMENTS; s++) begin
      int last;
      last = (s + 1) * SEGMENT_W - 1;
      for (int below = 0; below <= PICKS + 1; below++) begin
        for (int above = 0; above <= PICKS + 1; above++) begin
          if (below + above > 0) begin
            apply(run_of(last - below + 1, last + above),
                  $sformatf("run of %0d up to and %0d past the end of segment %0d", below, above, s));
          end
        end
      end
    end

    // Put fewer requests than picks below a segment, and one at its first or last bit
    for (int s = 0; s < SEGMENTS; s++) begin
      for (int lower = 0; lower < PICKS; lower++) begin
        int first;
        first = s * SEGMENT_W;
        if (first > 0 || lower == 0) begin
          repeat (4) begin
            vector_t value;
            value = (first > 0) ? random_bits(lower, 0, first - 1) : '0;
            value[first] = 1'b1;
            apply(value, $sformatf("%0d below segment %0d, one at its first bit", lower, s));
            value[first] = 1'b0;
            value[first+SEGMENT_W-1] = 1'b1;
            apply(value, $sformatf("%0d below segment %0d, one at its last bit", lower, s));
          end
        end
      end
    end

    // More than the picks inside one segment, with and without requests below
    for (int s = 0; s < SEGMENTS; s++) begin
      int first;
      int last;
      first = s * SEGMENT_W;
      last = first + SEGMENT_W - 1;
      apply(run_of(first, last), $sformatf("all of segment %0d", s));
      for (int count = PICKS + 1; count <= PICKS + 3 && count <= SEGMENT_W; count++) begin
        repeat (4) begin
          vector_t value;
          value = random_bits(count, first, last);
          apply(value, $sformatf("%0d inside segment %0d", count, s));
          if (first > 0) begin
            value |= random_bits($urandom_range(PICKS - 1, 1), 0, first - 1);
            apply(value, $sformatf("%0d inside segment %0d, some below", count, s));
          end
        end
      end
    end
  endtask

  // Random densities from a few requests in a window to nearly every bit
  task automatic run_random(int count);
    repeat (count) begin
      int low;
      int high;
      int per_million;
      int span;
      if ($urandom_range(1) == 1) begin
        low  = 0;
        high = WIDTH - 1;
      end else begin
        low  = $urandom_range(WIDTH - 1);
        high = $urandom_range(WIDTH - 1, low);
      end
      span = high - low + 1;
      case ($urandom_range(5))
        0: per_million = 1_000_000 / span;
        1: per_million = PICKS * 1_000_000 / span;
        2: per_million = 2 * (PICKS + 1) * 1_000_000 / span;
        3: per_million = $urandom_range(300_000, 50_000);
        4: per_million = $urandom_range(950_000, 500_000);
        default: per_million = $urandom_range(1_000_000, 990_000);
      endcase
      apply(random_density(per_million, low, high),
            $sformatf("density %0d per million over bits %0d to %0d", per_million, low, high));
    end
  endtask

  // Require each outcome that the size allows at least once
  function automatic void require(int count, string what, bit reachable = 1'b1);
    if (reachable && count == 0) begin
      errors++;
      $error("picker %s: no pattern gave %s", size_name, what);
    end
  endfunction

  function automatic void check_outcomes();
    for (int p = 0; p < PICKS; p++) begin
      require(seen_granted[p][0], $sformatf("pick %0d not granted", p));
      require(seen_granted[p][1], $sformatf("pick %0d granted", p));
      for (int s = 0; s < SEGMENTS; s++) begin
        require(seen_segment[p][s], $sformatf("pick %0d in segment %0d", p, s),
                (s + 1) * SEGMENT_W > p);
      end
    end
    for (int s = 0; s < SEGMENTS; s++) begin
      require(seen_overflow[s][0], $sformatf("segment %0d without overflow", s));
      require(seen_overflow[s][1], $sformatf("segment %0d with overflow", s),
              (s + 1) * SEGMENT_W > PICKS);
    end
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    checking = 1'b0;
    patterns = 0;
    checked = 0;
    request = '0;
    size_name = $sformatf("%0d/%0d/%0d", WIDTH, PICKS, SEGMENTS);
    foreach (seen_segment[p, s]) seen_segment[p][s] = 0;
    foreach (seen_granted[p, value]) seen_granted[p][value] = 0;
    foreach (seen_overflow[s, value]) seen_overflow[s][value] = 0;
    if (SEGMENT_W * SEGMENTS != WIDTH) begin
      errors++;
      $error("picker %s: the width is not a whole number of segments", size_name);
    end

    run_directed();
    $display("picker %s: %0d directed patterns", size_name, patterns);
    run_random(cycles);

    // Let the last pattern be checked
    @(negedge clk);
    checking = 1'b0;
    check_outcomes();
    if (checked != patterns) begin
      errors++;
      $error("picker %s: %0d patterns applied but %0d checked", size_name, patterns, checked);
    end
    $display("picker %s: %0d patterns, %0d errors", size_name, patterns, errors);
    done = 1'b1;
  end

endmodule
