// Quantized triangle leaf tests, included in tb_top

  localparam addr_t QTRI_AREA = 40'h58_0000_0000;
  localparam int QTRI_AREA_LINES = 32;
  localparam int QTRI_AGE_LIMIT = 32;
  localparam int QTRI_STEP_LIMIT = 20000;
  localparam int QTRI_STEP_RAYS = 8;
  localparam real QTRI_T_TOLERANCE = 1.0e-4;
  localparam real QTRI_AGREE_MIN = 0.99;
  localparam logic [31:0] QTRI_FP32_PRIM = 32'h0000_5150;

  // Lines of the trees that the testbench builds: roots, then the lines of their leaves
  localparam line_ptr_t QTRI_FIRST = line_ptr_t'(QTRI_AREA >> LINE_OFFSET_W);
  localparam line_ptr_t QTRI_ROOT_A = QTRI_FIRST;
  localparam line_ptr_t QTRI_ROOT_B = QTRI_FIRST + 1;
  localparam line_ptr_t QTRI_ROOT_C = QTRI_FIRST + 2;
  localparam line_ptr_t QTRI_LEAF_A = QTRI_FIRST + 4;
  localparam line_ptr_t QTRI_LEAF_B = QTRI_FIRST + 6;
  localparam line_ptr_t QTRI_RECORD_C = QTRI_FIRST + 8;
  localparam logic [31:0] QTRI_BASE_A0 = 32'hffff_fffe;
  localparam logic [31:0] QTRI_BASE_A1 = 32'h0000_0100;
  localparam logic [31:0] QTRI_BASE_B0 = 32'h0000_0200;
  localparam logic [31:0] QTRI_BASE_B1 = 32'h0000_0300;

  // Survey of the scene's leaves
  int qtri_leaf_counts[int];
  int qtri_leaves;
  int qtri_fp32_leaves;
  int qtri_two_line;
  int qtri_miss_index;
  int qtri_wraps;
  int qtri_opaque_bits[2];
  int qtri_forced[2];
  logic qtri_prim[logic [31:0]];
  logic qtri_fp32_prim[logic [31:0]];

  // Primitive indices of the triangle candidates and closest hits taken at the ports
  longint qtri_cand_prims[logic [31:0]];
  longint qtri_hit_prims[logic [31:0]];
  longint qtri_cands;
  longint qtri_hits;
  cand_t qtri_last_cand[NUM_CTX];
  longint qtri_cand_cycle[NUM_CTX];

  // Reads of the testbench's trees: line, issue and answer cycles, and whether a beat failed
  typedef struct {
    line_ptr_t line;
    longint issue;
    longint answer;
    logic failed;
  } qtri_read_t;

  qtri_read_t qtri_reads[$];
  int qtri_read_index[NUM_MSHR];

  function automatic logic qtri_is_quantized(logic [31:0] prim_id);
    return qtri_prim.exists(prim_id) && !qtri_fp32_prim.exists(prim_id);
  endfunction

  always @(posedge clk) begin
    cand_t cand;
    hit_t  hit;
    int    id;
    if (!rst_n) begin
      foreach (qtri_read_index[i]) qtri_read_index[i] = -1;
    end else begin
      cand = cand_t'(cand_data);
      hit  = hit_t'(hit_data);
      if (cand_valid && cand_ready) begin
        if (cand.kind == CAND_TRIANGLE) begin
          if (qtri_cand_prims.exists(cand.prim_id)) qtri_cand_prims[cand.prim_id]++;
          else qtri_cand_prims[cand.prim_id] = 1;
        end
        qtri_last_cand[cand.ctx] = cand;
        qtri_cand_cycle[cand.ctx] = cycle;
      end
      if (hit_valid && hit_ready && (hit.status == ST_HIT)) begin
        if (qtri_hit_prims.exists(hit.prim_id)) qtri_hit_prims[hit.prim_id]++;
        else qtri_hit_prims[hit.prim_id] = 1;
      end

      // reads of the testbench's trees
      if (m_axi_rvalid && m_axi_rready && (int'(m_axi_rid) < NUM_MSHR)) begin
        id = int'(m_axi_rid);
        if (qtri_read_index[id] >= 0) begin
          if (m_axi_rresp != AXI_OKAY) qtri_reads[qtri_read_index[id]].failed = 1'b1;
          if (m_axi_rlast) begin
            qtri_reads[qtri_read_index[id]].answer = cycle;
            qtri_read_index[id] = -1;
          end
        end
      end
      if (m_axi_arvalid && m_axi_arready && (int'(m_axi_arid) < NUM_MSHR)) begin
        id = int'(m_axi_arid);
        qtri_read_index[id] = -1;
        if ((m_axi_araddr >= QTRI_AREA) &&
            (m_axi_araddr < QTRI_AREA + addr_t'(QTRI_AREA_LINES * LINE_BYTES))) begin
          qtri_reads.push_back('{line: line_ptr_t'(m_axi_araddr >> LINE_OFFSET_W), issue: cycle,
                                answer: NEVER, failed: 1'b0});
          qtri_read_index[id] = qtri_reads.size() - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Survey of the scene
  // ---------------------------------------------------------------------------

  // One quantized leaf: its count, lines, primitive indices, opacity and miss indices
  function automatic void qtri_note_leaf(child_ref_t child);
    qtri_line_t line;
    qtri_index_t index;
    logic [31:0] prim_id;
    int count;
    count = int'(child.count_m1) + 1;
    qtri_leaves++;
    if (qtri_leaf_counts.exists(count)) qtri_leaf_counts[count]++;
    else qtri_leaf_counts[count] = 1;
    if (count > QTRI_PER_LINE) qtri_two_line++;
    for (int i = 0; i < count; i++) begin
      line = qtri_line_t'(scene.mem.read_ptr(child.ptr + line_ptr_t'(i / QTRI_PER_LINE)));
      prim_id = line.prim_base + 32'(i % QTRI_PER_LINE);
      qtri_prim[prim_id] = 1'b1;
      if (prim_id < line.prim_base) qtri_wraps++;
      index = line.index[i%QTRI_PER_LINE];
      if ((index.v0 >= 3'd6) || (index.v1 >= 3'd6) || (index.v2 >= 3'd6)) qtri_miss_index++;
      qtri_opaque_bits[line.opaque[i%QTRI_PER_LINE]]++;
    end
  endfunction

  // Walk one tree through its boxes; instance records are handed back, not followed. Returns the
  // quantized leaves found.
  function automatic int qtri_walk_tree(line_ptr_t root, logic blas, ref inst_rec_t instances[$]);
    line_ptr_t work[$];
    logic seen[line_ptr_t];
    line_ptr_t ptr;
    box_node_t node;
    child_ref_t child;
    tri_rec_t record;
    int found;
    found = 0;
    work.push_back(root);
    while (work.size() != 0) begin
      ptr = work.pop_back();
      if (seen.exists(ptr)) continue;
      seen[ptr] = 1'b1;
      node = box_node_t'(scene.mem.read_ptr(ptr));
      for (int c = 0; c < CHILDREN; c++) begin
        child = node.child[c];
        case (child.kind)
          CHILD_BOX: work.push_back(child.ptr);
          CHILD_TRI: begin
            qtri_fp32_leaves++;
            for (int r = 0; r <= int'(child.count_m1); r++) begin
              record = tri_rec_t'(scene.mem.read_ptr(child.ptr + line_ptr_t'(r)));
              qtri_fp32_prim[record.prim_id] = 1'b1;
            end
          end
          CHILD_QTRI: begin
            found++;
            qtri_note_leaf(child);
          end
          CHILD_INST: begin
            if (!blas) begin
              for (int r = 0; r <= int'(child.count_m1); r++) begin
                instances.push_back(inst_rec_t'(scene.mem.read_ptr(child.ptr + line_ptr_t'(r))));
              end
            end
          end
          CHILD_MINST: begin
            if (!blas) begin
              for (int r = 0; r <= int'(child.count_m1); r++) begin
                instances.push_back(inst_rec_t'(scene.mem.read_ptr(child.ptr + line_ptr_t'(2 * r))));
              end
            end
          end
          default: ;
        endcase
      end
    end
    return found;
  endfunction

  // Quantized leaves of the TLAS and of every BLAS, and the instances that force opacity over a
  // BLAS with quantized leaves
  function automatic void qtri_survey();
    inst_rec_t instances[$];
    inst_rec_t unused[$];
    int blas_leaves[line_ptr_t];
    string counts;
    qtri_leaf_counts.delete();
    qtri_prim.delete();
    qtri_fp32_prim.delete();
    {qtri_leaves, qtri_fp32_leaves, qtri_two_line, qtri_miss_index, qtri_wraps} = '0;
    qtri_opaque_bits = '{0, 0};
    qtri_forced = '{0, 0};
    void'(qtri_walk_tree(scene_root(), 1'b0, instances));
    foreach (instances[i]) begin
      if (!blas_leaves.exists(instances[i].blas_root)) begin
        blas_leaves[instances[i].blas_root] = qtri_walk_tree(instances[i].blas_root, 1'b1, unused);
      end
      if (blas_leaves[instances[i].blas_root] == 0) continue;
      if (instances[i].flags[INST_FLAG_FORCE_OPAQUE]) qtri_forced[0]++;
      if (instances[i].flags[INST_FLAG_FORCE_NON_OPAQUE]) qtri_forced[1]++;
    end
    counts = "";
    for (int count = 1; count <= 2 * QTRI_PER_LINE; count++) begin
      counts = {counts, $sformatf(" %0d:%0d", count, qtri_leaf_counts.exists(count) ?
                                                     qtri_leaf_counts[count] : 0)};
    end
    note($sformatf(
         "%0d quantized leaves (by triangle count%s), %0d of two lines, %0d FP32 leaves, %0d instances",
         qtri_leaves,
         counts,
         qtri_two_line,
         qtri_fp32_leaves,
         instances.size()
         ));
    note($sformatf(
         "quantized triangles: %0d opaque, %0d non-opaque, %0d with a vertex index of 6 or 7, %0d whose primitive index wraps; instances over quantized leaves with FORCE_OPAQUE %0d, FORCE_NON_OPAQUE %0d",
         qtri_opaque_bits[1],
         qtri_opaque_bits[0],
         qtri_miss_index,
         qtri_wraps,
         qtri_forced[0],
         qtri_forced[1]
         ));
    if (qtri_leaves == 0) fail("the scene holds no quantized leaf");
  endfunction

  // The mixed scene must hold both kinds of leaf and every count the format allows
  function automatic void qtri_require_mixed();
    for (int count = 1; count <= 2 * QTRI_PER_LINE; count++) begin
      if (!qtri_leaf_counts.exists(count)) fail($sformatf("no quantized leaf of %0d triangles", count));
    end
    if (qtri_fp32_leaves == 0) fail("the mixed scene holds no FP32 leaf");
    if (qtri_opaque_bits[0] == 0) fail("no non-opaque quantized triangle");
    if (qtri_opaque_bits[1] == 0) fail("no opaque quantized triangle");
    if (qtri_forced[0] == 0) fail("no FORCE_OPAQUE instance over quantized leaves");
    if (qtri_forced[1] == 0) fail("no FORCE_NON_OPAQUE instance over quantized leaves");
    if (qtri_wraps == 0) fail("no quantized triangle whose primitive index wraps");
    if (qtri_miss_index == 0) fail("no quantized triangle that names vertex 6 or 7");
  endfunction

  // Every BLAS and the TLAS quantized: no FP32 leaf may remain
  function automatic void qtri_require_all();
    if (qtri_fp32_leaves != 0) fail($sformatf("%0d FP32 leaves in a scene quantized throughout",
                                              qtri_fp32_leaves));
  endfunction

  // The model against the float64 brute force on every scene ray not aimed at an edge or vertex:
  // both miss, or both hit the same primitive of the same instance, on 99% of the rays, the share of
  // the model's own scene test, with t of every agreeing hit within its relative 1e-4
  function automatic void qtri_compare_brute();
    bhr_model_result model;
    int compared;
    int same;
    int quantized;
    int quantized_same;
    int outside;
    real error;
    real worst;
    logic agree;
    {compared, same, quantized, quantized_same, outside} = '0;
    worst = 0.0;
    foreach (scene.rays[i]) begin
      if ((i >= brute.size()) || (brute[i].kind == KIND_EDGE) || (brute[i].kind == KIND_VERTEX)) continue;
      compared++;
      model = tracer.trace(scene.rays[i], scene_root());
      agree = (model.status == ST_MISS) && !brute[i].hit;
      if ((model.status == ST_HIT) && brute[i].hit) begin
        agree = (model.closest.prim_id == brute[i].prim_id) &&
            (model.closest.inst_id == brute[i].inst_id);
      end
      if (agree) same++;
      if (brute[i].hit && qtri_is_quantized(brute[i].prim_id)) begin
        quantized++;
        if (agree) quantized_same++;
      end
      if (agree && brute[i].hit) begin
        error = sf_to_real(model.closest.t) - brute[i].t;
        if (error < 0.0) error = -error;
        error = error / ((brute[i].t > 1.0e-30) ? brute[i].t : 1.0e-30);
        if (error > worst) worst = error;
        if (error > QTRI_T_TOLERANCE) begin
          outside++;
          if (outside <= 3) begin
            fail($sformatf("scene ray %0d: model t %g, float64 t %g", i,
                           sf_to_real(model.closest.t), brute[i].t));
          end
        end
      end
    end
    note($sformatf(
         "model against float64: %0d of %0d rays agree, %0d of %0d whose float64 hit is a quantized triangle, worst relative t error %g",
         same,
         compared,
         quantized_same,
         quantized,
         worst
         ));
    if (real'(same) < QTRI_AGREE_MIN * real'(compared))
      fail("model and float64 agree on fewer than 99% of the rays");
    if (quantized == 0) fail("no float64 hit on a quantized triangle");
    if (outside > 0) fail($sformatf("%0d distances outside the tolerance", outside));
  endfunction

  function automatic void qtri_clear_counts();
    qtri_cand_prims.delete();
    qtri_hit_prims.delete();
  endfunction

  // Candidates and closest hits on quantized triangles, by the survey of the scene
  function automatic void qtri_count_seen();
    qtri_cands = 0;
    qtri_hits  = 0;
    foreach (qtri_cand_prims[prim_id]) if (qtri_is_quantized(prim_id)) qtri_cands += qtri_cand_prims[prim_id];
    foreach (qtri_hit_prims[prim_id]) if (qtri_is_quantized(prim_id)) qtri_hits += qtri_hit_prims[prim_id];
  endfunction

  task automatic qtri_start();
    full_start("scene");
    qtri_survey();
    qtri_clear_counts();
    clear_port_timing();
  endtask

  // The verdict bound of the interface specification over the whole test
  function automatic void qtri_check_verdict_wait();
    note($sformatf("worst verdict wait %0d cycles over %0d verdicts (bound %0d)", verdict_wait_max,
                   verdicts_timed, VERDICT_WAIT_BOUND));
    if (verdict_wait_max > VERDICT_WAIT_BOUND)
      fail($sformatf("a verdict waited %0d cycles at the port", verdict_wait_max));
  endfunction

  // ---------------------------------------------------------------------------
  // Mixed FP32 and quantized leaves
  // ---------------------------------------------------------------------------

  // The mixed scene with backpressure and verdicts after random delays, then every ray again with
  // each of the ray's force flags and with both
  task automatic full_qtri();
    logic [7:0] force_flags[3];
    qtri_start();
    qtri_require_mixed();
    qtri_compare_brute();
    random_backpressure();
    u_sink.verdict_delay_min = 1;
    u_sink.verdict_delay_max = 80;
    u_sink.cand_ready_percent = 50;
    queue_scene(0, -1, 2);
    wait_sent();
    force_flags = '{8'(1 << RAY_FLAG_FORCE_OPAQUE), 8'(1 << RAY_FLAG_FORCE_NON_OPAQUE),
                    8'((1 << RAY_FLAG_FORCE_OPAQUE) | (1 << RAY_FLAG_FORCE_NON_OPAQUE))};
    foreach (force_flags[i]) begin
      note($sformatf("scene rays again with ray flags %h added", force_flags[i]));
      queue_scene(0, -1, 0, '1, -1, force_flags[i]);
      wait_sent();
    end
    full_finish("full_qtri");
    qtri_count_seen();
    note($sformatf(
         "%0d candidates on quantized triangles, %0d closest hits on quantized triangles, %0d candidates and %0d verdicts in all",
         qtri_cands,
         qtri_hits,
         u_sink.cand_count,
         u_sink.verdict_count
         ));
    if (qtri_cands == 0) fail("no candidate on a quantized triangle");
    if (qtri_hits == 0) fail("no closest hit on a quantized triangle");
    qtri_check_verdict_wait();
  endtask

  // ---------------------------------------------------------------------------
  // Trees built by the testbench
  // ---------------------------------------------------------------------------

  // A quantized line over one triangle of the xy plane, at two depths: triangle 0 lies at z_low,
  // triangle 1 at z_high, and triangles 2 and 3 slant between them, so that a ray along z through
  // the triangle meets all four. Every vertex lies on the grid of 1/16, so no step rounds. With
  // misses set every triangle names vertex 6 or 7.
  function automatic qtri_line_t qtri_make_line(int z_low, int z_high, logic [31:0] prim_base,
                                                logic [3:0] opaque, logic misses);
    qtri_line_t line;
    int corner_x[3];
    int corner_y[3];
    corner_x = '{1, 7, 1};
    corner_y = '{1, 1, 7};
    line = '0;
    line.org = vec_make(FP_POS_ZERO, FP_POS_ZERO, FP_POS_ZERO);
    line.exp_x = -8'sd4;
    line.exp_y = -8'sd4;
    line.exp_z = -8'sd4;
    line.opaque = {4'b0, opaque};
    line.prim_base = prim_base;
    for (int k = 0; k < 3; k++) begin
      line.vertex[k].x = 16'(16 * corner_x[k]);
      line.vertex[k].y = 16'(16 * corner_y[k]);
      line.vertex[k].z = 16'(16 * z_low);
      line.vertex[k+3].x = 16'(16 * corner_x[k]);
      line.vertex[k+3].y = 16'(16 * corner_y[k]);
      line.vertex[k+3].z = 16'(16 * z_high);
    end
    if (misses) begin
      line.index[0] = '{v2: 3'd7, v1: 3'd1, v0: 3'd0};
      line.index[1] = '{v2: 3'd5, v1: 3'd4, v0: 3'd6};
      line.index[2] = '{v2: 3'd5, v1: 3'd7, v0: 3'd0};
      line.index[3] = '{v2: 3'd7, v1: 3'd6, v0: 3'd6};
    end else begin
      line.index[0] = '{v2: 3'd2, v1: 3'd1, v0: 3'd0};
      line.index[1] = '{v2: 3'd5, v1: 3'd4, v0: 3'd3};
      line.index[2] = '{v2: 3'd5, v1: 3'd1, v0: 3'd0};
      line.index[3] = '{v2: 3'd2, v1: 3'd4, v0: 3'd3};
    end
    return line;
  endfunction

  function automatic child_ref_t qtri_child(child_kind_e kind, int count, line_ptr_t ptr);
    child_ref_t child;
    child.kind = kind;
    child.count_m1 = COUNT_W'(count - 1);
    child.ptr = ptr;
    return child;
  endfunction

  // A root node with the box [0, 8] on x and y and [z_low, 8] on z for each child given
  function automatic box_node_t qtri_make_root(child_ref_t children[$], int z_low[$]);
    box_node_t node;
    node = '0;
    node.org = vec_make(FP_POS_ZERO, FP_POS_ZERO, FP_POS_ZERO);
    foreach (children[c]) begin
      node.planes[c].lo_x = 8'd0;
      node.planes[c].hi_x = 8'd8;
      node.planes[c].lo_y = 8'd0;
      node.planes[c].hi_y = 8'd8;
      node.planes[c].lo_z = 8'(z_low[c]);
      node.planes[c].hi_z = 8'd8;
      node.child[c] = children[c];
    end
    return node;
  endfunction

  // Tree A: one leaf of eight opaque triangles over two lines, the first line's primitive indices
  // wrapping past 2^32. Tree B: eight triangles, the four of the first line all misses. Tree C: an
  // FP32 record, which a ray along z reaches first, beside the leaf of tree A.
  function automatic void qtri_build_trees();
    child_ref_t children[$];
    int z_low[$];
    tri_rec_t record;
    scene.mem.write_line(line_addr(QTRI_LEAF_A), line_t'(qtri_make_line(2, 3, QTRI_BASE_A0, 4'hf, 1'b0)));
    scene.mem.write_line(line_addr(QTRI_LEAF_A + 1),
                         line_t'(qtri_make_line(4, 5, QTRI_BASE_A1, 4'hf, 1'b0)));
    scene.mem.write_line(line_addr(QTRI_LEAF_B), line_t'(qtri_make_line(2, 3, QTRI_BASE_B0, 4'hf, 1'b1)));
    scene.mem.write_line(line_addr(QTRI_LEAF_B + 1),
                         line_t'(qtri_make_line(4, 5, QTRI_BASE_B1, 4'hf, 1'b0)));
    record = '0;
    record.v0 = vec_make(fp_bits(0.0), fp_bits(0.0), fp_bits(6.0));
    record.v1 = vec_make(fp_bits(8.0), fp_bits(0.0), fp_bits(6.0));
    record.v2 = vec_make(fp_bits(0.0), fp_bits(8.0), fp_bits(6.0));
    record.prim_id = QTRI_FP32_PRIM;
    record.flags = 8'h01;
    scene.mem.write_line(line_addr(QTRI_RECORD_C), line_t'(record));

    children.push_back(qtri_child(CHILD_QTRI, 8, QTRI_LEAF_A));
    z_low.push_back(0);
    scene.mem.write_line(line_addr(QTRI_ROOT_A), line_t'(qtri_make_root(children, z_low)));
    children[0] = qtri_child(CHILD_QTRI, 8, QTRI_LEAF_B);
    scene.mem.write_line(line_addr(QTRI_ROOT_B), line_t'(qtri_make_root(children, z_low)));
    children[0] = qtri_child(CHILD_TRI, 1, QTRI_RECORD_C);
    children.push_back(qtri_child(CHILD_QTRI, 8, QTRI_LEAF_A));
    z_low.push_back(1);
    scene.mem.write_line(line_addr(QTRI_ROOT_C), line_t'(qtri_make_root(children, z_low)));
  endfunction

  // A ray along z through the inside of the triangles of the trees
  function automatic ray_t qtri_ray(int ctx, logic [7:0] flags);
    ray_t ray;
    ray = '0;
    ray.org = vec_make(fp_bits(1.5 + 1.5 * u_ray.uniform()), fp_bits(1.5 + 1.5 * u_ray.uniform()),
                       fp_bits(-1.0));
    ray.dir = vec_make(fp_bits(0.02 * (u_ray.uniform() - 0.5)),
                       fp_bits(0.02 * (u_ray.uniform() - 0.5)), fp_bits(1.0));
    ray.tmin = FP_POS_ZERO;
    ray.tmax = fp_bits(100.0);
    ray.mask = 8'hff;
    ray.flags = flags;
    ray.ctx = CTX_W'(ctx);
    return ray;
  endfunction

  // Point a context at a tree with a short age limit; the commit drops the context's cached lines,
  // so that its next rays read every line of the tree. Returns the cycle in which the commit fired.
  task automatic qtri_fresh_root(int ctx, line_ptr_t root, output longint fire);
    longint done;
    wait_bank_idle(ctx);
    set_root(ctx, line_addr(root));
    set_shadow(ctx, CREG_AGE_LIMIT, 32'(QTRI_AGE_LIMIT));
    commit_now(ctx, done);
    fire = done + 1;
    while (cycle < done + 2) @(posedge clk);
  endtask

  // Reads of one line issued after a cycle: all, those with an error beat, and whether all were
  // answered
  function automatic int qtri_reads_of(line_ptr_t line, longint after, output int failed,
                                       output logic answered);
    int count;
    count = 0;
    failed = 0;
    answered = 1'b1;
    foreach (qtri_reads[i]) begin
      if ((qtri_reads[i].line != line) || (qtri_reads[i].issue <= after)) continue;
      count++;
      if (qtri_reads[i].failed) failed++;
      if (qtri_reads[i].answer == NEVER) answered = 1'b0;
    end
    return count;
  endfunction

  // First read of a line issued after a cycle, or -1
  function automatic int qtri_first_read(line_ptr_t line, longint after);
    foreach (qtri_reads[i]) begin
      if ((qtri_reads[i].line == line) && (qtri_reads[i].issue > after)) return i;
    end
    return -1;
  endfunction

  // Accepted hits of the model's ray among the given primitive indices
  function automatic int qtri_model_hits(ray_t ray, line_ptr_t root, logic [31:0] prims[$]);
    bhr_model_result model;
    int count;
    model = tracer.trace(ray, root);
    count = 0;
    foreach (model.accepted[i]) begin
      foreach (prims[p]) if (model.accepted[i].prim_id == prims[p]) count++;
    end
    return count;
  endfunction

  function automatic void qtri_fault_rules(int ctx, line_ptr_t line, axi_resp_e resp);
    fault_allowed = 1'b1;
    fault_ctx_mask = NUM_CTX'(1) << ctx;
    u_mem.add_error_rule(line_addr(line), line_addr(line) + addr_t'(LINE_BYTES - 1), 1'b0, resp, 1);
  endfunction

  // The fault record after exactly one failed line read: FILL, the response given and the line
  task automatic qtri_check_fill_record(int ctx, line_ptr_t line, axi_resp_e resp, int first);
    logic [31:0] info;
    read_reg(creg(ctx, CREG_FAULT_INFO), info);
    if (info[2:0] != FAULT_FILL) fail($sformatf("context %0d fault kind %0d, FILL expected", ctx, info[2:0]));
    check_fault_record(ctx, info, first);
    if ((u_mem.injected.size() > first) && (u_mem.injected[first].addr != line_addr(line))) begin
      fail($sformatf("the error went to %h, not to line %h", u_mem.injected[first].addr, line_addr(line)));
    end
    if ((u_mem.injected.size() > first) && (u_mem.injected[first].resp != resp)) begin
      fail("the memory gave another response than the rule");
    end
    u_apb.write(creg(ctx, CREG_FAULT_INFO), 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Fill errors on a two-line leaf
  // ---------------------------------------------------------------------------

  // One ray alone on a fresh tree with one error on one line. The ray must end with FAULT, after
  // the hits that the model gives it on the earlier steps, and the record names the failed line.
  task automatic qtri_error_step(int ctx, line_ptr_t root, line_ptr_t bad_line, line_ptr_t earlier,
                                 logic [31:0] earlier_prims[$], axi_resp_e resp);
    ray_t ray;
    longint fire;
    longint faults_before;
    int errors_before;
    int bad;
    int good;
    int earlier_hits;
    qtri_fresh_root(ctx, root, fire);
    ray = qtri_ray(ctx, 8'h00);
    earlier_hits = qtri_model_hits(ray, root, earlier_prims);
    if (earlier_hits == 0) fail("the model gives the ray no hit on the steps before the failing line");
    errors_before = u_mem.injected.size();
    faults_before = status_count[ST_FAULT];
    qtri_fault_rules(ctx, bad_line, resp);
    u_ray.queue_ray(ray);
    wait_sent();
    drain("fill error step");
    check_fill_victims(errors_before);
    bad  = qtri_first_read(bad_line, fire);
    good = qtri_first_read(earlier, fire);
    note($sformatf(
         "%s on line %h of a leaf after %0d hits on earlier steps: %0d rays returned FAULT",
         resp.name(),
         line_addr(bad_line),
         earlier_hits,
         status_count[ST_FAULT] - faults_before
         ));
    if (status_count[ST_FAULT] - faults_before != 1) fail("the ray did not end with FAULT");
    if (bad < 0) begin
      fail("the failing line was not read");
    end else begin
      if (!qtri_reads[bad].failed) fail("the read of the failing line returned no error");
      if ((good < 0) || qtri_reads[good].failed || (qtri_reads[good].answer > qtri_reads[bad].issue)) begin
        fail("the line of the earlier steps was not read and answered before the failing line");
      end
    end
    qtri_check_fill_record(ctx, bad_line, resp, errors_before);
    u_mem.clear_error_rules();
    fault_allowed = 1'b0;
    fault_ctx_mask = '1;
  endtask

  // Errors on line 1 of a two-line leaf after hits on line 0, on line 0 after a hit in an FP32 leaf,
  // then random errors on line reads, refills and spills under the mixed scene
  task automatic full_qtri_errors();
    logic [31:0] line0_prims[$];
    logic [31:0] record_prims[$];
    longint faults_before;
    int errors_before;
    qtri_start();
    qtri_build_trees();
    random_backpressure();
    u_sink.hit_ready_percent = 100;
    for (int j = 0; j < QTRI_PER_LINE; j++) line0_prims.push_back(QTRI_BASE_A0 + 32'(j));
    record_prims = '{QTRI_FP32_PRIM};
    qtri_error_step(1, QTRI_ROOT_A, QTRI_LEAF_A + 1, QTRI_LEAF_A, line0_prims, AXI_SLVERR);
    qtri_error_step(2, QTRI_ROOT_A, QTRI_LEAF_A + 1, QTRI_LEAF_A, line0_prims, AXI_DECERR);
    qtri_error_step(3, QTRI_ROOT_C, QTRI_LEAF_A, QTRI_RECORD_C, record_prims, AXI_DECERR);
    qtri_error_step(0, QTRI_ROOT_C, QTRI_LEAF_A, QTRI_RECORD_C, record_prims, AXI_SLVERR);

    // the scene again on every context, with random errors
    for (int c = 0; c < NUM_CTX; c++) begin
      longint fire;
      qtri_fresh_root(c, scene_root(), fire);
    end
    fault_allowed = 1'b1;
    faults_before = status_count[ST_FAULT];
    errors_before = u_mem.injected.size();
    u_mem.read_error_permille = 8;
    u_mem.write_error_permille = 40;
    queue_scene();
    wait_sent();
    drain("full_qtri_errors random");
    check_fill_victims(errors_before);
    u_mem.clear_error_rules();
    note($sformatf("random errors: %0d rays returned FAULT", status_count[ST_FAULT] - faults_before));
    fault_allowed = 1'b0;
    full_finish("full_qtri_errors");
    if (status_count[ST_FAULT] == faults_before) fail("no ray returned FAULT on random errors");
  endtask

  // ---------------------------------------------------------------------------
  // Commit and abort between two steps of one line
  // ---------------------------------------------------------------------------

  task automatic qtri_wait_candidate(int ctx, longint after, string what);
    longint start;
    start = cycle;
    while (qtri_cand_cycle[ctx] <= after) begin
      @(posedge clk);
      if (cycle - start > QTRI_STEP_LIMIT) begin
        fail($sformatf("%s: no candidate of context %0d in %0d cycles", what, ctx, QTRI_STEP_LIMIT));
        return;
      end
    end
  endtask

  // One ray with FORCE_NON_OPAQUE alone on a fresh tree waits for its verdict on the first triangle
  // it hits, triangle j of line "line", with the rest of the line's steps ahead of it. The context
  // commits, which drops its lines, and the verdict goes: the next step must read the line again.
  // With an error on that read the ray ends with FAULT, after the clean read of the same line
  // before the commit; without one it returns the model's result.
  task automatic qtri_commit_step(int ctx, line_ptr_t root, line_ptr_t line, logic [31:0] prim_id,
                                  logic error, axi_resp_e resp);
    ray_t ray;
    longint fresh;
    longint fire;
    longint done;
    longint faults_before;
    int errors_before;
    int failed;
    int count;
    int reread;
    logic answered;
    qtri_fresh_root(ctx, root, fresh);
    u_sink.hold_verdicts[ctx] = 1'b1;
    ray = qtri_ray(ctx, 8'(1 << RAY_FLAG_FORCE_NON_OPAQUE));
    u_ray.queue_ray(ray);
    qtri_wait_candidate(ctx, fresh, "commit step");
    if (qtri_last_cand[ctx].prim_id != prim_id) begin
      fail($sformatf("first candidate of the ray names primitive %h, expected %h",
                     qtri_last_cand[ctx].prim_id, prim_id));
    end
    repeat ($urandom_range(40, 1)) @(posedge clk);

    // the ray waits on its first triangle of the line: one clean read of the line, none of the
    // next line
    count = qtri_reads_of(line, fresh, failed, answered);
    if ((count != 1) || (failed != 0) || !answered) begin
      fail($sformatf("%0d reads of line %h (%0d failed) before the commit, one clean read expected",
                     count, line_addr(line), failed));
    end
    count = qtri_reads_of(line + 1, fresh, failed, answered);
    if ((line == QTRI_LEAF_A) && (count != 0)) fail("the next line was read while the ray waited");

    // commit, then an error on the next read of the line and the verdict
    wait_bank_idle(ctx);
    commit_now(ctx, done);
    fire = done + 1;
    errors_before = u_mem.injected.size();
    faults_before = status_count[ST_FAULT];
    if (error) qtri_fault_rules(ctx, line, resp);
    repeat ($urandom_range(20, 2)) @(posedge clk);
    u_sink.hold_verdicts[ctx] = 1'b0;
    drain("commit step");

    count  = qtri_reads_of(line, fire, failed, answered);
    reread = qtri_first_read(line, fire);
    note($sformatf(
         "commit of context %0d in cycle %0d while its ray waited on primitive %h of line %h: %0d reads of the line after it, %0d failed, ray %s",
         ctx,
         fire,
         prim_id,
         line_addr(line),
         count,
         failed,
         (status_count[ST_FAULT] != faults_before) ? "FAULT" : "not FAULT"
         ));
    if (count == 0) fail("the line was not read again after the commit");
    if ((line == QTRI_LEAF_B + 1) && (qtri_reads_of(QTRI_LEAF_B, fire, failed, answered) != 0)) begin
      fail("line 0 of the leaf was read again after the commit");
    end
    if (error) begin
      if ((reread < 0) || !qtri_reads[reread].failed) fail("the read after the commit returned no error");
      if (status_count[ST_FAULT] - faults_before != 1) fail("the ray did not end with FAULT");
      check_fill_victims(errors_before);
      qtri_check_fill_record(ctx, line, resp, errors_before);
      u_mem.clear_error_rules();
      fault_allowed = 1'b0;
      fault_ctx_mask = '1;
    end else if (status_count[ST_FAULT] != faults_before) begin
      fail("the ray ended with FAULT with no error given");
    end
  endtask

  // Rays wait for verdicts on a quantized triangle while their context is aborted: each returns
  // ABORTED within the bound, the late verdicts are discarded, and the next rays run
  task automatic qtri_abort_step(int ctx);
    longint fresh;
    longint done;
    logic [31:0] status;
    int waiting;
    qtri_fresh_root(ctx, QTRI_ROOT_A, fresh);
    u_sink.hold_verdicts[ctx] = 1'b1;
    abort_latency_max = 0;
    abort_watched = 0;
    for (int i = 0; i < QTRI_STEP_RAYS; i++) begin
      u_ray.queue_ray(qtri_ray(ctx, 8'(1 << RAY_FLAG_FORCE_NON_OPAQUE)), 0, i == QTRI_STEP_RAYS - 1);
    end
    wait_sent();
    waiting = 0;
    for (int wait_cycles = 0; (wait_cycles < QTRI_STEP_LIMIT) && (waiting < QTRI_STEP_RAYS);
         wait_cycles += 20) begin
      repeat (20) @(posedge clk);
      waiting = 0;
      foreach (cand_cycle[tag]) if (live.exists(tag) && (int'(live[tag].ray.ctx) == ctx)) waiting++;
    end
    u_apb.write_timed(creg(ctx, CREG_CMD), 32'h1 << CMD_ABORT, done);
    abort_from[ctx].push_back(done);
    abort_to[ctx].push_back(NEVER);
    foreach (cand_cycle[tag]) if (live.exists(tag) && (int'(live[tag].ray.ctx) == ctx)) abort_watch[tag] = done;
    do read_reg(creg(ctx, CREG_STATUS), status); while (status[STATUS_ABORT_BUSY]);
    abort_to[ctx][abort_to[ctx].size()-1] = u_apb.done_cycle;
    drain("abort step");
    note($sformatf(
         "abort of context %0d with %0d rays waiting for verdicts on a quantized triangle: %0d returned ABORTED, at most %0d cycles after the write (bound %0d)",
         ctx,
         waiting,
         abort_watched,
         abort_latency_max,
         ABORT_VERDICT_BOUND
         ));
    if (waiting != QTRI_STEP_RAYS) fail("not every ray waited for its verdict at the abort");
    if (abort_watch.size() != 0) fail($sformatf("%0d waiting rays without a result", abort_watch.size()));
    if (abort_latency_max > ABORT_VERDICT_BOUND) fail("a waiting ray returned ABORTED too late");

    // the held verdicts go to slots whose rays are gone, then new rays of the context
    u_sink.hold_verdicts[ctx] = 1'b0;
    while (u_sink.verdicts.size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    for (int i = 0; i < QTRI_STEP_RAYS; i++) begin
      u_ray.queue_ray(qtri_ray(ctx, 8'(1 << RAY_FLAG_FORCE_NON_OPAQUE)), 0, i == QTRI_STEP_RAYS - 1);
    end
    wait_sent();
    drain("abort step after");
  endtask

  // Commits between two steps of line 0 and of line 1 of a two-line leaf, with and without an error
  // on the read after the commit, and an abort while rays wait for verdicts on quantized triangles
  task automatic full_qtri_commit();
    qtri_start();
    qtri_build_trees();
    random_backpressure();
    u_sink.hit_ready_percent = 100;
    u_sink.cand_ready_percent = 100;
    u_sink.verdict_delay_min = 1;
    u_sink.verdict_delay_max = 20;
    qtri_commit_step(1, QTRI_ROOT_A, QTRI_LEAF_A, QTRI_BASE_A0, 1'b0, AXI_OKAY);
    qtri_commit_step(2, QTRI_ROOT_A, QTRI_LEAF_A, QTRI_BASE_A0, 1'b1, AXI_SLVERR);
    qtri_commit_step(3, QTRI_ROOT_A, QTRI_LEAF_A, QTRI_BASE_A0, 1'b1, AXI_DECERR);
    qtri_commit_step(0, QTRI_ROOT_B, QTRI_LEAF_B + 1, QTRI_BASE_B1, 1'b0, AXI_OKAY);
    qtri_commit_step(1, QTRI_ROOT_B, QTRI_LEAF_B + 1, QTRI_BASE_B1, 1'b1, AXI_DECERR);
    qtri_commit_step(2, QTRI_ROOT_B, QTRI_LEAF_B + 1, QTRI_BASE_B1, 1'b1, AXI_SLVERR);
    qtri_abort_step(3);

    // the scene on every context after all of it
    for (int c = 0; c < NUM_CTX; c++) begin
      longint fire;
      qtri_fresh_root(c, scene_root(), fire);
    end
    queue_scene(0, 255);
    wait_sent();
    full_finish("full_qtri_commit");
    qtri_check_verdict_wait();
  endtask

  // ---------------------------------------------------------------------------
  // Edges, reset and load on scenes quantized throughout
  // ---------------------------------------------------------------------------

  // Rays through the shared edges of closed meshes whose triangles lie in different quantized
  // leaves, then directions with signed zero and denormal components
  task automatic full_qtri_edges();
    int aimed;
    qtri_start();
    qtri_require_all();
    aimed = 0;
    foreach (brute[i]) if (brute[i].hit && ((brute[i].kind == KIND_EDGE) || (brute[i].kind == KIND_VERTEX))) aimed++;
    note($sformatf("%0d rays aimed at shared edges and vertices that float64 hits", aimed));
    random_backpressure();
    queue_scene();
    if (aimed == 0) fail("no ray aimed at a shared edge");
    queue_zero_dirs();
    wait_sent();
    full_finish("full_qtri_edges");
    qtri_count_seen();
    note($sformatf("%0d closest hits on quantized triangles", qtri_hits));
    if (qtri_hits == 0) fail("no closest hit on a quantized triangle");
  endtask

  // Resets while rays of every context wait for held verdicts on a quantized triangle, then new
  // rays on the same tree and on the scene
  task automatic qtri_reset_waiting();
    longint fire;
    int reset_cycles;
    int waiting;
    qtri_build_trees();
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < NUM_CTX; c++) qtri_fresh_root(c, QTRI_ROOT_A, fire);
      u_sink.hold_verdicts = '1;
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int i = 0; i < QTRI_STEP_RAYS; i++) begin
          u_ray.queue_ray(qtri_ray(c, 8'(1 << RAY_FLAG_FORCE_NON_OPAQUE)), 0, i == QTRI_STEP_RAYS - 1);
        end
      end
      wait_sent();
      waiting = 0;
      for (int wait_cycles = 0; (wait_cycles < QTRI_STEP_LIMIT) && (waiting < NUM_CTX * QTRI_STEP_RAYS);
           wait_cycles += 20) begin
        repeat (20) @(posedge clk);
        waiting = u_sink.verdicts.size();
      end
      repeat ($urandom_range(40, 1)) @(posedge clk);
      reset_cycles = $urandom_range(24, RESET_MIN_CYCLES);
      note($sformatf(
           "reset of %0d cycles with %0d rays open and %0d verdicts held on a quantized triangle",
           reset_cycles,
           live.size(),
           u_sink.verdicts.size()
           ));
      if (u_sink.verdicts.size() == 0) fail("no verdict held at the reset");
      reset_block(reset_cycles);
      u_sink.hold_verdicts = '0;
      wait_init();
      check_reset_regs();
      full_setup();
    end

    // the same tree and the scene after the last reset
    for (int c = 0; c < NUM_CTX; c++) begin
      qtri_fresh_root(c, QTRI_ROOT_A, fire);
      for (int i = 0; i < QTRI_STEP_RAYS; i++) begin
        u_ray.queue_ray(qtri_ray(c, 8'(1 << RAY_FLAG_FORCE_NON_OPAQUE)), 0, i == QTRI_STEP_RAYS - 1);
      end
    end
    wait_sent();
    drain("reset step tree");
    for (int c = 0; c < NUM_CTX; c++) qtri_fresh_root(c, scene_root(), fire);
    queue_scene(0, 255, 1);
    wait_sent();
    full_finish("full_qtri_reset");
  endtask

  // Resets in mid-traffic on the small team scene quantized throughout
  task automatic full_qtri_reset();
    full_reset();
    qtri_reset_waiting();
    qtri_survey();
    qtri_require_all();
    qtri_count_seen();
    note($sformatf("%0d closest hits on quantized triangles taken in the test", qtri_hits));
    if (qtri_hits == 0) fail("no closest hit on a quantized triangle");
  endtask

  // The verdict bound and an abort of rays waiting for verdicts, under the load of the non-opaque
  // scene quantized throughout
  task automatic full_qtri_load();
    full_abort_load();
    qtri_survey();
    qtri_require_all();
    qtri_count_seen();
    note($sformatf("%0d candidates on quantized triangles taken in the test", qtri_cands));
    if (qtri_cands == 0) fail("no candidate on a quantized triangle");
  endtask

  task automatic run_qtri_test(string name);
    case (name)
      "full_qtri": full_qtri();
      "full_qtri_errors": full_qtri_errors();
      "full_qtri_commit": full_qtri_commit();
      "full_qtri_edges": full_qtri_edges();
      "full_qtri_reset": full_qtri_reset();
      "full_qtri_load": full_qtri_load();
      default: $fatal(1, "no full-build test %s", name);
    endcase
  endtask
