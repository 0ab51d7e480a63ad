// Bharal-RTU shared definitions
package bhr_pkg;

  // Build variants
  typedef enum logic {
    BUILD_FULL = 1'b0,
    BUILD_SORT = 1'b1
  } build_e;

  // Contexts, slots, store and bins
  localparam int NUM_CTX = 4;
  localparam int CTX_W = 2;
  localparam int NUM_SLOTS = 256;
  localparam int SLOT_W = 8;
  localparam int STORE_DEPTH_FULL = 1024;
  localparam int STORE_DEPTH_SORT = 2048;
  localparam int STORE_IDX_W = 11;
  localparam int NUM_BINS_FULL = 64;
  localparam int NUM_BINS_SORT = 128;
  localparam int BIN_W = 7;
  localparam int BIN_FIELD_W = 8;
  localparam int BIN_LOG2_W = 3;
  localparam int PACKET_MAX = 16;
  localparam int PKT_COUNT_W = 5;
  localparam int THRESHOLD_SMALL = 8;
  localparam int THRESHOLD_LARGE = 16;
  localparam int AGE_W = 16;
  localparam int QUOTA_W = 9;
  localparam int INFLIGHT_W = 12;
  localparam int SEQ_W = 16;
  localparam int STACK_DEPTH = 8;
  localparam int SPILL_GROUP = 4;

  function automatic int store_depth(build_e build);
    return (build == BUILD_SORT) ? STORE_DEPTH_SORT : STORE_DEPTH_FULL;
  endfunction

  function automatic int num_bins(build_e build);
    return (build == BUILD_SORT) ? NUM_BINS_SORT : NUM_BINS_FULL;
  endfunction

  // Lists released per cycle: the sort-only build has twice the open lists
  function automatic int releases_per_cycle(build_e build);
    return (build == BUILD_SORT) ? 3 : 2;
  endfunction

  // Memory and bus widths
  localparam int ADDR_W = 40;
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFFSET_W = 6;
  localparam int LINE_PTR_W = ADDR_W - LINE_OFFSET_W;
  localparam int LINE_W = 512;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 6;
  localparam int AXI_LEN_W = 8;
  localparam int BEATS_PER_LINE = LINE_W / AXI_DATA_W;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_PTR_W-1:0] line_ptr_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [AXI_DATA_W-1:0] axi_data_t;

  // AXI response codes
  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_16B = 3'd4;

  // AXI ID map
  localparam int AXI_RID_FILL_BASE = 0;
  localparam int NUM_MSHR = 32;
  localparam int AXI_RID_REFILL_BASE = 32;
  localparam int NUM_REFILL_IDS = 16;
  localparam int AXI_WID_SPILL_BASE = 0;
  localparam int NUM_SPILL_IDS = 16;
  localparam int AXI_WID_PACKET_BASE = 16;

  // FP32 and rounding
  localparam int FP_W = 32;
  localparam int FP_EXP_W = 8;
  localparam int FP_MAN_W = 23;
  typedef logic [FP_W-1:0] fp32_t;

  localparam fp32_t FP_POS_ZERO = 32'h0000_0000;
  localparam fp32_t FP_NEG_ZERO = 32'h8000_0000;
  localparam fp32_t FP_ONE = 32'h3f80_0000;
  localparam fp32_t FP_TWO = 32'h4000_0000;
  localparam fp32_t FP_MAX = 32'h7f7f_ffff;
  localparam fp32_t FP_POS_INF = 32'h7f80_0000;
  localparam fp32_t FP_NEG_INF = 32'hff80_0000;
  localparam fp32_t FP_QNAN = 32'h7fc0_0000;

  typedef enum logic [1:0] {
    RM_RNE = 2'd0,
    RM_RTZ = 2'd1,
    RM_RDN = 2'd2,
    RM_RUP = 2'd3
  } round_mode_e;

  // Fixed latencies of the FP32 library, in cycles from operands to result
  localparam int FP_ADD_LAT = 3;
  localparam int FP_MUL_LAT = 4;
  localparam int FP_RCP_LAT = 10;
  localparam int FP_FIX_LAT = 1;
  localparam int RAY_SETUP_LAT = 1 + FP_RCP_LAT + 1 + FP_MUL_LAT;

  // Triangle tester, from the pop to the result: read and permute, then the operation chain of the
  // test (subtract, shear product, shear subtract, edge products, edge subtract, two determinant
  // adds, reciprocal, scale). The range check lies on the output path.
  localparam int TRI_LAT = 2 + 5 * FP_ADD_LAT + 3 * FP_MUL_LAT + FP_RCP_LAT;

  // Reciprocal table index width and outward widening of slab distances
  localparam int RCP_TABLE_BITS = 7;
  localparam int SLAB_WIDEN_ULPS = 4;

  typedef struct packed {
    fp32_t z;
    fp32_t y;
    fp32_t x;
  } vec3_t;

  // Ray at the intake, 384 bits
  localparam int RAY_W = 384;
  localparam int TAG_W = 16;
  localparam int RAY_USER_W = 62;

  localparam int RAY_FLAG_TERMINATE_FIRST = 0;
  localparam int RAY_FLAG_CULL_BACK = 1;
  localparam int RAY_FLAG_CULL_FRONT = 2;
  localparam int RAY_FLAG_FORCE_OPAQUE = 3;
  localparam int RAY_FLAG_FORCE_NON_OPAQUE = 4;
  localparam int RAY_FLAG_SKIP_PROCEDURAL = 5;

  // Only the full build reads ray_time, which the sort-only build carries as user bits
  typedef struct packed {
    logic [RAY_USER_W-1:0] user;
    fp32_t                 ray_time;
    logic [CTX_W-1:0]      ctx;
    logic [7:0]            flags;
    logic [7:0]            mask;
    logic [TAG_W-1:0]      tag;
    fp32_t                 tmax;
    vec3_t                 dir;
    fp32_t                 tmin;
    vec3_t                 org;
  } ray_t;

  // Result status
  typedef enum logic [2:0] {
    ST_MISS    = 3'd0,
    ST_HIT     = 3'd1,
    ST_INVALID = 3'd2,
    ST_ABORTED = 3'd3,
    ST_FAULT   = 3'd4
  } status_e;

  localparam logic [31:0] INST_NONE = 32'hffff_ffff;

  // Hit return, 192 bits
  localparam int HIT_W = 192;

  typedef struct packed {
    logic [8:0]       rsvd;
    logic             epoch;
    logic             front_face;
    status_e          status;
    logic [CTX_W-1:0] ctx;
    logic [TAG_W-1:0] tag;
    logic [31:0]      inst_id;
    logic [31:0]      prim_id;
    fp32_t            v;
    fp32_t            u;
    fp32_t            t;
  } hit_t;

  // Candidate port, 192 bits
  localparam int CAND_W = 192;

  typedef enum logic {
    CAND_TRIANGLE   = 1'b0,
    CAND_PROCEDURAL = 1'b1
  } cand_kind_e;

  typedef struct packed {
    logic [3:0]        rsvd;
    logic [SLOT_W-1:0] slot;
    logic              front_face;
    cand_kind_e        kind;
    logic [CTX_W-1:0]  ctx;
    logic [TAG_W-1:0]  tag;
    logic [31:0]       inst_id;
    logic [31:0]       prim_id;
    fp32_t             v;
    fp32_t             u;
    fp32_t             t;
  } cand_t;

  // Verdict port, 64 bits
  localparam int VERDICT_W = 64;

  typedef enum logic [1:0] {
    VERDICT_IGNORE    = 2'd0,
    VERDICT_ACCEPT    = 2'd1,
    VERDICT_TERMINATE = 2'd2
  } verdict_kind_e;

  typedef struct packed {
    logic [21:0]       rsvd;
    verdict_kind_e     kind;
    logic [SLOT_W-1:0] slot;
    fp32_t             t;
  } verdict_t;

  // Node children
  typedef enum logic [2:0] {
    CHILD_EMPTY = 3'd0,
    CHILD_BOX   = 3'd1,
    CHILD_TRI   = 3'd2,
    CHILD_INST  = 3'd3,
    CHILD_PROC  = 3'd4,
    CHILD_MINST = 3'd5,
    CHILD_QTRI  = 3'd6
  } child_kind_e;

  localparam int CHILDREN = 4;
  localparam int COUNT_W = 3;

  typedef struct packed {
    logic [COUNT_W-1:0] count_m1;
    child_kind_e        kind;
    line_ptr_t          ptr;
  } child_ref_t;

  typedef struct packed {
    logic [7:0] hi_z;
    logic [7:0] lo_z;
    logic [7:0] hi_y;
    logic [7:0] lo_y;
    logic [7:0] hi_x;
    logic [7:0] lo_x;
  } child_planes_t;

  // Box node, one 64-byte line
  typedef struct packed {
    logic [31:0]                  rsvd_hi;
    child_ref_t [CHILDREN-1:0]    child;
    child_planes_t [CHILDREN-1:0] planes;
    logic [7:0]                   rsvd_lo;
    logic signed [7:0]            exp_z;
    logic signed [7:0]            exp_y;
    logic signed [7:0]            exp_x;
    vec3_t                        org;
  } box_node_t;

  // Triangle record, one 64-byte line
  localparam int TRI_FLAG_OPAQUE = 0;

  typedef struct packed {
    logic [183:0] rsvd;
    logic [7:0]   flags;
    logic [31:0]  prim_id;
    vec3_t        v2;
    vec3_t        v1;
    vec3_t        v0;
  } tri_rec_t;

  // Quantized triangle line: four triangles over six vertices, each vertex component an unsigned
  // offset scaled by 2^exp from the line's origin
  localparam int QTRI_PER_LINE = 4;
  localparam int QTRI_INDEX_W = 2;
  localparam int QTRI_VERTICES = 6;
  localparam int QTRI_VERTEX_W = 3;
  localparam int QTRI_OFFSET_W = 16;

  typedef struct packed {
    logic [QTRI_OFFSET_W-1:0] z;
    logic [QTRI_OFFSET_W-1:0] y;
    logic [QTRI_OFFSET_W-1:0] x;
  } qvertex_t;

  // An index of 6 or 7 makes the triangle a miss
  typedef struct packed {
    logic [QTRI_VERTEX_W-1:0] v2;
    logic [QTRI_VERTEX_W-1:0] v1;
    logic [QTRI_VERTEX_W-1:0] v0;
  } qtri_index_t;

  typedef struct packed {
    logic [27:0]                       rsvd;
    qtri_index_t [QTRI_PER_LINE-1:0]   index;
    qvertex_t [QTRI_VERTICES-1:0]      vertex;
    logic [31:0]                       prim_base;
    logic [7:0]                        opaque;
    logic signed [7:0]                 exp_z;
    logic signed [7:0]                 exp_y;
    logic signed [7:0]                 exp_x;
    vec3_t                             org;
  } qtri_line_t;

  // Instance record, one 64-byte line
  localparam int INST_FLAG_CULL_DISABLE = 0;
  localparam int INST_FLAG_FLIP_FACING = 1;
  localparam int INST_FLAG_FORCE_OPAQUE = 2;
  localparam int INST_FLAG_FORCE_NON_OPAQUE = 3;
  localparam int XFORM_ROWS = 3;
  localparam int XFORM_COLS = 4;

  typedef struct packed {
    logic [15:0]                        rsvd_hi;
    logic [7:0]                         flags;
    logic [7:0]                         mask;
    logic [31:0]                        inst_id;
    logic [63-LINE_PTR_W:0]             rsvd_root;
    line_ptr_t                          blas_root;
    fp32_t [XFORM_ROWS*XFORM_COLS-1:0]  xform;
  } inst_rec_t;

  // Short-stack entry, 64 bits; the entry distance keeps bits 31:9, rounded toward minus infinity
  localparam int ENTRY_KEEP_W = 23;
  localparam int STACK_ENTRY_W = 64;

  typedef struct packed {
    logic [ENTRY_KEEP_W-1:0] entry_hi;
    logic                    level;
    child_ref_t              child;
  } stack_entry_t;

  // Sort-only ring entry header, first 16 bytes of a 1 KB entry
  localparam int RING_ENTRY_BYTES = 1024;
  localparam int RING_ENTRY_OFFSET_W = 10;
  localparam int RING_PTR_W = 32;
  localparam int RING_LOG2_W = 5;
  localparam int RING_LOG2_MAX = 16;
  localparam int RAY_BEATS = RAY_W / AXI_DATA_W;

  typedef struct packed {
    logic [63:0]      rsvd_hi;
    logic [31:0]      seq;
    logic [7:0]       rsvd_b3;
    logic [7:0]       count;
    logic [7:0]       bin;
    logic [4:0]       rsvd_b0;
    logic             epoch;
    logic [CTX_W-1:0] ctx;
  } ring_hdr_t;

  // Sort key
  localparam int GRID_BITS_MIN = 2;
  localparam int GRID_BITS_MAX = 4;
  localparam int GRID_FIELD_W = 3;
  localparam int MORTON_W = 3 * GRID_BITS_MAX;
  localparam int OCTANT_W = 3;
  localparam int FACE_W = 2;
  localparam int FACE_COORD_W = 2;

  typedef struct packed {
    logic [FACE_COORD_W-1:0] v;
    logic [FACE_COORD_W-1:0] u;
    logic [FACE_W-1:0]       face;
    logic [OCTANT_W-1:0]     octant;
    logic [MORTON_W-1:0]     morton;
  } sort_key_t;

  localparam int KEY_W = $bits(sort_key_t);

  // Banked per-context configuration (one copy per epoch)
  typedef struct packed {
    vec3_t                                scene_min;
    vec3_t                                rcp_extent;
    logic [2:0][GRID_FIELD_W-1:0]         grid_bits;
    logic [KEY_W-1:0]                     hash_mask;
    logic [BIN_FIELD_W-1:0]               bin_base;
    logic [BIN_LOG2_W-1:0]                bin_log2;
    logic                                 threshold16;
    logic                                 bypass;
    logic [AGE_W-1:0]                     age_limit;
    line_ptr_t                            tlas_root;
  } ctx_cfg_t;

  // Ring configuration, one copy per context, loaded only while the ring is idle
  typedef struct packed {
    addr_t                  base;
    logic [RING_LOG2_W-1:0] log2_entries;
    logic [RING_PTR_W-1:0]  watermark;
  } ring_cfg_t;

  // Unbanked configuration
  typedef struct packed {
    addr_t                                spill_base;
    logic [15:0]                          spill_stride;
    logic [STORE_IDX_W:0]                 store_hwm;
    logic [NUM_CTX-1:0][QUOTA_W-1:0]      quota;
  } global_cfg_t;

  // Fault kinds, as recorded per context
  typedef enum logic [2:0] {
    FAULT_NONE     = 3'd0,
    FAULT_FILL     = 3'd1,
    FAULT_REFILL   = 3'd2,
    FAULT_SPILL    = 3'd3,
    FAULT_PACKET   = 3'd4,
    FAULT_OVERFLOW = 3'd5
  } fault_kind_e;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    fault_kind_e      kind;
    axi_resp_e        resp;
    addr_t            addr;
  } fault_evt_t;

  // Key generator to bin manager
  typedef struct packed {
    ray_t                 ray;
    logic [BIN_W-1:0]     bin;
    logic                 epoch;
  } keyed_ray_t;

  // Packet drain, one ray per beat
  typedef struct packed {
    ray_t                   ray;
    logic                   epoch;
    logic [BIN_W-1:0]       bin;
    logic [PKT_COUNT_W-1:0] count;
    logic                   sop;
    logic                   eop;
  } pkt_ray_t;

  // Traversal: steps and lookups
  typedef enum logic [1:0] {
    STEP_BOX  = 2'd0,
    STEP_TRI  = 2'd1,
    STEP_INST = 2'd2
  } step_kind_e;

  // Line of an instance record: a static record, or line 0 or line 1 of a motion record
  typedef enum logic [1:0] {
    INST_LINE_STATIC  = 2'd0,
    INST_LINE_MOTION0 = 2'd1,
    INST_LINE_MOTION1 = 2'd2
  } inst_line_e;

  // Triangle of a triangle step's line: an FP32 record, or triangle index of a quantized line
  typedef struct packed {
    logic                    quant;
    logic [QTRI_INDEX_W-1:0] index;
  } tri_pick_t;

  // The record line matters to instance steps only and is INST_LINE_STATIC on the others, and the
  // triangle pick matters to triangle steps only and is zero on the others
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [CTX_W-1:0]  ctx;
    logic              level;
    step_kind_e        kind;
    inst_line_e        inst_line;
    tri_pick_t         tri_pick;
    line_ptr_t         line;
  } lookup_req_t;

  // Fill error, one per waiting slot
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    axi_resp_e         resp;
  } fill_fault_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              level;
    box_node_t         node;
  } box_in_t;

  // A quantized line arrives in the bits of rec, with the pick naming its triangle
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              level;
    tri_pick_t         pick;
    tri_rec_t          rec;
  } tri_in_t;

  // Line 1 of a motion record holds the time-1 matrix in the bits of xform and nothing else
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    inst_line_e        line;
    inst_rec_t         rec;
  } inst_in_t;

  // Per-slot ray copies held by the testers
  typedef enum logic [1:0] {
    AXIS_X = 2'd0,
    AXIS_Y = 2'd1,
    AXIS_Z = 2'd2
  } axis_e;

  typedef struct packed {
    logic [2:0] rcp_overflow;
    vec3_t      rcp;
    fp32_t      tmin;
    vec3_t      org;
  } box_ray_t;

  typedef struct packed {
    logic [31:0] inst_id;
    logic [7:0]  inst_flags;
    logic [7:0]  ray_flags;
    axis_e       kx;
    axis_e       ky;
    axis_e       kz;
    fp32_t       shear_x;
    fp32_t       shear_y;
    fp32_t       shear_z;
    fp32_t       tmin;
    vec3_t       org;
  } tri_ray_t;

  typedef struct packed {
    fp32_t      ray_time;
    logic [7:0] mask;
    logic [7:0] flags;
    fp32_t      tmin;
    vec3_t      dir;
    vec3_t      org;
  } world_ray_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    world_ray_t        ray;
  } world_ray_wr_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    box_ray_t          box_ray;
    tri_ray_t          tri_ray;
  } ray_setup_wr_t;

  // Tester results
  typedef struct packed {
    logic [SLOT_W-1:0]               slot;
    logic                            level;
    logic [2:0]                      num_hit;
    child_ref_t [CHILDREN-1:0]       child;
    fp32_t [CHILDREN-1:0]            entry;
  } box_res_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              hit;
    logic              opaque;
    logic              front_face;
    logic [31:0]       prim_id;
    logic [31:0]       inst_id;
    fp32_t             v;
    fp32_t             u;
    fp32_t             t;
  } tri_res_t;

  // A passing mask on line 0 of a motion record answers with more set and enter clear
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              enter;
    logic              more;
    logic [31:0]       inst_id;
    logic [7:0]        inst_flags;
    line_ptr_t         blas_root;
  } inst_res_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [31:0]       prim_id;
    logic [31:0]       inst_id;
  } proc_req_t;

  // Scheduler and hit unit
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0]  tag;
    logic [CTX_W-1:0]  ctx;
    logic              epoch;
    logic [7:0]        flags;
    fp32_t             tmin;
    fp32_t             tmax;
  } slot_init_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              terminate;
  } leaf_done_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    status_e           status;
  } finish_t;

  // Register map (byte offsets)
  localparam int APB_ADDR_W = 12;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_SPILL_BASE_LO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_SPILL_BASE_HI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_SPILL_STRIDE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_STORE_HWM = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_PERF_CTRL = 12'h03c;
  localparam logic [APB_ADDR_W-1:0] REG_PERF_BASE = 12'h040;
  localparam int NUM_PERF = 12;
  localparam logic [APB_ADDR_W-1:0] REG_CTX_BASE = 12'h100;
  localparam int REG_CTX_STRIDE = 'h100;

  // Per-context registers, offsets inside the context block
  localparam logic [7:0] CREG_SCENE_MIN_X = 8'h00;
  localparam logic [7:0] CREG_SCENE_MIN_Y = 8'h04;
  localparam logic [7:0] CREG_SCENE_MIN_Z = 8'h08;
  localparam logic [7:0] CREG_RCP_EXT_X = 8'h0c;
  localparam logic [7:0] CREG_RCP_EXT_Y = 8'h10;
  localparam logic [7:0] CREG_RCP_EXT_Z = 8'h14;
  localparam logic [7:0] CREG_GRID = 8'h18;
  localparam logic [7:0] CREG_HASH_MASK = 8'h1c;
  localparam logic [7:0] CREG_BIN_RANGE = 8'h20;
  localparam logic [7:0] CREG_RELEASE = 8'h24;
  localparam logic [7:0] CREG_AGE_LIMIT = 8'h28;
  localparam logic [7:0] CREG_TLAS_ROOT_LO = 8'h2c;
  localparam logic [7:0] CREG_TLAS_ROOT_HI = 8'h30;
  localparam logic [7:0] CREG_RING_BASE_LO = 8'h34;
  localparam logic [7:0] CREG_RING_BASE_HI = 8'h38;
  localparam logic [7:0] CREG_RING_SIZE = 8'h3c;
  localparam logic [7:0] CREG_RING_WATERMARK = 8'h40;
  localparam logic [7:0] CREG_QUOTA = 8'h50;
  localparam logic [7:0] CREG_CMD = 8'h60;
  localparam logic [7:0] CREG_STATUS = 8'h64;
  localparam logic [7:0] CREG_EPOCH_SEQ = 8'h68;
  localparam logic [7:0] CREG_RETIRED_SEQ = 8'h6c;
  localparam logic [7:0] CREG_INFLIGHT0 = 8'h70;
  localparam logic [7:0] CREG_INFLIGHT1 = 8'h74;
  localparam logic [7:0] CREG_RING_WPTR = 8'h78;
  localparam logic [7:0] CREG_RING_RPTR = 8'h7c;
  localparam logic [7:0] CREG_FAULT_ADDR_LO = 8'h80;
  localparam logic [7:0] CREG_FAULT_ADDR_HI = 8'h84;
  localparam logic [7:0] CREG_FAULT_INFO = 8'h88;

  localparam int CMD_COMMIT = 0;
  localparam int CMD_ABORT = 1;
  localparam int CMD_FLUSH = 2;

  localparam int STATUS_COMMIT_PENDING = 0;
  localparam int STATUS_ABORT_BUSY = 1;
  localparam int STATUS_FLUSH_BUSY = 2;
  localparam int STATUS_EPOCH = 3;
  localparam int STATUS_RING_EMPTY = 4;

  localparam logic [31:0] BHR_ID_VALUE = 32'h4248_5201;

  // Performance counter indices
  typedef enum logic [3:0] {
    PERF_RAYS_ACCEPTED  = 4'd0,
    PERF_RESULTS        = 4'd1,
    PERF_INTAKE_STALL   = 4'd2,
    PERF_PACKETS        = 4'd3,
    PERF_NODE_FETCHES   = 4'd4,
    PERF_BOX_NODES      = 4'd5,
    PERF_TRI_TESTS      = 4'd6,
    PERF_CACHE_HITS     = 4'd7,
    PERF_CACHE_MISSES   = 4'd8,
    PERF_SPILLS         = 4'd9,
    PERF_REFILLS        = 4'd10,
    PERF_AGE_RELEASES   = 4'd11
  } perf_e;

  // IEEE binary32 helpers for compares and selects, used combinationally
  function automatic logic fp_is_nan(fp32_t a);
    return (a[30:23] == 8'hff) && (a[22:0] != '0);
  endfunction

  function automatic logic fp_is_inf(fp32_t a);
    return (a[30:23] == 8'hff) && (a[22:0] == '0);
  endfunction

  function automatic logic fp_is_zero(fp32_t a);
    return a[30:0] == '0;
  endfunction

  function automatic logic fp_is_denormal(fp32_t a);
    return (a[30:23] == 8'h00) && (a[22:0] != '0);
  endfunction

  // Ordered compare of non-NaN values; both zeros are equal
  function automatic logic fp_lt(fp32_t a, fp32_t b);
    logic both_zero;
    both_zero = fp_is_zero(a) && fp_is_zero(b);
    if (both_zero) return 1'b0;
    if (a[31] != b[31]) return a[31];
    if (a[31]) return a[30:0] > b[30:0];
    return a[30:0] < b[30:0];
  endfunction

  function automatic logic fp_le(fp32_t a, fp32_t b);
    return !fp_lt(b, a);
  endfunction

  function automatic logic fp_eq(fp32_t a, fp32_t b);
    return (fp_is_zero(a) && fp_is_zero(b)) || (a == b);
  endfunction

  // Minimum and maximum; on equal values the first operand is returned
  function automatic fp32_t fp_min(fp32_t a, fp32_t b);
    return fp_lt(b, a) ? b : a;
  endfunction

  function automatic fp32_t fp_max(fp32_t a, fp32_t b);
    return fp_lt(a, b) ? b : a;
  endfunction

  function automatic fp32_t fp_neg(fp32_t a);
    return {~a[31], a[30:0]};
  endfunction

  function automatic fp32_t fp_abs(fp32_t a);
    return {1'b0, a[30:0]};
  endfunction

endpackage
