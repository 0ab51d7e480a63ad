// Scene, stand-in decisions and traversal model of the scheduler testbench
package bhr_sched_tb_pkg;
  import bhr_pkg::*;

  localparam int MAX_RAYS = 8192;

  // Scene: box nodes, triangle records, quantized triangle lines, instance records, lines whose fill
  // fails

  typedef struct {child_ref_t child[CHILDREN];} node_t;

  typedef struct {
    line_ptr_t   blas_root;
    logic [31:0] inst_id;
  } inst_t;

  node_t box_nodes[line_ptr_t];
  inst_t inst_recs[line_ptr_t];
  bit tri_recs[line_ptr_t];
  bit qtri_lines[line_ptr_t];
  bit bad_lines[line_ptr_t];
  line_ptr_t next_line;
  line_ptr_t tlas_root;

  // A ray as the testbench sees it
  typedef struct {
    int          id;
    logic [1:0]  ctx;
    logic [7:0]  flags;
    fp32_t       tmin;
    fp32_t       tmax;
    fp32_t       ray_time;
    int unsigned seed;
    int          hit_percent;
    bit          coarse;
    bit          refill_error;
    bit          spill_error;
  } tb_ray_t;

  // One thing the scheduler asks for: a lookup of a line, or a procedural candidate. A motion
  // record is looked up as its line 0 and, when the mask passes, its line 1. Triangle i of a
  // quantized leaf is looked up as triangle i mod 4 of line pointer + i / 4.
  typedef enum int {
    OP_BOX     = 0,
    OP_TRI     = 1,
    OP_INST    = 2,
    OP_PROC    = 3,
    OP_MOTION0 = 4,
    OP_MOTION1 = 5,
    OP_QTRI    = 6
  } op_kind_e;

  // For a triangle of a leaf, its place in the leaf and the triangles after it
  typedef struct {
    op_kind_e    kind;
    line_ptr_t   line;
    logic        level;
    logic [31:0] inst_id;
    int          index;
    int          leaf_step;
    int          rest;
  } op_t;

  typedef struct {
    op_t         ops[$];
    status_e     status;
    fault_kind_e fault;
    int          fault_group;
    line_ptr_t   fault_line;
    int          spills;
    int          refills;
  } expect_t;

  // Hashing

  function automatic int unsigned mix(int unsigned a, int unsigned b, int unsigned c);
    int unsigned h;
    h = (a * 32'h9E37_79B1) ^ (b * 32'h85EB_CA77) ^ (c * 32'hC2B2_AE3D);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    h = h * 32'h297A_2D39;
    h = h ^ (h >> 15);
    return h;
  endfunction

  function automatic int unsigned line_key(line_ptr_t line);
    return line[31:0] ^ {30'd0, line[33:32]};
  endfunction

  // A distance between about 0.008 and 64, with every mantissa bit in use
  function automatic fp32_t distance_of(int unsigned h, bit allow_negative);
    logic       sign;
    logic [7:0] exponent;
    sign     = allow_negative && (h % 10 == 0);
    exponent = 8'(121 + (h >> 8) % 12);
    return {sign, exponent, 23'(mix(h, 7, 13))};
  endfunction

  // Coarse rays draw distances of either sign from a few values that differ only below the
  // kept bits of a stack entry, so that the rounding of the kept distance decides skips
  function automatic fp32_t distance_for(tb_ray_t ray, int unsigned h, bit allow_negative);
    if (!ray.coarse) return distance_of(h, allow_negative);
    return {1'(h >> 3), 8'(127 + (h >> 5) % 2), 3'(h >> 9), 11'd0, 9'(mix(h, 29, 31))};
  endfunction

  // Scene construction

  function automatic line_ptr_t new_line();
    line_ptr_t line;
    line      = next_line;
    next_line = next_line + 1;
    return line;
  endfunction

  function automatic child_ref_t ref_of(child_kind_e kind, line_ptr_t ptr, int count);
    child_ref_t child;
    child.kind     = kind;
    child.ptr      = ptr;
    child.count_m1 = COUNT_W'(count - 1);
    return child;
  endfunction

  function automatic child_ref_t tri_leaf(int count);
    line_ptr_t first;
    first = next_line;
    for (int i = 0; i < count; i++) tri_recs[new_line()] = 1;
    return ref_of(CHILD_TRI, first, count);
  endfunction

  // Four triangles to a line, in consecutive lines
  function automatic child_ref_t qtri_leaf(int count);
    line_ptr_t first;
    first = next_line;
    for (int i = 0; i < (count + 3) / 4; i++) qtri_lines[new_line()] = 1;
    return ref_of(CHILD_QTRI, first, count);
  endfunction

  function automatic child_ref_t proc_leaf(int prim);
    return ref_of(CHILD_PROC, line_ptr_t'(prim), 1);
  endfunction

  // A spine of box nodes, each with the next node and three leaves, so a ray that hits every
  // child pushes three entries a level
  function automatic line_ptr_t spine(int levels, int variant);
    line_ptr_t line;
    node_t     node;
    line = new_line();
    if (levels > 1) begin
      node.child[0] = ref_of(CHILD_BOX, spine(levels - 1, variant), 1);
    end else begin
      node.child[0] = tri_leaf(2);
    end
    node.child[1]   = tri_leaf(1 + (levels + variant) % 3);
    node.child[2]   = (levels % 4 == 1) ? proc_leaf(1000 * variant + levels) : tri_leaf(1);
    if ((levels + variant) % 5 == 0) begin
      node.child[3] = ref_of(CHILD_EMPTY, '0, 1);
    end else if ((levels + variant) % 3 == 0) begin
      node.child[3] = qtri_leaf(1 + (levels + 2 * variant) % 8);
    end else begin
      node.child[3] = tri_leaf(2);
    end
    box_nodes[line] = node;
    return line;
  endfunction

  // A node of quantized leaves of first to first + 3 triangles
  function automatic line_ptr_t qtri_node(int first);
    line_ptr_t line;
    node_t     node;
    line = new_line();
    for (int c = 0; c < CHILDREN; c++) node.child[c] = qtri_leaf(first + c);
    box_nodes[line] = node;
    return line;
  endfunction

  // Quantized leaves of one to eight triangles beside an FP32 leaf and a procedural leaf
  function automatic line_ptr_t qtri_tree(int prim);
    line_ptr_t line;
    node_t     node;
    line = new_line();
    node.child[0] = ref_of(CHILD_BOX, qtri_node(1), 1);
    node.child[1] = ref_of(CHILD_BOX, qtri_node(5), 1);
    node.child[2] = tri_leaf(2);
    node.child[3] = proc_leaf(prim);
    box_nodes[line] = node;
    return line;
  endfunction

  // Second line of the leaf of first + child triangles in the second node of a quantized tree
  function automatic line_ptr_t qtri_second_line(line_ptr_t tree, int child);
    return box_nodes[box_nodes[tree].child[1].ptr].child[child].ptr + 1;
  endfunction

  function automatic child_ref_t inst_leaf(line_ptr_t roots[$], int first_id);
    line_ptr_t first;
    first = next_line;
    foreach (roots[i]) begin
      inst_recs[new_line()] = '{blas_root: roots[i], inst_id: 32'(first_id + i)};
    end
    return ref_of(CHILD_INST, first, roots.size());
  endfunction

  // Motion records take two lines, and only line 0 is listed
  function automatic child_ref_t motion_leaf(line_ptr_t roots[$], int first_id);
    line_ptr_t first;
    first = next_line;
    foreach (roots[i]) begin
      inst_recs[new_line()] = '{blas_root: roots[i], inst_id: 32'(first_id + i)};
      void'(new_line());
    end
    return ref_of(CHILD_MINST, first, roots.size());
  endfunction

  // Lookup that a child leads to
  function automatic op_kind_e op_of_child(child_kind_e kind);
    case (kind)
      CHILD_BOX:   return OP_BOX;
      CHILD_TRI:   return OP_TRI;
      CHILD_INST:  return OP_INST;
      CHILD_MINST: return OP_MOTION0;
      CHILD_QTRI:  return OP_QTRI;
      default:     return OP_PROC;
    endcase
  endfunction

  // Lookup that a request of the scheduler names
  function automatic op_kind_e op_of_request(step_kind_e kind, inst_line_e line, tri_pick_t pick);
    case (kind)
      STEP_BOX: return OP_BOX;
      STEP_TRI: return pick.quant ? OP_QTRI : OP_TRI;
      default:
      case (line)
        INST_LINE_MOTION0: return OP_MOTION0;
        INST_LINE_MOTION1: return OP_MOTION1;
        default:           return OP_INST;
      endcase
    endcase
  endfunction

  function automatic void build_scene(bit with_bad_lines);
    line_ptr_t  blas_deep;
    line_ptr_t  blas_small;
    line_ptr_t  blas_bad;
    line_ptr_t  blas_moving;
    line_ptr_t  blas_quant;
    line_ptr_t  tlas_quant;
    line_ptr_t  top_spine;
    line_ptr_t  side;
    line_ptr_t  moving;
    child_ref_t motion_many;
    node_t      node;
    box_nodes.delete();
    inst_recs.delete();
    tri_recs.delete();
    qtri_lines.delete();
    bad_lines.delete();
    next_line = 34'h1_0000;

    // BLASes: a deep spine, a small node, and one whose root line may fail
    blas_deep = spine(7, 1);
    blas_small = new_line();
    node.child[0] = tri_leaf(3);
    node.child[1] = proc_leaf(77);
    node.child[2] = inst_leaf('{blas_small}, 900);
    node.child[3] = tri_leaf(1);
    box_nodes[blas_small] = node;
    blas_bad = spine(2, 2);
    if (with_bad_lines) bad_lines[blas_bad] = 1;

    // A BLAS of quantized leaves, the second line of its leaf of eight failing
    blas_quant = qtri_tree(79);
    if (with_bad_lines) bad_lines[qtri_second_line(blas_quant, 3)] = 1;

    // A BLAS node with a motion instance child, which counts as empty there
    blas_moving = new_line();
    node.child[0] = tri_leaf(2);
    node.child[1] = motion_leaf('{blas_small}, 700);
    node.child[2] = tri_leaf(1);
    node.child[3] = proc_leaf(78);
    box_nodes[blas_moving] = node;

    // TLAS node with motion leaves of three records and of one, the first with failing lines
    moving = new_line();
    motion_many = motion_leaf('{blas_moving, blas_deep, blas_small}, 300);
    node.child[0] = motion_many;
    node.child[1] = motion_leaf('{blas_moving}, 400);
    node.child[2] = tri_leaf(2);
    node.child[3] = ref_of(CHILD_BOX, spine(3, 3), 1);
    box_nodes[moving] = node;
    if (with_bad_lines) begin
      bad_lines[motion_many.ptr+3] = 1;
      bad_lines[motion_many.ptr+4] = 1;
    end

    // TLAS: a deep spine, an instance leaf of four, a side node with a triangle leaf
    top_spine = spine(9, 0);
    side = new_line();
    node.child[0] = inst_leaf('{blas_small, blas_deep}, 500);
    node.child[1] = tri_leaf(4);
    node.child[2] = ref_of(CHILD_BOX, moving, 1);
    node.child[3] = proc_leaf(9);
    box_nodes[side] = node;
    if (with_bad_lines) bad_lines[box_nodes[side].child[1].ptr+2] = 1;

    // TLAS: quantized leaves, the second line of the leaf of seven failing
    tlas_quant = qtri_tree(10);
    if (with_bad_lines) bad_lines[qtri_second_line(tlas_quant, 2)] = 1;

    tlas_root = new_line();
    node.child[0] = ref_of(CHILD_BOX, top_spine, 1);
    node.child[1] = inst_leaf('{blas_deep, blas_small, blas_bad, blas_quant}, 100);
    node.child[2] = ref_of(CHILD_BOX, side, 1);
    node.child[3] = ref_of(CHILD_BOX, tlas_quant, 1);
    box_nodes[tlas_root] = node;
  endfunction

  // Stand-in decisions, the same for the model and for the stand-ins

  // Box tester: the hit children and their entry distances, nearest first
  function automatic void box_hits(input tb_ray_t ray, input line_ptr_t line, output int num_hit,
                                   output child_ref_t child[CHILDREN],
                                   output fp32_t entry[CHILDREN]);
    node_t      node;
    child_ref_t hit_child[CHILDREN];
    fp32_t      hit_entry[CHILDREN];
    int         hit_index[CHILDREN];
    node    = box_nodes[line];
    num_hit = 0;
    for (int c = 0; c < CHILDREN; c++) begin
      int unsigned h;
      h = mix(ray.seed, line_key(line), 32'(c));
      if (node.child[c].kind inside {CHILD_BOX, CHILD_TRI, CHILD_INST, CHILD_PROC, CHILD_MINST,
                                     CHILD_QTRI} &&
          int'(h % 100) < ray.hit_percent) begin
        hit_child[num_hit] = node.child[c];
        hit_entry[num_hit] = distance_for(ray, mix(h, 3, 5), 1'b1);
        hit_index[num_hit] = c;
        num_hit++;
      end
    end

    // Sort by entry, the lower child index first among equal entries
    for (int i = 1; i < num_hit; i++) begin
      for (int j = i; j > 0; j--) begin
        if (fp_lt(hit_entry[j], hit_entry[j-1])) begin
          child_ref_t child_swap;
          fp32_t      entry_swap;
          int         index_swap;
          child_swap     = hit_child[j];
          hit_child[j]   = hit_child[j-1];
          hit_child[j-1] = child_swap;
          entry_swap     = hit_entry[j];
          hit_entry[j]   = hit_entry[j-1];
          hit_entry[j-1] = entry_swap;
          index_swap     = hit_index[j];
          hit_index[j]   = hit_index[j-1];
          hit_index[j-1] = index_swap;
        end
      end
    end
    for (int c = 0; c < CHILDREN; c++) begin
      child[c] = (c < num_hit) ? hit_child[c] : '0;
      entry[c] = (c < num_hit) ? hit_entry[c] : '0;
    end
  endfunction

  // Triangle tester: whether the record, or triangle index of a quantized line, is hit and where.
  // An index of -1 names an FP32 record.
  function automatic bit tri_hit(input tb_ray_t ray, input line_ptr_t line, input int index,
                                 output fp32_t t);
    int unsigned h;
    h = mix(ray.seed, line_key(line), 32'(101 + 16 * (index + 1)));
    t = distance_for(ray, mix(h, 11, 17), 1'b0);
    return h % 100 < 45;
  endfunction

  // Instance mask test, on the record's line 0 for a motion record
  function automatic bit inst_enter(input tb_ray_t ray, input line_ptr_t line);
    return mix(ray.seed, line_key(line), 32'd202) % 100 < 75;
  endfunction

  // Shader verdict on a procedural candidate: 0 ignore, 1 accept, 2 terminate
  function automatic int proc_verdict(input tb_ray_t ray, input line_ptr_t prim,
                                      input logic [31:0] inst_id, output fp32_t t);
    int unsigned h;
    h = mix(ray.seed, line_key(prim) ^ inst_id, 32'd303);
    t = distance_for(ray, mix(h, 19, 23), 1'b0);
    case (h % 8)
      0, 1, 2: return 1;
      3:       return 2;
      default: return 0;
    endcase
  endfunction

  // Hit unit: accept a hit in [tmin, closest], a closer one becomes the closest; tells whether
  // the hit was accepted and whether it ends the ray
  function automatic bit accept_hit(input tb_ray_t ray, input fp32_t t, input bit terminate,
                                    inout fp32_t closest, inout bit has_hit);
    bit first;
    if (fp_lt(t, ray.tmin) || fp_lt(closest, t)) return 0;
    first = !has_hit;
    if (fp_lt(t, closest)) closest = t;
    has_hit = 1;
    return terminate || (ray.flags[RAY_FLAG_TERMINATE_FIRST] && first);
  endfunction

  // Traversal model, from the traversal rules of the specification. The remaining records
  // of an entered instance leaf take one stack entry, pushed below the BLAS entries at the
  // first BLAS box result with hits, and are never skipped.

  typedef struct {
    child_ref_t child;
    logic       level;
    fp32_t      distance;
  } model_entry_t;

  function automatic fp32_t keep_bits(fp32_t distance);
    logic [22:0] key;
    key = distance[31:9];
    if (distance[31] && distance[8:0] != '0) key[21:0] = key[21:0] + 1'b1;
    return {key, 9'd0};
  endfunction

  function automatic expect_t simulate(tb_ray_t ray, int capacity);
    expect_t             result;
    model_entry_t        stack         [$];
    int                  depth;
    int                  groups;
    fp32_t               closest;
    bit                  has_hit;
    bit                  cursor_held;
    bit                  cursor_motion;
    line_ptr_t           cursor_line;
    int                  cursor_rest;
    logic         [31:0] inst_id;
    op_kind_e            kind;
    line_ptr_t           line;
    int                  rest;
    int                  leaf_step;
    logic                level;
    bit                  done;
    bit                  need_pop;

    result.ops.delete();
    result.status  = ST_HIT;
    result.fault   = FAULT_NONE;
    result.spills  = 0;
    result.refills = 0;
    depth          = 0;
    groups         = 0;
    closest        = ray.tmax;
    has_hit        = 0;
    cursor_held    = 0;
    cursor_motion  = 0;
    inst_id        = INST_NONE;
    kind           = OP_BOX;
    line           = tlas_root;
    rest           = 0;
    leaf_step      = 0;
    level          = 0;
    done           = 0;

    for (int guard = 0; guard < 100000 && !done; guard++) begin
      op_t op;
      need_pop = 0;
      op.kind      = kind;
      op.line      = (kind == OP_QTRI) ? line + line_ptr_t'(leaf_step / 4) : line;
      op.level     = level;
      op.inst_id   = (kind == OP_PROC) ? (level ? inst_id : INST_NONE) : 32'd0;
      op.index     = (kind == OP_QTRI) ? leaf_step % 4 : 0;
      op.leaf_step = (kind == OP_QTRI) ? leaf_step : 0;
      op.rest      = rest;

      // Skipped procedural leaves are popped past without a request
      if (kind == OP_PROC && ray.flags[RAY_FLAG_SKIP_PROCEDURAL]) begin
        need_pop = 1;
      end else begin
        result.ops.push_back(op);
      end

      if (need_pop) begin
      end else if (kind != OP_PROC && bad_lines.exists(op.line)) begin
        result.status     = ST_FAULT;
        result.fault      = FAULT_FILL;
        result.fault_line = op.line;
        done              = 1;
      end else if (kind == OP_BOX) begin
        int         num_hit;
        child_ref_t child   [CHILDREN];
        fp32_t      entry   [CHILDREN];
        int         pushes;
        box_hits(ray, line, num_hit, child, entry);

        // An instance child of a BLAS node counts as empty
        if (level) begin
          int kept;
          kept = 0;
          for (int c = 0; c < num_hit; c++) begin
            if (!(child[c].kind inside {CHILD_INST, CHILD_MINST})) begin
              child[kept] = child[c];
              entry[kept] = entry[c];
              kept++;
            end
          end
          num_hit = kept;
        end
        if (num_hit == 0) begin
          if (cursor_held) begin
            cursor_held = 0;
            kind        = cursor_motion ? OP_MOTION0 : OP_INST;
            line        = cursor_line;
            rest        = cursor_rest;
            level       = 0;
          end else begin
            need_pop = 1;
          end
        end else begin
          pushes = num_hit - 1 + int'(cursor_held);
          if (depth + pushes > STACK_DEPTH) begin
            if (groups >= capacity) begin
              result.status      = ST_FAULT;
              result.fault       = FAULT_OVERFLOW;
              result.fault_group = groups;
              done               = 1;
            end else begin
              groups++;
              depth -= SPILL_GROUP;
              result.spills++;
            end
          end
          if (!done) begin
            if (cursor_held) begin
              child_kind_e cursor_kind;
              cursor_kind = cursor_motion ? CHILD_MINST : CHILD_INST;
              stack.push_back('{child: ref_of(cursor_kind, cursor_line, cursor_rest + 1),
                              level: 0, distance: FP_NEG_INF});
              cursor_held = 0;
            end
            for (int c = num_hit - 1; c >= 1; c--) begin
              stack.push_back('{child: child[c], level: level, distance: keep_bits(entry[c])});
            end
            depth += pushes;
            kind      = op_of_child(child[0].kind);
            line      = child[0].ptr;
            rest      = int'(child[0].count_m1);
            leaf_step = 0;
          end
        end
      end else if (kind == OP_TRI) begin
        fp32_t t;
        if (tri_hit(ray, line, -1, t) && accept_hit(ray, t, 1'b0, closest, has_hit)) begin
          done = 1;
        end else if (rest > 0) begin
          line = line + 1;
          rest--;
        end else begin
          need_pop = 1;
        end
      end else if (kind == OP_QTRI) begin
        fp32_t t;
        if (tri_hit(ray, op.line, op.index, t) && accept_hit(ray, t, 1'b0, closest, has_hit)) begin
          done = 1;
        end else if (rest > 0) begin
          leaf_step++;
          rest--;
        end else begin
          need_pop = 1;
        end
      end else if (kind == OP_MOTION0) begin
        // A passing mask reads line 1 of the same record, a failing one goes two lines on
        if (inst_enter(ray, line)) begin
          kind = OP_MOTION1;
          line = line + 1;
        end else if (rest > 0) begin
          line = line + 2;
          rest--;
        end else begin
          need_pop = 1;
        end
      end else if (kind == OP_INST || kind == OP_MOTION1) begin
        line_ptr_t record;
        record = (kind == OP_MOTION1) ? line - 1 : line;
        if (kind == OP_MOTION1 || inst_enter(ray, line)) begin
          if (rest > 0) begin
            cursor_held   = 1;
            cursor_motion = kind == OP_MOTION1;
            cursor_line   = line + 1;
            cursor_rest   = rest - 1;
          end
          inst_id = inst_recs[record].inst_id;
          kind    = OP_BOX;
          line    = inst_recs[record].blas_root;
          rest    = 0;
          level   = 1;
        end else if (rest > 0) begin
          line = line + 1;
          rest--;
        end else begin
          need_pop = 1;
        end
      end else begin
        fp32_t t;
        int    verdict;
        verdict = proc_verdict(ray, line, level ? inst_id : INST_NONE, t);
        if (verdict != 0 && accept_hit(ray, t, verdict == 2, closest, has_hit)) begin
          done = 1;
        end else begin
          need_pop = 1;
        end
      end

      // Pop, skipping entries beyond the closest hit, refilling from memory when empty
      while (need_pop && !done) begin
        model_entry_t popped;
        if (depth == 0) begin
          if (groups == 0) begin
            done = 1;
            break;
          end
          if (ray.refill_error && result.refills == 0) begin
            result.status      = ST_FAULT;
            result.fault       = FAULT_REFILL;
            result.fault_group = groups - 1;
            done               = 1;
            break;
          end
          groups--;
          depth = SPILL_GROUP;
          result.refills++;
        end
        popped = stack.pop_back();
        depth--;
        if (fp_lt(
                closest, popped.distance
            ) || (ray.flags[RAY_FLAG_SKIP_PROCEDURAL] && popped.child.kind == CHILD_PROC)) begin
          continue;
        end
        need_pop  = 0;
        kind      = op_of_child(popped.child.kind);
        line      = popped.child.ptr;
        rest      = int'(popped.child.count_m1);
        leaf_step = 0;
        level     = popped.level;
      end
    end
    return result;
  endfunction

endpackage
