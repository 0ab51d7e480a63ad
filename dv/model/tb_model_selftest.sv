// Reference model self-test
// verilator lint_off UNUSEDSIGNAL
// Records are read whole and used in part.
module tb_model_selftest;

  import bhr_pkg::*;
  import bhr_model_pkg::*;

  localparam real T_TOLERANCE = 1.0e-4;
  localparam real SAME_PRIM_MIN = 0.99;
  localparam int KIND_EDGE = 2;
  localparam int KIND_VERTEX = 3;

  typedef struct {
    logic hit;
    logic [31:0] prim_id;
    logic [31:0] inst_id;
    real t;
    logic front;
    int kind;
  } ref_hit_t;

  int errors;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // Brute-force list written by the scene generator
  function automatic void load_hits(string path, ref ref_hit_t hits[$]);
    int fd;
    int index;
    string text;
    ref_hit_t hit;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "hit list %s cannot be opened", path);
    while ($fgets(
        text, fd
    ) > 0) begin
      if ((text.len() < 2) || (text[0] == "#")) continue;
      if ($sscanf(
              text,
              "%d %d %d %d %f %d %d",
              index,
              hit.hit,
              hit.prim_id,
              hit.inst_id,
              hit.t,
              hit.front,
              hit.kind
          ) != 7) begin
        $fatal(1, "bad line in %s: %s", path, text);
      end
      if (index != hits.size()) $fatal(1, "hit list %s is out of order at ray %0d", path, index);
      hits.push_back(hit);
    end
    $fclose(fd);
  endfunction

  // Float64 slab test of the node's planes, taken without FP32 rounding, and the walk that
  // compares it with the model's box test

  function automatic real plane64(box_node_t node, int child, int axis, logic upper);
    int scale_exp;
    scale_exp = int'(exp_of(node, axis));
    if (scale_exp < -126) scale_exp = -126;
    if (scale_exp > 127) scale_exp = 127;
    return sf_to_real(vec_get(node.org, axis)) +
        real'(plane_of(node.planes[child], axis, upper)) * (2.0 ** scale_exp);
  endfunction

  function automatic logic slab64_range(input box_node_t node, input int child, input vec3_t org,
                                        input vec3_t dir, input fp32_t tmin, input fp32_t tmax,
                                        output real entry, output real exit);
    real lo;
    real hi;
    real o;
    real d;
    real t1;
    real t2;
    entry = sf_to_real(tmin);
    exit  = sf_to_real(tmax);
    for (int axis = 0; axis < 3; axis++) begin
      lo = plane64(node, child, axis, 1'b0);
      hi = plane64(node, child, axis, 1'b1);
      o  = sf_to_real(vec_get(org, axis));
      d  = sf_to_real(vec_get(dir, axis));
      if (d == 0.0) begin
        if ((o < lo) || (o > hi)) return 1'b0;
        continue;
      end
      t1 = (lo - o) / d;
      t2 = (hi - o) / d;
      if (t1 > t2) begin
        entry = (t2 > entry) ? t2 : entry;
        exit  = (t1 < exit) ? t1 : exit;
      end else begin
        entry = (t1 > entry) ? t1 : entry;
        exit  = (t2 < exit) ? t2 : exit;
      end
    end
    return entry <= exit;
  endfunction

  function automatic logic slab64(box_node_t node, int child, vec3_t org, vec3_t dir, fp32_t tmin,
                                  fp32_t tmax);
    real entry;
    real exit;
    return slab64_range(node, child, org, dir, tmin, tmax, entry, exit);
  endfunction

  typedef struct {
    line_ptr_t ptr;
    vec3_t org;
    vec3_t dir;
  } walk_t;

  // Children of every node reached that float64 hits and the model culls
  function automatic int f64_culls(bhr_mem_image mem, ray_t ray, line_ptr_t root,
                                   ref int unsigned tested);
    walk_t work[$];
    walk_t visit;
    box_ray_t box_ray;
    tri_ray_t tri_ray;
    box_node_t node;
    box_hits_t hits;
    logic model_hit[CHILDREN];
    inst_rec_t inst;
    inst_rec_t second;
    world_ray_t world;
    vec3_t inst_org;
    vec3_t inst_dir;
    int culled;

    culled = 0;
    world = '0;
    world.org = ray.org;
    world.dir = ray.dir;
    world.mask = ray.mask;
    work.push_back('{ptr: root, org: ray.org, dir: ray.dir});
    while (work.size() > 0) begin
      visit = work.pop_back();
      node  = box_node_t'(mem.read_ptr(visit.ptr));
      ray_setup(visit.org, visit.dir, ray.tmin, ray.flags, INST_NONE, 8'h00, box_ray, tri_ray);
      hits = box_test(node, box_ray, ray.tmax);
      model_hit = '{default: 1'b0};
      for (int h = 0; h < int'(hits.count); h++) model_hit[hits.index[h]] = 1'b1;

      // compare every testable child
      for (int c = 0; c < CHILDREN; c++) begin
        if (!child_is_testable(node.child[c].kind)) continue;
        tested++;
        if (slab64(node, c, visit.org, visit.dir, ray.tmin, ray.tmax) && !model_hit[c]) begin
          culled++;
          if (culled <= 3) begin
            $display("tb_model_selftest: ray tag %h, node %h child %0d hit in float64 but culled",
                     ray.tag, visit.ptr, c);
          end
        end
      end

      // descend as the model does
      for (int h = 0; h < int'(hits.count); h++) begin
        case (hits.child[h].kind)
          CHILD_BOX: work.push_back('{ptr: hits.child[h].ptr, org: visit.org, dir: visit.dir});
          CHILD_INST: begin
            for (int r = 0; r <= int'(hits.child[h].count_m1); r++) begin
              inst = inst_rec_t'(mem.read_ptr(hits.child[h].ptr + line_ptr_t'(r)));
              if (!inst_transform(inst, world, inst_org, inst_dir)) continue;
              work.push_back('{ptr: inst.blas_root, org: inst_org, dir: inst_dir});
            end
          end
          CHILD_MINST: begin
            for (int r = 0; r <= int'(hits.child[h].count_m1); r++) begin
              inst = inst_rec_t'(mem.read_ptr(hits.child[h].ptr + line_ptr_t'(2 * r)));
              second = inst_rec_t'(mem.read_ptr(hits.child[h].ptr + line_ptr_t'(2 * r + 1)));
              if (!inst_transform(motion_record(inst, second, ray.ray_time), world, inst_org,
                                  inst_dir)) begin
                continue;
              end
              work.push_back('{ptr: inst.blas_root, org: inst_org, dir: inst_dir});
            end
          end
          default:   ;
        endcase
      end
    end
    return culled;
  endfunction

  // Scenes against the float64 brute force

  task automatic run_scene(string dir, int max_rays, int f64_rays, logic use_policy,
                          int unsigned min_motion_rays = 0, logic quantized = 1'b0);
    bhr_scene scene;
    bhr_verdict_policy policy;
    bhr_model_tracer tracer;
    bhr_model_result res;
    ref_hit_t hits[$];
    int unsigned count;
    int unsigned both_hit;
    int unsigned both_miss;
    int unsigned model_only;
    int unsigned ref_only;
    int unsigned same_prim;
    int unsigned compared;
    int unsigned t_outside;
    logic aimed;
    real t_worst;
    real t_model;
    real t_error;
    int unsigned edge_rays;
    int unsigned edge_hits;
    int unsigned front_total;
    int unsigned front_agree;
    int unsigned front_count;
    int unsigned unsafe;
    int unsigned unsupported;
    int unsigned motion_rays;
    longint unsigned motion_records;
    longint unsigned nodes;
    longint unsigned triangles;
    longint unsigned quantized_steps;
    int unsigned quantized_lines;
    int unsigned quantized_rays;
    int unsigned culled;
    int unsigned tested;
    int unsigned offered;
    cand_t cand;
    real fraction;

    scene = new();
    scene.load(dir);
    load_hits({dir, "/hits.txt"}, hits);
    if (hits.size() != scene.rays.size()) begin
      $fatal(1, "%s: %0d rays but %0d brute-force hits", dir, scene.rays.size(), hits.size());
    end
    if (use_policy) policy = new(scene.policy_seed, scene.accept_percent, 0);
    else policy = new();
    tracer = new(scene.mem, policy);
    count  = ((max_rays > 0) && (max_rays < scene.rays.size())) ? max_rays : scene.rays.size();
    $display("tb_model_selftest: %s, %0d lines, tracing %0d of %0d rays", dir, scene.lines, count,
             scene.rays.size());

    {both_hit, both_miss, model_only, ref_only, same_prim, compared, t_outside} = '0;
    {edge_rays, edge_hits, front_total, front_agree, front_count, unsafe, unsupported, culled, tested} = '0;
    {nodes, triangles, offered, motion_rays, motion_records} = '0;
    {quantized_steps, quantized_lines, quantized_rays} = '0;
    t_worst = 0.0;
    for (int i = 0; i < int'(count); i++) begin
      res = tracer.trace(scene.rays[i], scene.tlas_root[ADDR_W-1:LINE_OFFSET_W]);
      nodes += longint'(res.nodes);
      triangles += longint'(res.triangles);
      unsupported += res.unsupported;
      motion_records += longint'(res.motion_records);
      quantized_steps += longint'(res.quantized);
      quantized_lines += res.quant_steps.size();
      if (res.quantized != 0) quantized_rays++;
      if (res.motion_records != 0) motion_rays++;
      if (!res.order_safe) unsafe++;

      // hit or miss against the brute force
      if ((res.status == ST_HIT) && hits[i].hit) both_hit++;
      else if ((res.status == ST_MISS) && !hits[i].hit) both_miss++;
      else if (res.status == ST_HIT) model_only++;
      else ref_only++;
      if (res.status == ST_INVALID) fail($sformatf("%s ray %0d is invalid", dir, i));

      // primitive, distance and facing; a ray aimed at an edge or vertex may take either side
      aimed = (hits[i].kind == KIND_EDGE) || (hits[i].kind == KIND_VERTEX);
      if (!aimed) compared++;
      if ((res.status == ST_HIT) && hits[i].hit && (res.closest.inst_id == hits[i].inst_id) &&
          (aimed || (res.closest.prim_id == hits[i].prim_id))) begin
        if (!aimed) same_prim++;
        t_model = sf_to_real(res.closest.t);
        t_error = abs_real(t_model - hits[i].t) /
            ((abs_real(hits[i].t) > 1.0e-30) ? abs_real(hits[i].t) : 1.0e-30);
        if (t_error > t_worst) t_worst = t_error;
        if (t_error > T_TOLERANCE) begin
          t_outside++;
          if (t_outside <= 3) begin
            $display("tb_model_selftest: ray %0d t %g against %g", i, t_model, hits[i].t);
          end
        end
        if (!aimed) begin
          front_total++;
          front_count += res.closest.front_face;
          if (res.closest.front_face == hits[i].front) front_agree++;
        end
      end else if (!aimed && (hits[i].hit || (res.status == ST_HIT))) begin
        if (compared - same_prim <= 3) begin
          $display(
              "tb_model_selftest: ray %0d model %s prim %0d inst %0d t %g, float64 prim %0d inst %0d t %g",
              i, res.status.name(), res.closest.prim_id, res.closest.inst_id, sf_to_real(
              res.closest.t), hits[i].prim_id, hits[i].inst_id, hits[i].t);
        end
      end

      // watertight edges and vertices
      if (aimed) begin
        edge_rays++;
        if (res.status == ST_HIT) edge_hits++;
        else if (edge_rays - edge_hits <= 3)
          $display("tb_model_selftest: edge or vertex ray %0d missed", i);
      end

      // every candidate the ray may present passes the candidate check, and a changed one fails
      foreach (res.offered[k]) begin
        cand = '0;
        cand.t = res.offered[k].t;
        cand.u = res.offered[k].u;
        cand.v = res.offered[k].v;
        cand.prim_id = res.offered[k].prim_id;
        cand.inst_id = res.offered[k].inst_id;
        cand.tag = scene.rays[i].tag;
        cand.ctx = scene.rays[i].ctx;
        cand.kind = res.offered[k].procedural ? CAND_PROCEDURAL : CAND_TRIANGLE;
        cand.front_face = res.offered[k].front_face;
        cand.slot = SLOT_W'(k);
        offered++;
        if (!res.allows_candidate(cand))
          fail($sformatf("%s ray %0d: own candidate %0d refused", dir, i, k));
        cand.prim_id = cand.prim_id ^ 32'h4000_0000;
        if (res.allows_candidate(cand))
          fail($sformatf("%s ray %0d: changed candidate allowed", dir, i));
      end

      // no child that float64 hits is culled
      if (i < f64_rays)
        culled += f64_culls(scene.mem, scene.rays[i], scene.tlas_root[ADDR_W-1:6], tested);
      if ((i + 1) % 500 == 0) $display("tb_model_selftest: %0d rays", i + 1);
    end

    // report
    fraction = real'(same_prim + both_miss) / real'((compared > 0) ? compared : 1);
    $display("tb_model_selftest: %s results", dir);
    $display("  both hit %0d, both miss %0d, model only %0d, brute force only %0d", both_hit,
             both_miss, model_only, ref_only);
    $display(
        "  same result (primitive and instance, or miss) %0d of %0d rays not aimed at edges (%.2f%%), limit %.0f%%",
        same_prim + both_miss, compared, 100.0 * fraction, 100.0 * SAME_PRIM_MIN);
    $display("  t within %g relative: %0d of %0d, worst %g", T_TOLERANCE,
             same_prim + edge_hits - t_outside, same_prim + edge_hits, t_worst);
    $display(
        "  front_face equals (geometric normal faces the ray origin): %0d of %0d (%0d front, %0d back)",
        front_agree, front_total, front_count, front_total - front_count);
    $display("  edge and vertex rays hit: %0d of %0d", edge_hits, edge_rays);
    $display("  float64 box hits culled by the model: %0d of %0d children of %0d rays", culled,
             tested, (f64_rays < int'(count)) ? f64_rays : count);
    $display("  rays whose closest hit depends on traversal order: %0d", unsafe);
    $display("  nodes %0d, triangles %0d, candidates %0d, unsupported children %0d", nodes,
             triangles, offered, unsupported);
    $display("  motion records %0d, met by %0d rays", motion_records, motion_rays);
    $display("  quantized triangle steps %0d on %0d lines, met by %0d rays", quantized_steps,
             quantized_lines, quantized_rays);

    // verdicts
    if (fraction < SAME_PRIM_MIN) begin
      fail($sformatf("%s: same primitive in %.2f%% of rays", dir, 100.0 * fraction));
    end
    if (t_outside != 0) fail($sformatf("%s: %0d distances outside the tolerance", dir, t_outside));
    if (edge_hits != edge_rays)
      fail($sformatf("%s: %0d edge or vertex rays missed", dir, edge_rays - edge_hits));
    if (culled != 0) fail($sformatf("%s: %0d children hit in float64 were culled", dir, culled));
    if ((front_agree != front_total) && (front_agree != 0)) begin
      fail($sformatf(
           "%s: front_face follows the geometric facing in %0d of %0d hits",
           dir,
           front_agree,
           front_total
           ));
    end
    if (unsupported != 0) fail($sformatf("%s: %0d unsupported children", dir, unsupported));
    if (quantized && (quantized_rays < count / 4))
      fail($sformatf("%s: %0d of %0d rays meet a quantized triangle", dir, quantized_rays, count));
    if (!quantized && (quantized_steps != 0))
      fail($sformatf("%s: %0d quantized steps in a scene without quantized leaves", dir,
                     quantized_steps));
    if (motion_rays < min_motion_rays)
      fail($sformatf("%s: %0d rays meet a motion record, expected at least %0d", dir, motion_rays,
                     min_motion_rays));
  endtask

  // Children at the top of the FP32 range that float64 hits

  typedef struct {
    string name;
    logic [31:0] node_org_x;
    logic [7:0] exp_x;
    logic [7:0] lo_x;
    logic [7:0] hi_x;
    logic [31:0] org_x;
    logic [31:0] dir_x;
    logic [31:0] tc;
  } top_case_t;

  // One child, x planes as given, y and z planes 0 to 2 around a ray origin at 1 with zero
  // direction
  function automatic box_node_t top_node(top_case_t test);
    logic [511:0] line;
    line = '0;
    line[31:0] = test.node_org_x;
    line[12*8+:8] = test.exp_x;
    line[16*8+:8] = test.lo_x;
    line[17*8+:8] = test.hi_x;
    line[19*8+:8] = 8'd2;
    line[21*8+:8] = 8'd2;
    line[40*8+:40] = {3'd0, CHILD_BOX, 34'h1};
    return box_node_t'(line);
  endfunction

  task automatic check_top_range();
    top_case_t tests[4];
    box_node_t node;
    box_ray_t box_ray;
    tri_ray_t tri_ray;
    box_hits_t hits;
    vec3_t org;
    vec3_t dir;
    real entry64;
    real exit64;
    logic hit64;

    // x planes: the lower offset 255 x 2^127 overflows; a lower plane 2^127 whose distance from
    // -FP_MAX overflows; a product that rounds past FP_MAX although its distance is below it; a
    // denormal reciprocal whose error exceeds four ulps of the distance
    tests[0] = '{"lower offset overflow", 32'h0, 8'd127, 8'd255, 8'd255, 32'h0, 32'h7180_0000,
                 32'h60ad_78ec};
    tests[1] = '{"far plane", 32'h7f00_0000, 8'd127, 8'd0, 8'd1, 32'hff7f_ffff, 32'h7b80_0000,
                 32'h447a_0000};
    tests[2] = '{"product overflow", 32'h7f48_472d, 8'd0, 8'd0, 8'd0, 32'h0, 32'h3f48_472e,
                 FP_MAX};
    tests[3] = '{"denormal reciprocal", 32'h0, 8'd100, 8'd252, 8'd252, 32'h0, 32'h7f7c_ff3c,
                 FP_POS_INF};

    foreach (tests[i]) begin
      node = top_node(tests[i]);
      org  = vec_make(tests[i].org_x, FP_ONE, FP_ONE);
      dir  = vec_make(tests[i].dir_x, FP_POS_ZERO, FP_POS_ZERO);
      ray_setup(org, dir, FP_POS_ZERO, 8'h00, INST_NONE, 8'h00, box_ray, tri_ray);
      hits  = box_test(node, box_ray, tests[i].tc);
      hit64 = slab64_range(node, 0, org, dir, FP_POS_ZERO, tests[i].tc, entry64, exit64);
      if (!hit64) fail($sformatf("%s: float64 misses the child", tests[i].name));
      if (hits.count != 1) begin
        fail($sformatf("%s: child hit in float64 [%g, %g] was culled", tests[i].name, entry64,
                       exit64));
        continue;
      end
      $display("tb_model_selftest: %s, float64 [%g, %g], model [%g, %g]", tests[i].name, entry64,
               exit64, sf_to_real(hits.entry[0]), sf_to_real(hits.exit[0]));

      // check that the model's interval contains the float64 one
      if ((sf_to_real(hits.entry[0]) > entry64) || (sf_to_real(hits.exit[0]) < exit64))
        fail($sformatf("%s: model interval does not contain the float64 one", tests[i].name));
    end

    // check the outward rounding of overflowed offsets
    node = top_node(tests[0]);
    if ((box_plane(node, 0, 0, 1'b0) != FP_MAX) || (box_plane(node, 0, 0, 1'b1) != FP_POS_INF))
      fail("offsets of 255 x 2^127 do not give FP_MAX below and infinity above");

    // check that the denormal case needs more than four ulps
    node = top_node(tests[3]);
    org  = vec_make(tests[3].org_x, FP_ONE, FP_ONE);
    dir  = vec_make(tests[3].dir_x, FP_POS_ZERO, FP_POS_ZERO);
    ray_setup(org, dir, FP_POS_ZERO, 8'h00, INST_NONE, 8'h00, box_ray, tri_ray);
    hits = box_test(node, box_ray, FP_POS_INF);
    void'(slab64_range(node, 0, org, dir, FP_POS_ZERO, FP_POS_INF, entry64, exit64));
    if ((hits.count != 1) || !(sf_to_real(sf_widen(hits.exit[0], -12)) < exit64))
      fail("denormal reciprocal: float64 distance within four ulps of the product");
  endtask

  // Results that end early, and the check of a returned result

  task automatic check_allows(string dir);
    bhr_scene scene;
    bhr_model_tracer tracer;
    bhr_model_result res;
    ray_t ray;
    hit_t hit;
    string why;
    int unsigned early;
    int unsigned checked;

    scene = new();
    scene.load(dir);
    tracer = new(scene.mem);
    {early, checked} = '0;
    for (int i = 0; i < 200; i++) begin
      ray = scene.rays[i];

      // the exact result passes, a changed one fails
      res = tracer.trace(ray, scene.tlas_root[ADDR_W-1:LINE_OFFSET_W]);
      hit = res.expected(1'b0);
      if (!res.allows(hit, why)) fail($sformatf("ray %0d: own result refused: %s", i, why));
      hit.t = hit.t + 1;
      if (res.allows(hit, why) && res.order_safe) fail($sformatf("ray %0d: changed t allowed", i));

      // with TERMINATE_ON_FIRST_HIT every accepted hit is allowed, and no other
      ray.flags[RAY_FLAG_TERMINATE_FIRST] = 1'b1;
      res = tracer.trace(ray, scene.tlas_root[ADDR_W-1:LINE_OFFSET_W]);
      if (res.ends_early) early++;
      foreach (res.accepted[k]) begin
        hit = res.expected(1'b0);
        hit.t = res.accepted[k].t;
        hit.u = res.accepted[k].u;
        hit.v = res.accepted[k].v;
        hit.prim_id = res.accepted[k].prim_id;
        hit.inst_id = res.accepted[k].inst_id;
        hit.front_face = res.accepted[k].front_face;
        checked++;
        if (!res.allows(hit, why))
          fail($sformatf("ray %0d: accepted hit %0d refused: %s", i, k, why));
      end
      hit.prim_id = hit.prim_id ^ 32'h8000_0000;
      if (res.allows(hit, why)) fail($sformatf("ray %0d: invented hit allowed", i));
      hit = res.expected(1'b0);
      hit.status = ST_MISS;
      if ((res.accepted.size() > 0) && res.allows(hit, why))
        fail($sformatf("ray %0d: miss allowed", i));
    end
    $display("tb_model_selftest: result check, %0d rays ending early, %0d accepted hits allowed",
             early, checked);
    if (early == 0) fail("no ray of the edge scene has more than one accepted hit");
  endtask

  // A closer hit that may be culled makes the farther hit a legal result
  function automatic hit_t hit_of(bhr_model_result res, model_hit_t found);
    hit_t hit;
    hit = res.expected(1'b0);
    hit.t = found.t;
    hit.u = found.u;
    hit.v = found.v;
    hit.prim_id = found.prim_id;
    hit.inst_id = found.inst_id;
    hit.front_face = found.front_face;
    return hit;
  endfunction

  task automatic check_culled_hits();
    bhr_model_result res;
    model_hit_t near;
    model_hit_t far;
    model_hit_t other;
    string why;

    res = new();
    res.ray = '0;
    res.ray.tag = 16'h0042;
    res.status = ST_HIT;
    near = '{
        t: FP_ONE,
        u: FP_POS_ZERO,
        v: FP_POS_ZERO,
        prim_id: 1,
        inst_id: INST_NONE,
        front_face: 1'b1,
        procedural: 1'b1,
        terminate: 1'b0,
        path_entry: sf_from_real(0.5)
    };
    far = near;
    far.t = FP_TWO;
    far.prim_id = 2;
    other = far;
    other.prim_id = 3;
    res.accepted = '{near, far};
    res.closest = near;
    res.ends_early = 1'b0;

    // the closer hit sits in a box entered at 0.5, so it is always found
    res.order_safe = 1'b1;
    if (res.allows(hit_of(res, far), why))
      fail("farther hit allowed when the closer one is always found");
    if (!res.allows(hit_of(res, near), why)) fail($sformatf("closest hit refused: %s", why));

    // entered at 3.0, the closer hit is culled once the farther one at 2.0 is found
    near.path_entry = sf_from_real(3.0);
    res.accepted = '{near, far};
    res.closest = near;
    res.order_safe = 1'b0;
    if (!res.allows(hit_of(res, far), why)) fail($sformatf("farther hit refused: %s", why));
    if (!res.allows(hit_of(res, near), why)) fail($sformatf("closest hit refused: %s", why));
    if (res.allows(hit_of(res, other), why)) fail("hit that was never accepted allowed");
  endtask

  // Packet membership

  function automatic ray_t random_ray(logic [CTX_W-1:0] ctx, logic [TAG_W-1:0] tag);
    ray_t ray;
    ray = '0;
    ray.org = vec_make(
        sf_from_real(
            ($urandom % 1000) / 1000.0
        ),
        sf_from_real(
            ($urandom % 1000) / 1000.0
        ),
        sf_from_real(
            ($urandom % 1000) / 1000.0)
    );
    ray.dir = vec_make(sf_from_real(($urandom % 2001) / 1000.0 - 1.0), sf_from_real(-0.5), FP_ONE);
    ray.tmax = FP_POS_INF;
    ray.tag = tag;
    ray.ctx = ctx;
    ray.user = RAY_USER_W'({$urandom, $urandom, $urandom});
    return ray;
  endfunction

  task automatic check_packets();
    bhr_packet_checker packets;
    ctx_cfg_t cfg;
    ray_t rays[$];
    ray_t packet_rays[$];
    ray_t bad[$];
    ray_t bin_rays[int][$];
    int bin;
    int busiest;
    string why;
    int unsigned legal;

    packets = new(BUILD_FULL);
    cfg = cfg_reset();

    // arrivals of two contexts under epoch 0, one invalid ray
    for (int i = 0; i < 300; i++) begin
      rays.push_back(random_ray(CTX_W'(i % 2), TAG_W'(i)));
      bin = packets.arrive(rays[i], 1'b0, cfg);
      if ((bin < 0) || (bin >= NUM_BINS_FULL)) fail($sformatf("ray %0d got bin %0d", i, bin));
      if (rays[i].ctx == 0) bin_rays[bin].push_back(rays[i]);
    end
    rays[0].dir = '0;
    if (packets.arrive(rays[0], 1'b0, cfg) != -1) fail("invalid ray given a bin");

    // busiest bin of context 0
    busiest = -1;
    foreach (bin_rays[b])
      if ((busiest < 0) || (bin_rays[b].size() > bin_rays[busiest].size())) busiest = b;
    if (bin_rays[busiest].size() < 4) $fatal(1, "bins too sparse for the packet check");

    // illegal packets are refused and leave the lists as they were
    bad = '{bin_rays[busiest][1], bin_rays[busiest][0]};
    if (packets.check(0, 1'b0, busiest, bad, why)) fail("packet out of arrival order accepted");
    bad = '{bin_rays[busiest][0], random_ray(1, 16'hffff)};
    if (packets.check(0, 1'b0, busiest, bad, why)) fail("packet mixing contexts accepted");
    bad = '{bin_rays[busiest][0]};
    if (packets.check(0, 1'b1, busiest, bad, why)) fail("packet of the wrong epoch accepted");
    if (packets.check(0, 1'b0, (busiest + 1) % NUM_BINS_FULL, bad, why))
      fail("packet of the wrong bin accepted");
    bad.delete();
    if (packets.check(0, 1'b0, busiest, bad, why)) fail("empty packet accepted");
    bad = '{bin_rays[busiest][1]};
    if (packets.check(0, 1'b0, busiest, bad, why)) fail("packet skipping a ray accepted");
    bad = '{bin_rays[busiest][0], bin_rays[busiest][1]};
    if (packets.check(0, 1'b0, busiest, bad, why, 3)) fail("packet of the wrong size accepted");

    // an aborted ray leaves its list without a packet
    if (!packets.drop(0, bin_rays[busiest][0].tag)) fail("drop did not find the ray");
    void'(bin_rays[busiest].pop_front());

    // legal packets of at most 16 rays empty every list of context 0
    legal = 0;
    foreach (bin_rays[b]) begin
      while (bin_rays[b].size() > 0) begin
        packet_rays.delete();
        while ((packet_rays.size() < 5) && (bin_rays[b].size() > 0)) begin
          packet_rays.push_back(bin_rays[b].pop_front());
        end
        if (!packets.check(0, 1'b0, b, packet_rays, why))
          fail($sformatf("legal packet refused: %s", why));
        legal++;
      end
    end
    if (packets.waiting() != 150)
      fail($sformatf("%0d rays left, expected the 150 of context 1", packets.waiting()));
    $display("tb_model_selftest: packet check, %0d legal packets passed, 7 illegal ones refused",
             legal);
  endtask

  // Queue occupancy against a simulation of the same queue

  task automatic check_markov();
    int unsigned sizes[4] = '{8, 16, 4, 32};
    real arrivals[4] = '{0.3, 0.5, 0.9, 0.6};
    real blockings[4] = '{0.5, 0.45, 0.2, 0.5};
    queue_estimate_t estimate;
    int unsigned depth;
    longint unsigned sum;
    int unsigned cycles;
    logic arrive;
    logic serve;
    real measured;

    cycles = 400000;
    for (int c = 0; c < 4; c++) begin
      estimate = markov_queue(sizes[c], arrivals[c], blockings[c]);

      // arrivals are refused at a full queue, and a cell that finds it empty may leave at once
      depth = 0;
      sum = 0;
      for (int cycle = 0; cycle < int'(cycles); cycle++) begin
        arrive = ($urandom % 1000000) < int'(arrivals[c] * 1000000.0);
        serve  = ($urandom % 1000000) >= int'(blockings[c] * 1000000.0);
        if (depth == sizes[c]) arrive = 1'b0;
        if (depth == 0) depth = (arrive && !serve) ? 1 : 0;
        else depth = depth + int'(arrive) - int'(serve);
        sum += longint'(depth);
      end
      measured = real'(sum) / real'(cycles);
      $display(
          "tb_model_selftest: queue of %0d, p %.2f, q %.2f: predicted mean %.3f, simulated %.3f, loss %.4f",
          sizes[c], arrivals[c], blockings[c], estimate.mean, measured, estimate.loss);
      if (abs_real(measured - estimate.mean) > 0.05 + 0.05 * estimate.mean) begin
        fail($sformatf(
             "queue of %0d: predicted %.3f, simulated %.3f", sizes[c], estimate.mean, measured));
      end
    end
  endtask


  // Ray time and motion instances

  localparam line_ptr_t MOTION_ROOT = 34'h100;
  localparam line_ptr_t STATIC_ROOT = 34'h110;
  localparam line_ptr_t MOTION_RECORDS = 34'h200;
  localparam line_ptr_t STATIC_RECORD = 34'h210;
  localparam line_ptr_t BLAS_ROOT = 34'h300;
  localparam line_ptr_t TRIANGLE = 34'h400;
  localparam line_ptr_t NESTED = 34'h500;
  localparam logic [31:0] PRIM_ID = 32'd42;

  // One node whose four children all span [-16, 2024] on every axis
  function automatic line_t wide_node(child_kind_e kinds[CHILDREN], line_ptr_t ptrs[CHILDREN],
                                      logic [2:0] counts[CHILDREN]);
    line_t line;
    line = '0;
    for (int axis = 0; axis < 3; axis++) begin
      line[32*axis+:32] = 32'hc180_0000;
      line[8*(12+axis)+:8] = 8'd3;
    end
    for (int c = 0; c < CHILDREN; c++) begin
      for (int p = 0; p < 3; p++) line[8*(16+6*c+2*p+1)+:8] = 8'd255;
      line[8*(40+5*c)+:40] = {counts[c], kinds[c], ptrs[c]};
    end
    return line;
  endfunction

  // Instance line: identity matrix moved by shift_x, then the record fields
  function automatic line_t instance_line(fp32_t shift_x, logic [31:0] inst_id, logic [7:0] mask);
    line_t line;
    line = '0;
    line[32*0+:32] = FP_ONE;
    line[32*5+:32] = FP_ONE;
    line[32*10+:32] = FP_ONE;
    line[32*3+:32] = shift_x;
    line[8*48+:34] = BLAS_ROOT;
    line[8*56+:32] = inst_id;
    line[8*60+:8] = mask;
    return line;
  endfunction

  function automatic bhr_mem_image motion_scene();
    bhr_mem_image mem;
    line_t line;
    mem = new();

    // TLAS roots: two motion records, or one static record
    mem.write_line({MOTION_ROOT, 6'b0}, wide_node('{CHILD_MINST, CHILD_EMPTY, CHILD_EMPTY, CHILD_EMPTY},
                                                  '{MOTION_RECORDS, 0, 0, 0}, '{3'd1, 0, 0, 0}));
    mem.write_line({STATIC_ROOT, 6'b0}, wide_node('{CHILD_INST, CHILD_EMPTY, CHILD_EMPTY, CHILD_EMPTY},
                                                  '{STATIC_RECORD, 0, 0, 0}, '{3'd0, 0, 0, 0}));

    // record 0 moves by -4 in x over the frame, record 1 stands still behind mask bit 1
    mem.write_line({MOTION_RECORDS, 6'b0}, instance_line(FP_POS_ZERO, 32'd7, 8'h01));
    line = instance_line(sf_from_real(-4.0), 32'hdead_beef, 8'h00);
    line[511:384] = {$urandom, $urandom, $urandom, $urandom};
    mem.write_line({MOTION_RECORDS + 34'd1, 6'b0}, line);
    mem.write_line({MOTION_RECORDS + 34'd2, 6'b0}, instance_line(FP_POS_ZERO, 32'd8, 8'h02));
    mem.write_line({MOTION_RECORDS + 34'd3, 6'b0}, instance_line(FP_POS_ZERO, 32'd0, 8'h00));
    mem.write_line({STATIC_RECORD, 6'b0}, instance_line(FP_POS_ZERO, 32'd9, 8'h01));

    // BLAS: one triangle across x = 0 at z = 5, and a nested motion child that must stay empty
    mem.write_line({BLAS_ROOT, 6'b0}, wide_node('{CHILD_TRI, CHILD_MINST, CHILD_EMPTY, CHILD_EMPTY},
                                                '{TRIANGLE, NESTED, 0, 0}, '{3'd0, 3'd0, 0, 0}));
    line = '0;
    line[0+:96] = {sf_from_real(5.0), sf_from_real(-1.0), sf_from_real(-1.0)};
    line[96+:96] = {sf_from_real(5.0), sf_from_real(-1.0), FP_ONE};
    line[192+:96] = {sf_from_real(5.0), FP_ONE, FP_POS_ZERO};
    line[8*36+:32] = PRIM_ID;
    line[8*40] = 1'b1;
    mem.write_line({TRIANGLE, 6'b0}, line);
    mem.write_line({NESTED, 6'b0}, instance_line(FP_POS_ZERO, 32'd10, 8'hff));
    mem.write_line({NESTED + 34'd1, 6'b0}, instance_line(FP_POS_ZERO, 32'd10, 8'hff));
    return mem;
  endfunction

  function automatic ray_t motion_ray(real org_x, fp32_t ray_time, logic [7:0] mask);
    ray_t ray;
    ray = '0;
    ray.org = vec_make(sf_from_real(org_x), FP_POS_ZERO, FP_POS_ZERO);
    ray.dir = vec_make(FP_POS_ZERO, FP_POS_ZERO, FP_ONE);
    ray.tmax = FP_POS_INF;
    ray.mask = mask;
    ray.ray_time = ray_time;
    ray.tag = 16'h0777;
    return ray;
  endfunction

  typedef struct {
    string name;
    real org_x;
    fp32_t ray_time;
    logic hit;
  } motion_case_t;

  task automatic check_time_rules();
    ray_t ray;
    bhr_packet_checker full_packets;
    bhr_packet_checker sort_packets;
    fp32_t valid_times[6] = '{FP_POS_INF, FP_NEG_INF, FP_NEG_ZERO, 32'h4000_0000, 32'h0000_0001,
                              32'h7f7f_ffff};
    fp32_t nan_times[3] = '{FP_QNAN, 32'h7f80_0001, 32'hffff_ffff};
    fp32_t time_in[10] = '{FP_NEG_ZERO, FP_NEG_INF, 32'h8000_0001, 32'hbf80_0000, 32'h4000_0000,
                           FP_POS_INF, 32'h3f80_0001, 32'h3f7f_ffff, 32'h0000_0001, FP_POS_ZERO};
    fp32_t time_out[10] = '{FP_POS_ZERO, FP_POS_ZERO, FP_POS_ZERO, FP_POS_ZERO, FP_ONE, FP_ONE,
                            FP_ONE, 32'h3f7f_ffff, 32'h0000_0001, FP_POS_ZERO};
    fp32_t element;

    // NaN times are invalid in the full build only
    full_packets = new(BUILD_FULL);
    sort_packets = new(BUILD_SORT);
    foreach (nan_times[i]) begin
      ray = motion_ray(0.0, nan_times[i], 8'h01);
      if (ray_is_valid(ray)) fail($sformatf("time %h: ray valid in the full build", nan_times[i]));
      if (!ray_is_valid(ray, BUILD_SORT))
        fail($sformatf("time %h: user bits make the ray invalid in the sort-only build", nan_times[i]));
      if (full_packets.arrive(ray, 1'b0, cfg_reset()) != -1)
        fail($sformatf("time %h: full build gives a bin", nan_times[i]));
      if (sort_packets.arrive(ray, 1'b0, cfg_reset()) < 0)
        fail($sformatf("time %h: sort-only build gives no bin", nan_times[i]));
    end
    foreach (valid_times[i]) begin
      ray = motion_ray(0.0, valid_times[i], 8'h01);
      if (!ray_is_valid(ray)) fail($sformatf("time %h: ray invalid", valid_times[i]));
    end

    // clamping
    foreach (time_in[i]) begin
      if (motion_time(time_in[i]) != time_out[i])
        fail($sformatf("time %h clamps to %h, expected %h", time_in[i], motion_time(time_in[i]),
                       time_out[i]));
    end

    // the ends select, the inside computes
    element = motion_element(FP_NEG_ZERO, FP_ONE, motion_time(FP_POS_ZERO));
    if (element != FP_NEG_ZERO) fail($sformatf("-0 at t = 0 gives %h", element));
    element = motion_element(FP_NEG_ZERO, FP_ONE, motion_time(FP_NEG_ZERO));
    if (element != FP_NEG_ZERO) fail($sformatf("-0 at t = -0 gives %h", element));
    element = motion_element(FP_ONE, FP_NEG_ZERO, motion_time(FP_POS_INF));
    if (element != FP_NEG_ZERO) fail($sformatf("-0 at t = +inf gives %h", element));
    element = motion_element(FP_NEG_ZERO, FP_POS_ZERO, motion_time(32'h0000_0001));
    if (element != FP_POS_ZERO) fail($sformatf("-0 and +0 just above t = 0 give %h", element));
    element = motion_element(FP_TWO, FP_POS_INF, motion_time(FP_POS_ZERO));
    if (element != FP_TWO) fail($sformatf("2 and +inf at t = 0 give %h", element));
    element = motion_element(32'hffc0_0001, FP_TWO, motion_time(FP_ONE));
    if (element != FP_TWO) fail($sformatf("NaN and 2 at t = 1 give %h", element));
    element = motion_element(FP_POS_INF, FP_NEG_INF, motion_time(32'h3f00_0000));
    if (!sf_is_nan(element)) fail($sformatf("+inf and -inf at t = 0.5 give %h", element));
    element = motion_element(32'h4040_0000, 32'h4040_0000, sf_from_real(0.1));
    if (element != 32'h403f_ffff) fail($sformatf("3.0 and 3.0 at t = 0.1 give %h", element));
    $display("tb_model_selftest: time checks, clamping and interpolation ends checked");
  endtask

  task automatic check_motion();
    bhr_mem_image mem;
    bhr_model_tracer tracer;
    bhr_model_result res;
    bhr_model_result first;
    motion_case_t cases[12];
    line_ptr_t want_lines[$];
    line_ptr_t want_unread[$];
    fp32_t static_times[4] = '{FP_POS_ZERO, 32'h3f00_0000, FP_POS_INF, FP_NEG_INF};
    real t_hit;
    ray_t ray;

    mem = motion_scene();
    tracer = new(mem);

    // hits that follow the time: record 0 brings x = 0 under the ray at t = (org_x) / 4
    cases = '{
        '{"x 0 at t 0", 0.0, FP_POS_ZERO, 1'b1},
        '{"x 0 at t -0", 0.0, FP_NEG_ZERO, 1'b1},
        '{"x 0 at t -3", 0.0, 32'hc040_0000, 1'b1},
        '{"x 0 at t 1", 0.0, FP_ONE, 1'b0},
        '{"x 2 at t 0", 2.0, FP_POS_ZERO, 1'b0},
        '{"x 2 at t 0.5", 2.0, 32'h3f00_0000, 1'b1},
        '{"x 2 at t 1", 2.0, FP_ONE, 1'b0},
        '{"x 4 at t 1", 4.0, FP_ONE, 1'b1},
        '{"x 4 at t +inf", 4.0, FP_POS_INF, 1'b1},
        '{"x 4 at t 2", 4.0, 32'h4000_0000, 1'b1},
        '{"x 4 just below t 1", 4.0, 32'h3f7f_ffff, 1'b1},
        '{"x 4 at t 0", 4.0, FP_POS_ZERO, 1'b0}
    };
    foreach (cases[i]) begin
      res = tracer.trace(motion_ray(cases[i].org_x, cases[i].ray_time, 8'h01), MOTION_ROOT);
      t_hit = sf_to_real(res.closest.t);
      if (cases[i].hit && ((res.status != ST_HIT) || (res.closest.prim_id != PRIM_ID) ||
                           (res.closest.inst_id != 32'd7) || (t_hit < 4.9999) || (t_hit > 5.0001))) begin
        fail($sformatf("%s: %s prim %0d inst %0d t %g, expected a hit on prim 42 of instance 7 at 5",
                       cases[i].name, res.status.name(), res.closest.prim_id, res.closest.inst_id, t_hit));
      end
      if (!cases[i].hit && (res.status != ST_MISS))
        fail($sformatf("%s: %s, expected a miss", cases[i].name, res.status.name()));
      if ((res.motion_records != 2) || (res.unsupported != 1))
        fail($sformatf("%s: %0d motion records, %0d nested children", cases[i].name,
                       res.motion_records, res.unsupported));
    end

    // lines read and never read, for each mask
    for (int mask_case = 0; mask_case < 3; mask_case++) begin
      ray = motion_ray(0.0, FP_POS_ZERO, (mask_case == 0) ? 8'h01 : ((mask_case == 1) ? 8'h03 : 8'h04));
      res = tracer.trace(ray, MOTION_ROOT);
      case (mask_case)
        0: begin
          want_lines = '{MOTION_ROOT, MOTION_RECORDS, MOTION_RECORDS + 1, MOTION_RECORDS + 2, BLAS_ROOT,
                         TRIANGLE};
          want_unread = '{MOTION_RECORDS + 3};
        end
        1: begin
          want_lines = '{MOTION_ROOT, MOTION_RECORDS, MOTION_RECORDS + 1, MOTION_RECORDS + 2,
                         MOTION_RECORDS + 3, BLAS_ROOT, TRIANGLE};
          want_unread.delete();
        end
        default: begin
          want_lines = '{MOTION_ROOT, MOTION_RECORDS, MOTION_RECORDS + 2};
          want_unread = '{MOTION_RECORDS + 1, MOTION_RECORDS + 3};
        end
      endcase
      if (res.lines.size() != want_lines.size())
        fail($sformatf("mask %h: %0d lines recorded, expected %0d", ray.mask, res.lines.size(),
                       want_lines.size()));
      foreach (want_lines[i]) begin
        if (!res.lines.exists(want_lines[i]))
          fail($sformatf("mask %h: line %h not recorded", ray.mask, want_lines[i]));
      end
      if (res.unread.size() != want_unread.size())
        fail($sformatf("mask %h: %0d unread lines, expected %0d", ray.mask, res.unread.size(),
                       want_unread.size()));
      foreach (want_unread[i]) begin
        if (!res.unread.exists(want_unread[i]))
          fail($sformatf("mask %h: line %h not marked unread", ray.mask, want_unread[i]));
      end

      // both records hit at the same t, and the lower instance index wins
      if ((mask_case == 1) && ((res.accepted.size() != 2) || (res.closest.inst_id != 32'd7)))
        fail($sformatf("mask 03: %0d hits, closest instance %0d", res.accepted.size(),
                       res.closest.inst_id));
      if ((mask_case == 2) && (res.status != ST_MISS)) fail("mask 04: hit without an instance");
    end

    // a NaN time ends the ray as invalid before any read
    res = tracer.trace(motion_ray(0.0, FP_QNAN, 8'h01), MOTION_ROOT);
    if ((res.status != ST_INVALID) || (res.lines.size() != 0))
      fail($sformatf("NaN time: %s with %0d lines", res.status.name(), res.lines.size()));

    // a static instance ignores the time
    first = tracer.trace(motion_ray(0.0, FP_POS_ZERO, 8'h01), STATIC_ROOT);
    foreach (static_times[i]) begin
      res = tracer.trace(motion_ray(0.0, static_times[i], 8'h01), STATIC_ROOT);
      if ((res.expected(1'b0) != first.expected(1'b0)) || (res.lines.size() != first.lines.size()) ||
          (res.status != ST_HIT) || (res.motion_records != 0))
        fail($sformatf("static instance at time %h: %s", static_times[i], res.status.name()));
    end
    $display("tb_model_selftest: motion scene, %0d timed rays, three masks and a static instance checked",
             $size(cases));
  endtask

  // Quantized triangle lines

  typedef struct {
    fp32_t org;
    logic [15:0] offset;
    int exponent;
    fp32_t want;
  } deq_case_t;

  // Values from softfloatpy: rounding of the sum, denormal scales, overflow, infinities and NaN
  task automatic check_dequantize();
    deq_case_t cases[25];
    fp32_t got;
    cases = '{
        '{32'h3f800000, 16'd3, -1, 32'h40200000},
        '{32'h00000000, 16'd1, -128, 32'h00200000},
        '{32'h00000000, 16'd3, -128, 32'h00600000},
        '{32'h00000000, 16'd1, -127, 32'h00400000},
        '{32'h00000000, 16'd1, -126, 32'h00800000},
        '{32'h00000000, 16'd65535, -128, 32'h077fff00},
        '{32'h3f800000, 16'd1, -30, 32'h3f800000},
        '{32'h3f800000, 16'd1, -24, 32'h3f800000},
        '{32'h3f800000, 16'd3, -24, 32'h3f800002},
        '{32'h00000000, 16'd2, 127, 32'h7f800000},
        '{32'hff7fffff, 16'd65535, 127, 32'h7f800000},
        '{32'hff800000, 16'd0, 0, 32'hff800000},
        '{32'h7f800000, 16'd65535, 127, 32'h7f800000},
        '{32'hff800000, 16'd2, 127, 32'h7fc00000},
        '{32'h7f800001, 16'd1, 0, 32'h7fc00000},
        '{32'h80000000, 16'd0, 5, 32'h00000000},
        '{32'h80000000, 16'd1, -128, 32'h00200000},
        '{32'h80000001, 16'd1, -128, 32'h001fffff},
        '{32'hc0000000, 16'd65535, -15, 32'hb8000000},
        '{32'h7f7fffff, 16'd1, 104, 32'h7f800000},
        '{32'h7f7fffff, 16'd1, 103, 32'h7f800000},
        '{32'h7f7fffff, 16'd1, 102, 32'h7f7fffff},
        '{32'h00000000, 16'd1, 127, 32'h7f000000},
        '{32'hbf800000, 16'd0, -128, 32'hbf800000},
        '{32'h00000001, 16'd65535, -128, 32'h077fff00}
    };
    foreach (cases[i]) begin
      got = qtri_deq(cases[i].org, cases[i].offset, 8'(cases[i].exponent));
      if (got != cases[i].want)
        fail($sformatf("deq(%h, %0d, %0d) gives %h, expected %h", cases[i].org, cases[i].offset,
                       cases[i].exponent, got, cases[i].want));
    end
    $display("tb_model_selftest: dequantization, %0d directed cases checked", $size(cases));
  endtask

  localparam line_ptr_t QUANT_ROOT = 34'h600;
  localparam line_ptr_t QUANT_BLAS = 34'h610;
  localparam line_ptr_t QUANT_ROOT_FORCE = 34'h620;
  localparam line_ptr_t QUANT_RECORDS = 34'h630;
  localparam line_ptr_t QUANT_LINES = 34'h700;
  localparam logic [31:0] QUANT_PRIM_A = 32'd1000;
  localparam logic [31:0] QUANT_PRIM_B = 32'hffff_ffff;
  localparam logic [31:0] QUANT_PRIM_C = 32'd2000;

  // A strip of four triangles over the unit points (0, 0), (0, 4), (4, 0), (4, 4), (8, 0), (8, 4),
  // with T0 (0, 2, 1), T1 (1, 2, 3), T2 (2, 4, 3), T3 (3, 4, 5), at z = 5 and moved by shift_x
  function automatic line_t strip_line(real shift_x, logic [31:0] prim_base, logic [7:0] opaque,
                                       logic [2:0] bad_v1, logic [2:0] bad_v0);
    qtri_line_t line;
    int unsigned unit_x[QTRI_VERTICES] = '{0, 0, 4, 4, 8, 8};
    int unsigned unit_y[QTRI_VERTICES] = '{0, 4, 0, 4, 0, 4};
    line = '0;
    line.org = vec_make(sf_from_real(shift_x - 2.0), FP_ONE, sf_from_real(5.0));
    line.exp_x = -8'sd1;
    line.exp_y = -8'sd2;
    line.exp_z = 8'sd100;
    line.opaque = opaque;
    line.prim_base = prim_base;
    for (int k = 0; k < QTRI_VERTICES; k++) begin
      line.vertex[k].x = 16'(2 * unit_x[k]);
      line.vertex[k].y = 16'(4 * unit_y[k]);
    end
    line.index[0] = '{v2: 3'd1, v1: 3'd2, v0: 3'd0};
    line.index[1] = '{v2: 3'd3, v1: bad_v1, v0: 3'd1};
    line.index[2] = '{v2: 3'd3, v1: 3'd4, v0: bad_v0};
    line.index[3] = '{v2: 3'd5, v1: 3'd4, v0: 3'd3};
    return line_t'(line);
  endfunction

  function automatic line_t quant_inst_line(logic [31:0] inst_id, logic [7:0] flags);
    line_t line;
    line = instance_line(FP_POS_ZERO, inst_id, 8'hff);
    line[8*48+:34] = QUANT_BLAS;
    line[8*61+:8] = flags;
    return line;
  endfunction

  // World: a six-triangle child over lines A and B (B names T0 and T1 only, prim_base wraps) and a
  // four-triangle child on line C whose T1 and T2 name vertices 6 and 7. Instances 1 to 3 take the
  // BLAS of the six-triangle child with no flags, FORCE_OPAQUE and FORCE_NON_OPAQUE.
  function automatic bhr_mem_image quantized_scene();
    bhr_mem_image mem;
    mem = new();
    mem.write_line({QUANT_ROOT, 6'b0}, wide_node('{CHILD_QTRI, CHILD_QTRI, CHILD_EMPTY, CHILD_EMPTY},
                                                 '{QUANT_LINES, QUANT_LINES + 2, 0, 0},
                                                 '{3'd5, 3'd3, 0, 0}));
    mem.write_line({QUANT_BLAS, 6'b0}, wide_node('{CHILD_QTRI, CHILD_EMPTY, CHILD_EMPTY, CHILD_EMPTY},
                                                 '{QUANT_LINES, 0, 0, 0}, '{3'd5, 0, 0, 0}));
    mem.write_line({QUANT_ROOT_FORCE, 6'b0}, wide_node('{CHILD_INST, CHILD_EMPTY, CHILD_EMPTY,
                                                         CHILD_EMPTY}, '{QUANT_RECORDS, 0, 0, 0},
                                                       '{3'd2, 0, 0, 0}));
    mem.write_line({QUANT_RECORDS, 6'b0}, quant_inst_line(32'd1, 8'h00));
    mem.write_line({QUANT_RECORDS + 34'd1, 6'b0}, quant_inst_line(32'd2, 8'h04));
    mem.write_line({QUANT_RECORDS + 34'd2, 6'b0}, quant_inst_line(32'd3, 8'h08));
    mem.write_line({QUANT_LINES, 6'b0}, strip_line(0.0, QUANT_PRIM_A, 8'h05, 3'd2, 3'd2));
    mem.write_line({QUANT_LINES + 34'd1, 6'b0}, strip_line(10.0, QUANT_PRIM_B, 8'hff, 3'd2, 3'd2));
    mem.write_line({QUANT_LINES + 34'd2, 6'b0}, strip_line(20.0, QUANT_PRIM_C, 8'h0f, 3'd6, 3'd7));
    return mem;
  endfunction

  // Ray along +z through the strip's unit point (x, y) moved by shift_x
  function automatic ray_t strip_ray(real shift_x, real x, real y, logic [7:0] flags);
    ray_t ray;
    ray = '0;
    ray.org = vec_make(sf_from_real(shift_x + x - 2.0), sf_from_real(y + 1.0), FP_POS_ZERO);
    ray.dir = vec_make(FP_POS_ZERO, FP_POS_ZERO, FP_ONE);
    ray.tmax = FP_POS_INF;
    ray.mask = 8'hff;
    ray.flags = flags;
    ray.tag = 16'h0123;
    return ray;
  endfunction

  typedef struct {
    string name;
    line_ptr_t root;
    real shift_x;
    real x;
    real y;
    logic [7:0] flags;
    logic hit;
    logic [31:0] prim_id;
    logic [31:0] inst_id;
    int unsigned offered;
  } quant_case_t;

  task automatic check_quantized_lines();
    bhr_mem_image mem;
    bhr_model_tracer tracer;
    bhr_model_result res;
    quant_case_t cases[18];
    logic culled[2];
    box_node_t node;
    box_ray_t box_ray;
    tri_ray_t tri_ray;
    box_hits_t hits;
    real t_hit;

    mem = quantized_scene();
    tracer = new(mem);

    // one case per triangle, opaque bit and force flag
    cases = '{
        '{"line A T0", QUANT_ROOT, 0.0, 1.0, 1.0, 8'h00, 1'b1, QUANT_PRIM_A, INST_NONE, 0},
        '{"line A T1, non-opaque", QUANT_ROOT, 0.0, 3.0, 3.0, 8'h00, 1'b1, QUANT_PRIM_A + 1, INST_NONE, 1},
        '{"line A T2", QUANT_ROOT, 0.0, 5.0, 1.0, 8'h00, 1'b1, QUANT_PRIM_A + 2, INST_NONE, 0},
        '{"line A T3, non-opaque", QUANT_ROOT, 0.0, 7.0, 3.0, 8'h00, 1'b1, QUANT_PRIM_A + 3, INST_NONE, 1},
        '{"line B T0, prim_base + 0", QUANT_ROOT, 10.0, 1.0, 1.0, 8'h00, 1'b1, 32'hffff_ffff, INST_NONE, 0},
        '{"line B T1, prim_base + 1 wraps", QUANT_ROOT, 10.0, 3.0, 3.0, 8'h00, 1'b1, 32'h0, INST_NONE, 0},
        '{"line B T2, not named", QUANT_ROOT, 10.0, 5.0, 1.0, 8'h00, 1'b0, 0, INST_NONE, 0},
        '{"line C T0", QUANT_ROOT, 20.0, 1.0, 1.0, 8'h00, 1'b1, QUANT_PRIM_C, INST_NONE, 0},
        '{"line C T1, vertex 6", QUANT_ROOT, 20.0, 3.0, 3.0, 8'h00, 1'b0, 0, INST_NONE, 0},
        '{"line C T2, vertex 7", QUANT_ROOT, 20.0, 5.0, 1.0, 8'h00, 1'b0, 0, INST_NONE, 0},
        '{"line C T3", QUANT_ROOT, 20.0, 7.0, 3.0, 8'h00, 1'b1, QUANT_PRIM_C + 3, INST_NONE, 0},
        '{"ray FORCE_OPAQUE on T1", QUANT_ROOT, 0.0, 3.0, 3.0, 8'h08, 1'b1, QUANT_PRIM_A + 1, INST_NONE, 0},
        '{"ray FORCE_NON_OPAQUE on T0", QUANT_ROOT, 0.0, 1.0, 1.0, 8'h10, 1'b1, QUANT_PRIM_A, INST_NONE, 1},
        '{"instances on T0", QUANT_ROOT_FORCE, 0.0, 1.0, 1.0, 8'h00, 1'b1, QUANT_PRIM_A, 32'd1, 1},
        '{"instances on T1", QUANT_ROOT_FORCE, 0.0, 3.0, 3.0, 8'h00, 1'b1, QUANT_PRIM_A + 1, 32'd1, 2},
        '{"ray FORCE_OPAQUE over instances", QUANT_ROOT_FORCE, 0.0, 3.0, 3.0, 8'h08, 1'b1,
          QUANT_PRIM_A + 1, 32'd1, 0},
        '{"ray FORCE_NON_OPAQUE over instances", QUANT_ROOT_FORCE, 0.0, 1.0, 1.0, 8'h10, 1'b1,
          QUANT_PRIM_A, 32'd1, 3},
        '{"instances on line B T1", QUANT_ROOT_FORCE, 10.0, 3.0, 3.0, 8'h00, 1'b1, 32'h0, 32'd1, 1}
    };

    foreach (cases[i]) begin
      res = tracer.trace(strip_ray(cases[i].shift_x, cases[i].x, cases[i].y, cases[i].flags),
                         cases[i].root);
      t_hit = sf_to_real(res.closest.t);
      if (cases[i].hit && ((res.status != ST_HIT) || (res.closest.prim_id != cases[i].prim_id) ||
                           (res.closest.inst_id != cases[i].inst_id) || (t_hit < 4.9999) ||
                           (t_hit > 5.0001))) begin
        fail($sformatf("%s: %s prim %h inst %0d t %g, expected prim %h inst %0d at 5", cases[i].name,
                       res.status.name(), res.closest.prim_id, res.closest.inst_id, t_hit,
                       cases[i].prim_id, cases[i].inst_id));
      end
      if (!cases[i].hit && (res.status != ST_MISS))
        fail($sformatf("%s: %s prim %h, expected a miss", cases[i].name, res.status.name(),
                       res.closest.prim_id));
      if (res.offered.size() != cases[i].offered)
        fail($sformatf("%s: %0d candidates, expected %0d", cases[i].name, res.offered.size(),
                       cases[i].offered));
    end

    // the strip is wound one way, so exactly one of CULL_BACK and CULL_FRONT removes each triangle
    for (int j = 0; j < QTRI_PER_LINE; j++) begin
      for (int side = 0; side < 2; side++) begin
        res = tracer.trace(strip_ray(0.0, 1.0 + 2.0 * j, (j % 2 == 0) ? 1.0 : 3.0,
                                     (side == 0) ? 8'h02 : 8'h04), QUANT_ROOT);
        culled[side] = res.status == ST_MISS;
      end
      if (culled[0] == culled[1])
        fail($sformatf("line A T%0d: CULL_BACK removes it %b, CULL_FRONT %b", j, culled[0], culled[1]));
    end

    // every step reads its line: six steps over lines A and B, four over line C
    res = tracer.trace(strip_ray(0.0, 1.0, 1.0, 8'h00), QUANT_ROOT);
    if ((res.quantized != 10) || (res.triangles != 10))
      fail($sformatf("world root: %0d quantized steps of %0d triangles, expected 10", res.quantized,
                     res.triangles));
    if ((res.lines.size() != 4) || !res.lines.exists(QUANT_ROOT) || !res.lines.exists(QUANT_LINES) ||
        !res.lines.exists(QUANT_LINES + 1) || !res.lines.exists(QUANT_LINES + 2))
      fail($sformatf("world root: %0d lines recorded, expected the root and lines A, B and C",
                     res.lines.size()));
    if (!res.quant_steps.exists(QUANT_LINES) || (res.quant_steps[QUANT_LINES] != 4) ||
        !res.quant_steps.exists(QUANT_LINES + 1) || (res.quant_steps[QUANT_LINES+1] != 2) ||
        !res.quant_steps.exists(QUANT_LINES + 2) || (res.quant_steps[QUANT_LINES+2] != 4))
      fail("world root: steps per line are not 4, 2 and 4");
    if (!res.must_read(QUANT_LINES + 1) || !res.must_read(QUANT_LINES + 2))
      fail("world root: lines B and C are not read in every order");
    if (res.must_read(QUANT_ROOT)) fail("world root: a box node counted as a quantized line");

    // three instances take the BLAS child in turn, each with its own steps
    res = tracer.trace(strip_ray(0.0, 1.0, 1.0, 8'h00), QUANT_ROOT_FORCE);
    if ((res.quantized != 18) || (res.quant_steps[QUANT_LINES] != 12) ||
        (res.quant_steps[QUANT_LINES+1] != 6) || (res.accepted.size() != 3))
      fail($sformatf("instances: %0d steps, %0d accepted hits", res.quantized, res.accepted.size()));

    // kind 6 is tested as TRIANGLE, kind 7 is empty
    node = box_node_t'(wide_node('{child_kind_e'(3'd7), CHILD_QTRI, CHILD_TRI, CHILD_EMPTY},
                                 '{QUANT_LINES, QUANT_LINES, QUANT_LINES, 0}, '{3'd0, 3'd7, 3'd0, 0}));
    ray_setup(vec_make(FP_ONE, FP_ONE, FP_ONE), vec_make(FP_ONE, FP_ONE, FP_ONE), FP_POS_ZERO, 8'h00,
              INST_NONE, 8'h00, box_ray, tri_ray);
    hits = box_test(node, box_ray, FP_POS_INF);
    if ((hits.count != 2) || (hits.index[0] != 1) || (hits.index[1] != 2) ||
        (hits.child[0].kind != CHILD_QTRI) || (hits.child[0].count_m1 != 3'd7))
      fail($sformatf("kind 6 and 7: %0d children hit", hits.count));
    $display("tb_model_selftest: quantized lines, %0d directed rays, steps, lines and kinds checked",
             $size(cases));
  endtask

  // Exactly representable lines against triangle records whose vertices come from real arithmetic
  task automatic check_quantized_random();
    qtri_line_t line;
    tri_rec_t direct;
    tri_res_t got;
    tri_res_t want;
    box_ray_t box_ray;
    tri_ray_t tri_ray;
    int exponent[3];
    int base[3];
    real point[3];
    real target[3];
    real value;
    vec3_t org;
    vec3_t dir;
    qtri_index_t index;
    logic missing;
    int unsigned hits;
    int unsigned checked;
    int first;
    int second;
    int third;

    {hits, checked} = '0;
    for (int n = 0; n < 400; n++) begin
      line = '0;
      for (int a = 0; a < 3; a++) begin
        exponent[a] = $urandom_range(30, 0) - 20;
        base[a] = $urandom_range(4000, 0) - 2000;
      end
      line.org = vec_make(sf_from_real(base[0] * 2.0 ** exponent[0]),
                          sf_from_real(base[1] * 2.0 ** exponent[1]),
                          sf_from_real(base[2] * 2.0 ** exponent[2]));
      line.exp_x = 8'(exponent[0]);
      line.exp_y = 8'(exponent[1]);
      line.exp_z = 8'(exponent[2]);
      line.opaque = 8'($urandom);
      line.prim_base = $urandom;
      for (int k = 0; k < QTRI_VERTICES; k++) begin
        line.vertex[k] = '{z: 16'($urandom_range(4095, 0)), y: 16'($urandom_range(4095, 0)),
                           x: 16'($urandom_range(4095, 0))};
      end
      for (int j = 0; j < QTRI_PER_LINE; j++) begin
        first = $urandom_range(5, 0);
        second = (first + 1 + $urandom_range(4, 0)) % 6;
        do third = $urandom_range(5, 0); while ((third == first) || (third == second));
        line.index[j] = '{v2: 3'(third), v1: 3'(second), v0: 3'(first)};
      end
      line.rsvd = 28'($urandom);

      for (int j = 0; j < QTRI_PER_LINE; j++) begin
        // vertices from real arithmetic, which is exact here
        index = line.index[j];
        direct = '0;
        for (int a = 0; a < 3; a++) begin
          value = (base[a] + offset_of(line.vertex[int'(index.v0)], a)) * 2.0 ** exponent[a];
          direct.v0 = axis_set(direct.v0, a, sf_from_real(value));
          target[a] = value;
          value = (base[a] + offset_of(line.vertex[int'(index.v1)], a)) * 2.0 ** exponent[a];
          direct.v1 = axis_set(direct.v1, a, sf_from_real(value));
          target[a] += value;
          value = (base[a] + offset_of(line.vertex[int'(index.v2)], a)) * 2.0 ** exponent[a];
          direct.v2 = axis_set(direct.v2, a, sf_from_real(value));
          target[a] = (target[a] + value) / 3.0;
        end
        direct.prim_id = line.prim_base + 32'(j);
        direct.flags = {7'b0, line.opaque[j]};
        if (qtri_record(line, j, missing) != direct)
          fail($sformatf("line %0d triangle %0d: dequantized record differs from the exact one", n, j));

        // a ray from a random point at the centroid, and one beside it
        for (int a = 0; a < 3; a++) point[a] = target[a] + ($urandom_range(2000, 0) - 1000.0) / 100.0;
        org = vec_make(sf_from_real(point[0]), sf_from_real(point[1]), sf_from_real(point[2]));
        dir = vec_make(sf_from_real(target[0] - point[0]), sf_from_real(target[1] - point[1]),
                       sf_from_real(target[2] - point[2]));
        ray_setup(org, dir, FP_POS_ZERO, 8'h00, 32'd5, 8'h00, box_ray, tri_ray);
        got  = qtri_test(line, j, tri_ray, FP_POS_INF);
        want = tri_test(direct, tri_ray, FP_POS_INF);
        checked++;
        if (got.hit) hits++;
        if (got != want) fail($sformatf("line %0d triangle %0d: %h, record gives %h", n, j, got, want));
      end
    end
    $display("tb_model_selftest: %0d random quantized triangles equal their exact records, %0d hit",
             checked, hits);
    if (hits < checked / 2) fail("fewer than half the rays aimed at centroids hit");
  endtask

  function automatic int offset_of(qvertex_t v, int axis);
    case (axis)
      0: return int'(v.x);
      1: return int'(v.y);
      default: return int'(v.z);
    endcase
  endfunction

  function automatic vec3_t axis_set(vec3_t v, int axis, fp32_t value);
    case (axis)
      0: v.x = value;
      1: v.y = value;
      default: v.z = value;
    endcase
    return v;
  endfunction

  initial begin
    string scenes;
    string cases;
    int max_rays;
    int f64_rays;

    errors = 0;
    if (!$value$plusargs("scenes=%s", scenes)) $fatal(1, "no +scenes=DIR given");
    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "no +cases=DIR given");
    if (!$value$plusargs("max_rays=%d", max_rays)) max_rays = 0;
    if (!$value$plusargs("f64_rays=%d", f64_rays)) f64_rays = 100000;

    check_markov();
    check_packets();
    check_top_range();
    check_time_rules();
    check_motion();
    check_dequantize();
    check_quantized_lines();
    check_quantized_random();
    run_scene({scenes, "/edges"}, max_rays, 100000, 1'b0);
    check_allows({scenes, "/edges"});
    run_scene({scenes, "/nonopaque"}, max_rays, f64_rays, 1'b1);
    run_scene({scenes, "/mixed"}, max_rays, f64_rays, 1'b1);
    run_scene({scenes, "/team"}, max_rays, f64_rays, 1'b0);
    run_scene({scenes, "/motion"}, max_rays, f64_rays, 1'b1, 100);
    run_scene({scenes, "/edges_quantized"}, max_rays, 100000, 1'b0, 0, 1'b1);
    run_scene({scenes, "/mixed_quantized"}, max_rays, f64_rays, 1'b1, 0, 1'b1);
    run_scene({scenes, "/team_quantized"}, max_rays, f64_rays, 1'b0, 0, 1'b1);
    run_scene({scenes, "/team_mixed"}, max_rays, f64_rays, 1'b1, 0, 1'b1);
    run_scene({cases, "/scene_edges"}, max_rays, 100000, 1'b0);
    run_scene({cases, "/scene_mixed"}, max_rays, 100000, 1'b1);

    if (errors != 0) $fatal(1, "tb_model_selftest: FAIL, %0d errors", errors);
    $display("tb_model_selftest: PASS");
    $finish;
  end

endmodule
