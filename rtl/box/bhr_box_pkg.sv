// Box tester definitions
package bhr_box_pkg;
  import bhr_pkg::*;

  localparam int CHILD_IDX_W = $clog2(CHILDREN);

  // Lanes are indexed [child][axis][side], side 0 the lower plane
  typedef fp32_t [CHILDREN-1:0][2:0][1:0] plane_set_t;
  typedef fp32_t [CHILDREN-1:0][2:0] axis_set_t;
  typedef logic [CHILDREN-1:0][2:0][1:0] plane_flags_t;

  typedef struct packed {
    child_ref_t [CHILDREN-1:0]    child;
    child_planes_t [CHILDREN-1:0] planes;
    logic signed [7:0]            exp_z;
    logic signed [7:0]            exp_y;
    logic signed [7:0]            exp_x;
    vec3_t                        org;
  } node_fields_t;

  typedef struct packed {
    logic [SLOT_W-1:0]         slot;
    logic                      level;
    child_ref_t [CHILDREN-1:0] child;
    logic [CHILDREN-1:0]       live;
  } node_meta_t;

  typedef struct packed {
    logic [2:0] overflow;
    logic [2:0] rcp_sign;
    logic [2:0] rcp_denormal;
    fp32_t      tmin;
  } ray_slab_t;

  typedef struct packed {
    node_meta_t meta;
    ray_slab_t  ray;
  } to_span_t;

  // What the bracket needs beside each product
  typedef struct packed {
    to_span_t     fwd;
    plane_flags_t inf_nan;
    plane_flags_t inf_sign;
    plane_flags_t far_plane;
    plane_flags_t diff_finite;
    plane_flags_t diff_sign;
    logic [2:0]   factor_finite;
  } to_span_full_t;

endpackage
