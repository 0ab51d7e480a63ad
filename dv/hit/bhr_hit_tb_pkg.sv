// Hit unit testbench reference
package bhr_hit_tb_pkg;
  import bhr_pkg::*;

  // Closest hit kept by the reference
  typedef struct packed {
    logic        front_face;
    logic [31:0] inst_id;
    logic [31:0] prim_id;
    logic [31:0] v;
    logic [31:0] u;
    logic [31:0] t;
  } ref_hit_t;

  localparam logic [31:0] NAN_BITS = 32'h7fc0_0000;
  localparam logic [31:0] INF_BITS = 32'h7f80_0000;

  function automatic bit is_nan(logic [31:0] value);
    return (value[30:23] == 8'hff) && (value[22:0] != '0);
  endfunction

  // Map a non-NaN binary32 value to an integer of the same order; both zeros map to 0
  function automatic longint order_key(logic [31:0] value);
    longint magnitude;
    magnitude = longint'(value[30:0]);
    return value[31] ? -magnitude : magnitude;
  endfunction

  function automatic bit below(logic [31:0] a, logic [31:0] b);
    return order_key(a) < order_key(b);
  endfunction

  function automatic bit same(logic [31:0] a, logic [31:0] b);
    return order_key(a) == order_key(b);
  endfunction

  // A hit replaces the closest one when there is none, when it is nearer, or on an equal t when
  // its primitive and then its instance are lower
  function automatic bit replaces(bit has_hit, ref_hit_t best, logic [31:0] t, logic [31:0] prim_id,
                                  logic [31:0] inst_id);
    if (!has_hit) return 1'b1;
    if (below(t, best.t)) return 1'b1;
    if (!same(t, best.t)) return 1'b0;
    if (prim_id != best.prim_id) return prim_id < best.prim_id;
    return inst_id < best.inst_id;
  endfunction

  // Procedural distance within [tmin, tc]
  function automatic bit in_range(logic [31:0] t, logic [31:0] tmin, logic [31:0] tc);
    if (is_nan(t)) return 1'b0;
    return !below(t, tmin) && !below(tc, t);
  endfunction

  // Result of a ray ended with the given status
  function automatic hit_t expected_result(logic [TAG_W-1:0] tag, logic [CTX_W-1:0] ctx,
                                           logic epoch, status_e status, bit has_hit,
                                           ref_hit_t best);
    hit_t result;
    result = '0;
    result.tag = tag;
    result.ctx = ctx;
    result.epoch = epoch;
    result.inst_id = 32'hffff_ffff;
    if (status == ST_HIT && !has_hit) begin
      result.status = ST_MISS;
    end else begin
      result.status = status;
    end
    if (result.status == ST_HIT) begin
      result.t = best.t;
      result.u = best.u;
      result.v = best.v;
      result.prim_id = best.prim_id;
      result.inst_id = best.inst_id;
      result.front_face = best.front_face;
    end
    return result;
  endfunction

endpackage
