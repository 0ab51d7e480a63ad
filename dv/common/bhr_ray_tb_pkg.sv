// Ray setup stimulus of the tester testbenches
package bhr_ray_tb_pkg;
  import bhr_pkg::*;

  localparam int SHOW_ERRORS = 10;

  // Inputs of one ray setup
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    vec3_t             org;
    vec3_t             dir;
    fp32_t             tmin;
    logic [7:0]        ray_flags;
    logic [31:0]       inst_id;
    logic [7:0]        inst_flags;
  } ray_in_t;

  // Leading fields of every tester record: its ray, what it waits for and the closest distance
  typedef struct {
    int    level;
    int    slot;
    int    wait_wr;
    int    wait_res;
    fp32_t tc;
  } item_head_t;

  // Ray write of the vectors and the setup it must produce
  typedef struct {
    int            level;
    int            slot;
    int            wait_res;
    ray_in_t       ray;
    ray_setup_wr_t expected;
  } write_rec_t;

  function automatic int open_vectors(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open vector file %s", path);
    end
    return fd;
  endfunction

  // Read the tag of the next record, false at the end of the file
  function automatic logic next_record(int fd, output string tag);
    if ($feof(fd)) begin
      return 1'b0;
    end
    return $fscanf(fd, "%s", tag) == 1;
  endfunction

  // Read the leading fields of a tester record after its tag
  function automatic item_head_t read_item_head(int fd);
    item_head_t head;
    int code;
    code =
        $fscanf(fd, "%h %h %h %h %h", head.level, head.slot, head.wait_wr, head.wait_res, head.tc);
    if (code != 5) begin
      $fatal(1, "short record");
    end
    return head;
  endfunction

  // Read a ray write record after its tag
  function automatic write_rec_t read_ray_write(int fd);
    write_rec_t rec;
    logic [31:0] rcp_x, rcp_y, rcp_z, ovf, kx, ky, kz, sx, sy, sz;
    logic [31:0] level, slot, wait_res, org_x, org_y, org_z, dir_x, dir_y, dir_z, tmin;
    logic [31:0] ray_flags, inst_id, inst_flags;
    int code;
    // Scan into whole words first, because Verilator cannot scan into fields of a packed struct
    code = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h",
        level,
        slot,
        wait_res,
        org_x,
        org_y,
        org_z,
        dir_x,
        dir_y,
        dir_z,
        tmin,
        ray_flags,
        inst_id,
        inst_flags
    );
    rec.level = $bits(rec.level)'(level);
    rec.slot = $bits(rec.slot)'(slot);
    rec.wait_res = $bits(rec.wait_res)'(wait_res);
    rec.ray.org.x = org_x;
    rec.ray.org.y = org_y;
    rec.ray.org.z = org_z;
    rec.ray.dir.x = dir_x;
    rec.ray.dir.y = dir_y;
    rec.ray.dir.z = dir_z;
    rec.ray.tmin = tmin;
    rec.ray.ray_flags = $bits(rec.ray.ray_flags)'(ray_flags);
    rec.ray.inst_id = $bits(rec.ray.inst_id)'(inst_id);
    rec.ray.inst_flags = $bits(rec.ray.inst_flags)'(inst_flags);
    if (code != 13) begin
      $fatal(1, "short ray record");
    end
    code = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h", rcp_x, rcp_y, rcp_z, ovf, kx, ky, kz, sx,
                   sy, sz);
    if (code != 10) begin
      $fatal(1, "short ray setup record");
    end
    rec.ray.slot                      = SLOT_W'(rec.slot);
    rec.expected                      = '0;
    rec.expected.slot                 = SLOT_W'(rec.slot);
    rec.expected.box_ray.org          = rec.ray.org;
    rec.expected.box_ray.tmin         = rec.ray.tmin;
    rec.expected.box_ray.rcp.x        = rcp_x;
    rec.expected.box_ray.rcp.y        = rcp_y;
    rec.expected.box_ray.rcp.z        = rcp_z;
    rec.expected.box_ray.rcp_overflow = ovf[2:0];
    rec.expected.tri_ray.org          = rec.ray.org;
    rec.expected.tri_ray.tmin         = rec.ray.tmin;
    rec.expected.tri_ray.kx           = axis_e'(kx[1:0]);
    rec.expected.tri_ray.ky           = axis_e'(ky[1:0]);
    rec.expected.tri_ray.kz           = axis_e'(kz[1:0]);
    rec.expected.tri_ray.shear_x      = sx;
    rec.expected.tri_ray.shear_y      = sy;
    rec.expected.tri_ray.shear_z      = sz;
    rec.expected.tri_ray.ray_flags    = rec.ray.ray_flags;
    rec.expected.tri_ray.inst_id      = rec.ray.inst_id;
    rec.expected.tri_ray.inst_flags   = rec.ray.inst_flags;
    return rec;
  endfunction

  // Compare a ray setup output with the next expected write
  function automatic void check_setup(ray_setup_wr_t actual, const ref write_rec_t writes[$],
                                      ref int seen, ref int errors);
    ray_setup_wr_t expected;
    if (seen >= writes.size()) begin
      $error("ray setup output with no ray sent");
      errors++;
      return;
    end
    expected = writes[seen].expected;
    if (actual !== expected) begin
      errors++;
      if (errors <= SHOW_ERRORS) begin
        $error("ray setup %0d: got %h, expected %h", seen, actual, expected);
      end
    end
    seen++;
  endfunction

  // Pass every cycle, every other on average, or one in ten
  function automatic logic gate(int mode);
    case (mode)
      0: return 1'b1;
      1: return $urandom_range(0, 1) == 0;
      default: return $urandom_range(0, 9) == 0;
    endcase
  endfunction

  // Change the pace now and then
  function automatic void change_pace(ref int phase, ref int phase_left);
    if (phase_left == 0) begin
      phase = $urandom_range(0, 2);
      phase_left = $urandom_range(32, 256);
    end else begin
      phase_left--;
    end
  endfunction

  // Return each credit at once or up to four cycles late
  function automatic void return_credits(logic credit, int cycle, ref int credit_due[$],
                                         ref int credits);
    if (credit) begin
      credit_due.push_back(cycle + (($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : 0));
    end
    while (credit_due.size() > 0 && credit_due[0] <= cycle) begin
      void'(credit_due.pop_front());
      credits++;
    end
  endfunction

  // Count the longest run of back-to-back inputs
  function automatic void count_run(logic valid, ref int run, ref int busy_cycles,
                                    ref int longest_run);
    if (valid) begin
      run++;
      busy_cycles++;
      longest_run = (run > longest_run) ? run : longest_run;
    end else begin
      run = 0;
    end
  endfunction

  // Check that every ray left its setup and every credit came back
  function automatic void check_drained(int setups_seen, int writes, int credits, int queue_depth,
                                        ref int errors);
    if (setups_seen != writes) begin
      $error("%0d ray setups out for %0d sent", setups_seen, writes);
      errors++;
    end
    if (credits != queue_depth) begin
      $error("%0d credits back at the end, expected %0d", credits, queue_depth);
      errors++;
    end
  endfunction

endpackage
