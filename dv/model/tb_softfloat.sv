// Model arithmetic against softfloatpy vectors
// verilator lint_off UNUSEDSIGNAL
// Vector fields are read whole and compared in part.
module tb_softfloat;

  import bhr_pkg::*;
  import bhr_model_pkg::*;

  int checked[string];
  int failed [string];

  function automatic void record(string op, logic pass, string text, string detail);
    checked[op]++;
    if (pass) return;
    failed[op]++;
    if (failed[op] <= 5) $error("%s mismatch: %s -> %s", op, text, detail);
  endfunction

  function automatic void expect_fields(int got, int want, string text);
    if (got != want) $fatal(1, "%0d of %0d fields read from: %s", got, want, text);
  endfunction

  function automatic vec3_t vec_from(logic [31:0] x, logic [31:0] y, logic [31:0] z);
    return vec_make(x, y, z);
  endfunction

  // Arithmetic lines
  function automatic void check_arith(string op, string text);
    int mode;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] want;
    logic [31:0] got;
    logic [31:0] want_min;
    logic [31:0] want_max;
    int want_lt;
    int want_le;
    int want_eq;
    int k;
    int g;
    int want_ovf;
    logic overflow;
    case (op)
      "add", "mul": begin
        expect_fields($sscanf(text, "%s %d %h %h %h", op, mode, a, b, want), 5, text);
        got = (op == "add") ? sf_add_rm(a, b, round_mode_e'(mode)) :
            sf_mul_rm(a, b, round_mode_e'(mode));
        record($sformatf("%s%0d", op, mode), got == want, text, $sformatf("%h", got));
      end
      "cmp": begin
        expect_fields(
            $sscanf(
            text, "%s %h %h %d %d %d %h %h", op, a, b, want_lt, want_le, want_eq, want_min, want_max
            ), 8, text);
        record("cmp", (sf_lt(a, b) == want_lt[0]) && (sf_le(a, b) == want_le[0]) && (sf_eq(a, b
               ) == want_eq[0]) && (sf_min(a, b) == want_min) && (sf_max(a, b) == want_max), text,
               $sformatf(
               "%b %b %b %h %h", sf_lt(a, b), sf_le(a, b), sf_eq(a, b), sf_min(a, b), sf_max(a, b)
               ));
      end
      "widen": begin
        expect_fields($sscanf(text, "%s %h %d %h", op, a, k, want), 4, text);
        got = sf_widen(a, k);
        record("widen", got == want, text, $sformatf("%h", got));
      end
      "fix": begin
        expect_fields($sscanf(text, "%s %h %d %h", op, a, g, want), 4, text);
        got = sf_to_fixed(a, g);
        record("to_fixed", got == want, text, $sformatf("%h", got));
      end
      "rcp": begin
        expect_fields($sscanf(text, "%s %h %h %d", op, a, want, want_ovf), 4, text);
        got = sf_rcp_ovf(a, overflow);
        record("rcp", (got == want) && (overflow == want_ovf[0]), text, $sformatf(
               "%h %b", got, overflow));
      end
      default: $fatal(1, "unknown vector: %s", text);
    endcase
  endfunction

  // Ray setup, box, triangle and instance lines
  function automatic void check_geometry(string op, string text);
    logic [31:0] o[3];
    logic [31:0] d[3];
    logic [31:0] tmin;
    logic [31:0] tc;
    logic [31:0] want[9];
    int want_int[4];
    logic [511:0] line;
    logic [7:0] ray_flags;
    logic [7:0] inst_flags;
    box_ray_t box_ray;
    tri_ray_t tri_ray;
    box_hits_t hits;
    tri_res_t tri_res;
    int index[4];
    logic [31:0] entry[4];
    logic [31:0] exit[4];
    logic pass;
    world_ray_t world;
    vec3_t new_org;
    vec3_t new_dir;
    logic [7:0] mask;
    logic enter;
    case (op)
      "setup": begin
        expect_fields($sscanf(
                      text,
                      "%s %h %h %h %h %h %h %h %h %h %d %d %d %d %h %h %h",
                      op,
                      o[0],
                      o[1],
                      o[2],
                      d[0],
                      d[1],
                      d[2],
                      want[0],
                      want[1],
                      want[2],
                      want_int[0],
                      want_int[1],
                      want_int[2],
                      want_int[3],
                      want[3],
                      want[4],
                      want[5]
                      ), 17, text);
        ray_setup(vec_from(o[0], o[1], o[2]), vec_from(d[0], d[1], d[2]), FP_POS_ZERO, 8'h00,
                  INST_NONE, 8'h00, box_ray, tri_ray);
        record("setup", (box_ray.rcp == vec_from(want[0], want[1], want[2]
               )) && (box_ray.rcp_overflow == want_int[0][2:0]) &&
                   (int'(tri_ray.kx) == want_int[1]) && (int'(tri_ray.ky) == want_int[2]) &&
                   (int'(tri_ray.kz) == want_int[3]) && (tri_ray.shear_x == want[3]) &&
                   (tri_ray.shear_y == want[4]) && (tri_ray.shear_z == want[5]),
               text, $sformatf("%h %h", box_ray, tri_ray));
      end
      "box": begin
        expect_fields($sscanf(
                      text,
                      "%s %h %h %h %h %h %h %h %h %h %d %d %h %h %d %h %h %d %h %h %d %h %h",
                      op,
                      line,
                      o[0],
                      o[1],
                      o[2],
                      d[0],
                      d[1],
                      d[2],
                      tmin,
                      tc,
                      want_int[0],
                      index[0],
                      entry[0],
                      exit[0],
                      index[1],
                      entry[1],
                      exit[1],
                      index[2],
                      entry[2],
                      exit[2],
                      index[3],
                      entry[3],
                      exit[3]
                      ), 23, text);
        ray_setup(vec_from(o[0], o[1], o[2]), vec_from(d[0], d[1], d[2]), tmin, 8'h00, INST_NONE,
                  8'h00, box_ray, tri_ray);
        hits = box_test(box_node_t'(line), box_ray, tc);
        pass = hits.count == want_int[0];
        for (int h = 0; h < want_int[0]; h++) begin
          pass &= (hits.index[h] == index[h]) && (hits.entry[h] == entry[h]) &&
              (hits.exit[h] == exit[h]);
        end
        record("box", pass, text, $sformatf(
               "%0d hits, first child %0d entry %h exit %h",
               hits.count,
               hits.index[0],
               hits.entry[0],
               hits.exit[0]
               ));
      end
      "tri": begin
        expect_fields($sscanf(
                      text,
                      "%s %h %h %h %h %h %h %h %h %h %h %h %d %h %h %h %d %d",
                      op,
                      line,
                      o[0],
                      o[1],
                      o[2],
                      d[0],
                      d[1],
                      d[2],
                      tmin,
                      tc,
                      ray_flags,
                      inst_flags,
                      want_int[0],
                      want[0],
                      want[1],
                      want[2],
                      want_int[1],
                      want_int[2]
                      ), 18, text);
        ray_setup(vec_from(o[0], o[1], o[2]), vec_from(d[0], d[1], d[2]), tmin, ray_flags, 32'h1234,
                  inst_flags, box_ray, tri_ray);
        tri_res = tri_test(tri_rec_t'(line), tri_ray, tc);
        pass = (tri_res.hit == want_int[0][0]) && (tri_res.opaque == want_int[2][0]);
        if (tri_res.hit) begin
          pass &= (tri_res.t == want[0]) && (tri_res.u == want[1]) && (tri_res.v == want[2]) &&
              (tri_res.front_face == want_int[1][0]) && (tri_res.inst_id == 32'h1234) &&
              (tri_res.prim_id == line[319:288]);
        end
        record("tri", pass, text, $sformatf(
               "hit %b t %h u %h v %h front %b opaque %b",
               tri_res.hit,
               tri_res.t,
               tri_res.u,
               tri_res.v,
               tri_res.front_face,
               tri_res.opaque
               ));
      end
      "inst": begin
        expect_fields($sscanf(
                      text,
                      "%s %h %h %h %h %h %h %h %h %d %h %h %h %h %h %h",
                      op,
                      line,
                      o[0],
                      o[1],
                      o[2],
                      d[0],
                      d[1],
                      d[2],
                      mask,
                      want_int[0],
                      want[0],
                      want[1],
                      want[2],
                      want[3],
                      want[4],
                      want[5]
                      ), 16, text);
        world = '0;
        world.org = vec_from(o[0], o[1], o[2]);
        world.dir = vec_from(d[0], d[1], d[2]);
        world.mask = mask;
        enter = inst_transform(inst_rec_t'(line), world, new_org, new_dir);
        record("inst", (enter == want_int[0][0]) && (new_org == vec_from(want[0], want[1], want[2]
               )) && (new_dir == vec_from(want[3], want[4], want[5])), text, $sformatf(
               "%b %h %h", enter, new_org, new_dir));
      end
      default: $fatal(1, "unknown vector: %s", text);
    endcase
  endfunction

  // Motion interpolation lines
  function automatic void check_motion(string op, string text);
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] ray_time;
    logic [31:0] want[6];
    logic [31:0] got;
    logic [31:0] o[3];
    logic [31:0] d[3];
    logic [511:0] line0;
    logic [511:0] line1;
    logic [7:0] mask;
    int want_enter;
    world_ray_t world;
    vec3_t new_org;
    vec3_t new_dir;
    logic enter;
    case (op)
      "lerp": begin
        expect_fields($sscanf(text, "%s %h %h %h %h", op, a, b, ray_time, want[0]), 5, text);
        got = motion_element(a, b, motion_time(ray_time));
        record("lerp", got == want[0], text, $sformatf("%h", got));
      end
      "minst": begin
        expect_fields($sscanf(
                      text,
                      "%s %h %h %h %h %h %h %h %h %h %h %d %h %h %h %h %h %h",
                      op,
                      line0,
                      line1,
                      o[0],
                      o[1],
                      o[2],
                      d[0],
                      d[1],
                      d[2],
                      mask,
                      ray_time,
                      want_enter,
                      want[0],
                      want[1],
                      want[2],
                      want[3],
                      want[4],
                      want[5]
                      ), 18, text);
        world = '0;
        world.org = vec_from(o[0], o[1], o[2]);
        world.dir = vec_from(d[0], d[1], d[2]);
        world.mask = mask;
        world.ray_time = ray_time;
        enter = inst_transform(motion_record(inst_rec_t'(line0), inst_rec_t'(line1), ray_time), world,
                               new_org, new_dir);
        record("minst", (enter == want_enter[0]) && (new_org == vec_from(want[0], want[1], want[2]
               )) && (new_dir == vec_from(want[3], want[4], want[5])), text, $sformatf(
               "%b %h %h", enter, new_org, new_dir));
      end
      default: $fatal(1, "unknown vector: %s", text);
    endcase
  endfunction

  // Dequantization and quantized triangle lines
  function automatic void check_quantized(string op, string text);
    logic [31:0] o[3];
    logic [31:0] d[3];
    logic [31:0] org;
    logic [15:0] offset;
    int exponent;
    logic [31:0] want;
    logic [31:0] got;
    logic [511:0] line;
    int index;
    logic [31:0] tmin;
    logic [31:0] tc;
    logic [7:0] ray_flags;
    logic [7:0] inst_flags;
    int want_hit;
    int want_front;
    int want_opaque;
    logic [31:0] want_t[3];
    logic [31:0] want_prim;
    box_ray_t box_ray;
    tri_ray_t tri_ray;
    tri_res_t tri_res;
    logic pass;
    case (op)
      "deq": begin
        expect_fields($sscanf(text, "%s %h %h %d %h", op, org, offset, exponent, want), 5, text);
        got = qtri_deq(org, offset, 8'(exponent));
        record("deq", got == want, text, $sformatf("%h", got));
      end
      "qtri": begin
        expect_fields($sscanf(
                      text,
                      "%s %h %d %h %h %h %h %h %h %h %h %h %h %d %h %h %h %d %d %h",
                      op,
                      line,
                      index,
                      o[0],
                      o[1],
                      o[2],
                      d[0],
                      d[1],
                      d[2],
                      tmin,
                      tc,
                      ray_flags,
                      inst_flags,
                      want_hit,
                      want_t[0],
                      want_t[1],
                      want_t[2],
                      want_front,
                      want_opaque,
                      want_prim
                      ), 20, text);
        ray_setup(vec_from(o[0], o[1], o[2]), vec_from(d[0], d[1], d[2]), tmin, ray_flags, 32'h1234,
                  inst_flags, box_ray, tri_ray);
        tri_res = qtri_test(qtri_line_t'(line), index, tri_ray, tc);
        pass = (tri_res.hit == want_hit[0]) && (tri_res.opaque == want_opaque[0]) &&
            (tri_res.prim_id == want_prim) && (tri_res.inst_id == 32'h1234);
        if (tri_res.hit) begin
          pass &= (tri_res.t == want_t[0]) && (tri_res.u == want_t[1]) &&
              (tri_res.v == want_t[2]) && (tri_res.front_face == want_front[0]);
        end
        record("qtri", pass, text, $sformatf(
               "hit %b t %h u %h v %h front %b opaque %b prim %h",
               tri_res.hit,
               tri_res.t,
               tri_res.u,
               tri_res.v,
               tri_res.front_face,
               tri_res.opaque,
               tri_res.prim_id
               ));
      end
      default: $fatal(1, "unknown vector: %s", text);
    endcase
  endfunction

  // Sort key and bin lines
  function automatic void check_key(string text);
    string op;
    ray_t ray;
    int build;
    logic [31:0] scene_min[3];
    logic [31:0] rcp_ext[3];
    logic [31:0] grid;
    logic [31:0] hash_mask;
    logic [31:0] bin_range;
    logic [31:0] release_word;
    logic [31:0] want_key;
    int want_bin;
    ctx_cfg_t cfg;
    model_key_t key;
    int unsigned bin;
    expect_fields($sscanf(
                  text,
                  "%s %h %d %h %h %h %h %h %h %h %h %h %h %h %d",
                  op,
                  ray,
                  build,
                  scene_min[0],
                  scene_min[1],
                  scene_min[2],
                  rcp_ext[0],
                  rcp_ext[1],
                  rcp_ext[2],
                  grid,
                  hash_mask,
                  bin_range,
                  release_word,
                  want_key,
                  want_bin
                  ), 15, text);
    cfg = cfg_from_regs(
        scene_min[0],
        scene_min[1],
        scene_min[2],
        rcp_ext[0],
        rcp_ext[1],
        rcp_ext[2],
        grid,
        hash_mask,
        bin_range,
        release_word,
        32'h400,
        0,
        0
    );
    key = sort_key(ray, cfg);
    bin = ray_bin(ray, cfg, build_e'(build));
    record("key", key == want_key[MODEL_KEY_W-1:0], text, $sformatf("key %h", key));
    record("bin", bin == want_bin, text, $sformatf("bin %0d", bin));
  endfunction

  // Every significand of [1, 2) against the correctly rounded reciprocal, which the specification
  // says the result is within one ulp of
  task automatic rcp_sweep();
    logic [47:0] quotient;
    logic [47:0] remainder;
    logic [31:0] correct;
    logic [31:0] got;
    int unsigned worst;
    int unsigned distance;
    int unsigned exact;
    worst = 0;
    exact = 0;
    for (int unsigned m = 32'h80_0000; m < 32'h100_0000; m++) begin
      if (m == 32'h80_0000) begin
        correct = FP_ONE;
      end else begin
        quotient  = (48'd1 << 47) / 48'(m);
        remainder = (48'd1 << 47) % 48'(m);
        if ((2 * remainder > 48'(m)) || ((2 * remainder == 48'(m)) && quotient[0])) quotient++;
        correct = {1'b0, 8'd126, quotient[22:0]};
      end
      got = sf_rcp({1'b0, 8'd127, m[22:0]});
      distance = (got > correct) ? got - correct : correct - got;
      if (distance == 0) exact++;
      if (distance > worst) worst = distance;
    end
    $display(
        "tb_softfloat: reciprocal of every significand: %0d of 8388608 correctly rounded, worst %0d ulp",
        exact, worst);
    checked["rcp_sweep"] = 8388608;
    if (worst > 1) begin
      failed["rcp_sweep"] = 8388608 - exact;
      $error("reciprocal further than one ulp from the correctly rounded value");
    end
  endtask

  initial begin
    string path;
    string text;
    string op;
    int fd;
    int lines;
    int total_failed;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "vector file %s cannot be opened", path);
    $display("tb_softfloat: reading %s", path);

    // check every line
    lines = 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      if ((text.len() < 2) || (text[0] == "#")) continue;
      void'($sscanf(text, "%s", op));
      case (op)
        "add", "mul", "cmp", "widen", "fix", "rcp": check_arith(op, text);
        "setup", "box", "tri", "inst": check_geometry(op, text);
        "lerp", "minst": check_motion(op, text);
        "key": check_key(text);
        "deq", "qtri": check_quantized(op, text);
        default: $fatal(1, "unknown vector: %s", text);
      endcase
      lines++;
      if (lines % 20000 == 0) $display("tb_softfloat: %0d vectors", lines);
    end
    $fclose(fd);
    if ($test$plusargs("rcp_sweep")) rcp_sweep();

    // report per operation
    total_failed = 0;
    foreach (checked[name]) begin
      $display("tb_softfloat: %s %0d checked, %0d failed", name, checked[name], failed.exists(name
               ) ? failed[name] : 0);
      if (failed.exists(name)) total_failed += failed[name];
    end
    if (lines == 0) $fatal(1, "no vectors in %s", path);
    if (total_failed != 0)
      $fatal(1, "tb_softfloat: %0d of %0d vectors failed", total_failed, lines);
    $display("tb_softfloat: PASS, %0d vectors", lines);
    $finish;
  end

endmodule
