// FP32 library testbench
module tb_fp;
  import bhr_pkg::*;

  localparam int MAX_REPORTS = 10;
  localparam int NUM_OPS = 5;
  localparam int OP_ADD = 0;
  localparam int OP_MUL = 1;
  localparam int OP_RCP = 2;
  localparam int OP_FIX = 3;
  localparam int OP_WIDEN = 4;
  localparam string OP_NAMES[NUM_OPS] = '{"add", "mul", "rcp", "to_fixed", "widen"};
  localparam string OP_FILES[NUM_OPS] = '{"add.hex", "mul.hex", "rcp.hex", "fix.hex", "widen.hex"};
  localparam int OP_LATENCY[NUM_OPS] = '{FP_ADD_LAT, FP_MUL_LAT, FP_RCP_LAT, FP_FIX_LAT, 0};

  // The second field is the operand b, the bit count or the down flag; extra is the add
  // mode or the reciprocal overflow flag
  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [3:0]  extra;
    logic [31:0] y;
  } vector_t;

  logic clk;

  // Vectors and results per operation
  vector_t vectors[NUM_OPS][$];
  int checked[NUM_OPS];
  int failed[NUM_OPS];
  int mode_count[4];

  // Device inputs and outputs
  fp32_t add_a;
  fp32_t add_b;
  fp32_t add_y[4];
  fp32_t mul_a;
  fp32_t mul_b;
  fp32_t mul_y;
  fp32_t rcp_a;
  fp32_t rcp_y;
  logic rcp_overflow;
  fp32_t fix_a;
  logic [2:0] fix_bits;
  logic [3:0] fix_q;
  fp32_t widen_a;
  logic widen_down;
  fp32_t widen_y;

  // Add in every rounding mode, one adder each
  for (genvar mode = 0; mode < 4; mode++) begin : g_add
    bhr_fp_add u_add (
        .clk(clk),
        .a  (add_a),
        .b  (add_b),
        .rm (round_mode_e'(mode)),
        .y  (add_y[mode])
    );
  end

  bhr_fp_mul u_mul (
      .clk(clk),
      .a  (mul_a),
      .b  (mul_b),
      .y  (mul_y)
  );

  bhr_fp_rcp u_rcp (
      .clk     (clk),
      .a       (rcp_a),
      .y       (rcp_y),
      .overflow(rcp_overflow)
  );

  bhr_fp_to_fixed u_fix (
      .clk (clk),
      .a   (fix_a),
      .bits(fix_bits),
      .q   (fix_q)
  );

  bhr_fp_widen u_widen (
      .a   (widen_a),
      .down(widen_down),
      .y   (widen_y)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Read one vector file, one vector per line in hexadecimal
  task automatic load_vectors(input string dir, input int op);
    int fd;
    int fields;
    int expected_fields;
    vector_t vec;
    string path;

    path = {dir, "/", OP_FILES[op]};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_fp: cannot open %s", path);
    expected_fields = (op == OP_ADD) ? 4 : 3;
    while (!$feof(
        fd
    )) begin
      vec = '{a: '0, b: '0, extra: '0, y: '0};
      case (op)
        OP_ADD:  fields = $fscanf(fd, "%h %h %h %h\n", vec.a, vec.b, vec.extra, vec.y);
        OP_RCP:  fields = $fscanf(fd, "%h %h %h\n", vec.a, vec.y, vec.extra);
        default: fields = $fscanf(fd, "%h %h %h\n", vec.a, vec.b, vec.y);
      endcase
      if (fields == expected_fields) begin
        vectors[op].push_back(vec);
        if (op == OP_ADD) mode_count[vec.extra[1:0]]++;
      end else if (fields > 0) begin
        $fatal(1, "tb_fp: unparsed line in %s after %0d vectors", path, vectors[op].size());
      end
    end
    $fclose(fd);
    if (vectors[op].size() == 0) $fatal(1, "tb_fp: no vectors in %s", path);
    $display("tb_fp: %0d %s vectors from %s", vectors[op].size(), OP_NAMES[op], path);
  endtask

  // Drive vector n of every operation, or hold the inputs once a list runs out
  task automatic drive(input int n);
    if (n < vectors[OP_ADD].size()) begin
      add_a = vectors[OP_ADD][n].a;
      add_b = vectors[OP_ADD][n].b;
    end
    if (n < vectors[OP_MUL].size()) begin
      mul_a = vectors[OP_MUL][n].a;
      mul_b = vectors[OP_MUL][n].b;
    end
    if (n < vectors[OP_RCP].size()) rcp_a = vectors[OP_RCP][n].a;
    if (n < vectors[OP_FIX].size()) begin
      fix_a    = vectors[OP_FIX][n].a;
      fix_bits = vectors[OP_FIX][n].b[2:0];
    end
    if (n < vectors[OP_WIDEN].size()) begin
      widen_a    = vectors[OP_WIDEN][n].a;
      widen_down = vectors[OP_WIDEN][n].b[0];
    end
  endtask

  // The sum comes from the adder of the vector's rounding mode
  function automatic logic [31:0] result_of(input int op, input int index);
    case (op)
      OP_ADD:  return add_y[vectors[OP_ADD][index].extra[1:0]];
      OP_MUL:  return mul_y;
      OP_FIX:  return {28'b0, fix_q};
      default: return widen_y;
    endcase
  endfunction

  // Compare the outputs that belong to the vectors driven LAT cycles ago
  task automatic check(input int n);
    int index;
    logic [31:0] got;
    logic [31:0] expect_y;
    logic mismatch;
    string detail;

    for (int op = 0; op < NUM_OPS; op++) begin
      index = n - OP_LATENCY[op];
      if (index >= 0 && index < vectors[op].size()) begin
        expect_y = vectors[op][index].y;
        if (op == OP_RCP) begin
          got = rcp_y;
          mismatch = (rcp_y !== expect_y) || (rcp_overflow !== vectors[op][index].extra[0]);
          detail = $sformatf(
              "a=%08x: y=%08x overflow=%b, expected y=%08x overflow=%b",
              vectors[op][index].a,
              rcp_y,
              rcp_overflow,
              expect_y,
              vectors[op][index].extra[0]
          );
        end else begin
          got = result_of(op, index);
          mismatch = got !== expect_y;
          if (op == OP_ADD) begin
            detail = $sformatf(
                "a=%08x b=%08x rm=%s: y=%08x, expected %08x",
                vectors[op][index].a,
                vectors[op][index].b,
                round_mode_e'(vectors[op][index].extra[1:0]),
                got,
                expect_y
            );
          end else if (op == OP_MUL) begin
            detail = $sformatf(
                "a=%08x b=%08x: y=%08x, expected %08x",
                vectors[op][index].a,
                vectors[op][index].b,
                got,
                expect_y
            );
          end else if (op == OP_FIX) begin
            detail = $sformatf(
                "a=%08x bits=%0d: q=%0d, expected %0d",
                vectors[op][index].a,
                vectors[op][index].b,
                got,
                expect_y
            );
          end else begin
            detail = $sformatf(
                "a=%08x down=%0d: y=%08x, expected %08x",
                vectors[op][index].a,
                vectors[op][index].b,
                got,
                expect_y
            );
          end
        end
        checked[op]++;
        if (mismatch) begin
          failed[op]++;
          if (failed[op] <= MAX_REPORTS) $error("tb_fp: %s mismatch, %s", OP_NAMES[op], detail);
        end
      end
    end
  endtask

  initial begin
    string dir;
    int cycles;
    int total_failed;

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "tb_fp: no +vectors=DIR given");
    for (int op = 0; op < NUM_OPS; op++) begin
      load_vectors(dir, op);
    end

    $display("tb_fp: add vectors per mode: rne %0d, rtz %0d, rdn %0d, rup %0d", mode_count[0],
             mode_count[1], mode_count[2], mode_count[3]);

    cycles = 0;
    for (int op = 0; op < NUM_OPS; op++) begin
      if (vectors[op].size() + OP_LATENCY[op] > cycles)
        cycles = vectors[op].size() + OP_LATENCY[op];
    end

    // Drive one vector of every operation per cycle and check after the latency
    for (int n = 0; n <= cycles; n++) begin
      @(negedge clk);
      drive(n);
      #1;
      check(n);
      if (n % 20000 == 0) $display("tb_fp: cycle %0d of %0d", n, cycles);
    end

    total_failed = 0;
    for (int op = 0; op < NUM_OPS; op++) begin
      $display("tb_fp: %s checked %0d, failed %0d", OP_NAMES[op], checked[op], failed[op]);
      if (checked[op] != vectors[op].size()) begin
        $error("tb_fp: %s checked %0d of %0d vectors", OP_NAMES[op], checked[op],
               vectors[op].size());
        total_failed++;
      end
      total_failed += failed[op];
    end
    if (total_failed == 0) begin
      $display("tb_fp: PASS");
    end else begin
      $error("tb_fp: FAIL, %0d mismatches", total_failed);
    end
    $finish;
  end

endmodule
