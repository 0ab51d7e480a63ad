// Traversal scheduler testbench
module bhr_sched_tb;
  import bhr_pkg::*;
  import bhr_sched_tb_pkg::*;

  localparam int SHOW_ERRORS = 12;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int QUOTA_SMALL_CYCLES = 150000;
  localparam int QUOTA_CHANGES_IN_FLIGHT = 5;
  localparam int ABORT_CTX = 2;
  localparam int STEP_SLACK = 12;
  localparam int RESET_CYCLES = 4;
  localparam addr_t SPILL_BASE = 40'h40_0000_0000;

  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Design under test

  bhr_cfg_if cfg ();
  bhr_evt_if evt ();
  bhr_pkt_if pkt ();
  bhr_pipe_if #(.T(world_ray_wr_t)) world_ray_wr ();
  bhr_pipe_if #(.T(ray_setup_wr_t)) ray_wr ();
  bhr_pipe_if #(.T(slot_init_t)) slot_init ();
  bhr_vr_if #(.T(lookup_req_t)) lookup_bank0 ();
  bhr_vr_if #(.T(lookup_req_t)) lookup_bank1 ();
  bhr_pipe_if #(.T(box_res_t)) box_result ();
  bhr_pipe_if #(.T(inst_res_t)) inst_result ();
  bhr_pipe_if #(.T(leaf_done_t)) leaf_done ();
  bhr_pipe_if #(.T(fill_fault_t)) fill_fault ();
  bhr_pipe_if #(.T(logic [SLOT_W-1:0])) slot_free ();
  bhr_pipe_if #(.T(proc_req_t)) proc_req ();
  bhr_pipe_if #(.T(finish_t)) finish ();
  bhr_axi_rd_if refill ();
  bhr_axi_wr_if spill ();
  fp32_t closest_t[NUM_SLOTS];

  bhr_vr_if #(.T(lookup_req_t)) lookup[2] ();

  assign lookup[0].ready = lookup_bank0.ready;
  assign lookup[1].ready = lookup_bank1.ready;
  assign lookup_bank0.valid = lookup[0].valid;
  assign lookup_bank0.data = lookup[0].data;
  assign lookup_bank1.valid = lookup[1].valid;
  assign lookup_bank1.data = lookup[1].data;

  bhr_sched u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .pkt        (pkt),
      .lookup     (lookup),
      .box_res    (box_result),
      .leaf_done  (leaf_done),
      .inst_res   (inst_result),
      .fill_fault (fill_fault),
      .slot_init  (slot_init),
      .proc_req   (proc_req),
      .finish     (finish),
      .slot_free  (slot_free),
      .world_setup(ray_wr),
      .world_ray  (world_ray_wr),
      .closest_t  (closest_t),
      .refill_rd  (refill),
      .spill_wr   (spill),
      .cfg        (cfg),
      .evt        (evt)
  );

  // Test settings

  string         test_name;
  int            num_rays;
  int            stride_bytes;
  int            capacity;
  int            quota            [  NUM_CTX];
  int            ready_percent;
  int            long_percent;
  bit            abort_test;
  bit            rate_test;
  int            window_start;
  int            window_end;
  int            window_box;
  int            window_leaf;
  int            window_full;
  int            since_kind       [NUM_SLOTS];
  int            since_cycle      [NUM_SLOTS];
  int            fastest          [        3];
  int            abort_start;
  int            abort_end;
  bit            abort_placed;
  bit            reset_test;
  int            reset_at;
  int            lost_rays;
  int            rays_after_reset;
  bit            quota_small_test;
  int            watchdog_cycles;

  // Resets as the scheduler sees them, and the packets offered through them
  logic [NUM_CTX-1:0] held_offers;
  bit                 rst_before;
  int                 reset_first;
  int                 reset_last;
  int                 resets_ended;
  int                 resets_held;
  int                 held_ray     [NUM_CTX];

  // Rays and what the model expects of them

  tb_ray_t       rays             [ MAX_RAYS];
  expect_t       expects          [ MAX_RAYS];
  bit            admitted         [ MAX_RAYS];
  bit            finished         [ MAX_RAYS];
  bit            sent             [ MAX_RAYS];
  bit            lost             [ MAX_RAYS];
  int            op_done          [ MAX_RAYS];
  int            steps_late       [ MAX_RAYS];
  int            spill_fault_at   [ MAX_RAYS];
  bit            spill_failed     [ MAX_RAYS];
  int            ray_refills      [ MAX_RAYS];
  int            ray_slot         [ MAX_RAYS];
  status_e       final_status     [ MAX_RAYS];
  int            packets          [  NUM_CTX] [$];
  int            packet_size      [  NUM_CTX] [$];

  // Per-slot state of the stand-ins

  int            slot_ray         [NUM_SLOTS];
  bit            has_hit          [NUM_SLOTS];
  bit            lookup_out       [NUM_SLOTS];
  int            groups_mem       [NUM_SLOTS];
  int            writes_out       [NUM_SLOTS];
  bit            slot_held        [NUM_SLOTS];
  bit            freed            [NUM_SLOTS];
  int            in_use           [  NUM_CTX];
  logic    [1:0] slot_ctx         [NUM_SLOTS];
  int            in_use_peak      [  NUM_CTX];

  // Quotas as the scheduler applies them, and the slots of packets taken with none held
  int            quota_before     [  NUM_CTX];
  int            quota_ruling     [  NUM_CTX];
  int            take_quota       [  NUM_CTX];
  bit            stream_alone;
  bit            ray_alone        [ MAX_RAYS];
  bit            slot_alone       [NUM_SLOTS];
  int            alone_held       [  NUM_CTX];
  int            takes_over_quota [  NUM_CTX];
  int            zero_quota_wait  [  NUM_CTX];
  int            changes_in_flight;

  // Counters
  int            errors;
  int            lookups;
  int            box_results;
  int            leaf_dones;
  int            inst_results;
  int            fill_faults;
  int            fill_decerrs;
  int            proc_reqs;
  int            finishes;
  int            spills;
  int            refills;
  int            spill_errors;
  int            refill_errors;
  int            overflows;
  int            aborted;
  int            relaxed_ok;
  int            faults_seen;
  int            max_depth;
  int            motion_passed;
  int            motion_failed;
  int            motion_second;
  int            blas_motion;
  int            blas_static;
  int            motion_aborted;
  int            motion_faults    [        2];

  // Quantized leaves: lookups per level, index and leaf size, and the cases the tests must meet
  bit            qleaf_hit        [NUM_SLOTS];
  int            qtri_level       [        2];
  int            qtri_index       [        4];
  int            qtri_count       [        9];
  int            qtri_bank_change;
  int            qtri_terminated;
  int            qtri_faults;
  int            qtri_fault_after_hit;
  int            qtri_aborted;

  function automatic void report(input string message);
    errors++;
    if (errors <= SHOW_ERRORS) $display("cycle %0d: ERROR %s", cycle, message);
  endfunction

  // Ray generation

  function automatic void make_rays();
    int id;
    id = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      packets[c].delete();
      packet_size[c].delete();
    end
    while (id < num_rays) begin
      int c;
      int size;
      c    = $urandom_range(NUM_CTX - 1);
      size = $urandom_range(1, PACKET_MAX);
      if (size > num_rays - id) size = num_rays - id;
      packet_size[c].push_back(size);
      for (int i = 0; i < size; i++) begin
        tb_ray_t ray;
        ray.id = id;
        ray.ctx = 2'(c);
        ray.flags = '0;
        ray.flags[RAY_FLAG_TERMINATE_FIRST] = $urandom_range(99) < 8;
        ray.flags[RAY_FLAG_SKIP_PROCEDURAL] = $urandom_range(99) < 25;
        ray.coarse = $urandom_range(99) < 25;
        ray.tmin = ray.coarse ? 32'hc2c8_0000 : FP_POS_ZERO;
        ray.tmax = ($urandom_range(99) < 20) ? 32'h4120_0000 : 32'h7149_f2ca;
        ray.seed = $urandom();
        ray.ray_time = $urandom();
        ray.hit_percent = ($urandom_range(99) < 40) ? 100 : $urandom_range(30, 95);
        ray.refill_error = 0;
        ray.spill_error = 0;
        if (test_name == "errors") begin
          int draw;
          draw = $urandom_range(99);
          ray.refill_error = draw < 15;
          ray.spill_error = draw >= 15 && draw < 30;
        end
        rays[id]           = ray;
        expects[id]        = simulate(ray, capacity);
        admitted[id]       = 0;
        finished[id]       = 0;
        sent[id]           = 0;
        lost[id]           = 0;
        op_done[id]        = 0;
        steps_late[id]     = 0;
        spill_fault_at[id] = -1;
        spill_failed[id]   = 0;
        ray_refills[id]    = 0;
        ray_slot[id]       = -1;
        packets[c].push_back(id);
        id++;
      end
    end
  endfunction

  // Expected fault records, matched against the events as they come

  fault_evt_t expected_faults[$];
  fault_evt_t seen_faults[$];

  function automatic void expect_fault(input logic [1:0] ctx, input fault_kind_e kind,
                                       input axi_resp_e resp, input addr_t addr);
    expected_faults.push_back('{ctx: ctx, kind: kind, resp: resp, addr: addr});
  endfunction

  function automatic void match_faults();
    for (int i = seen_faults.size() - 1; i >= 0; i--) begin
      for (int j = 0; j < expected_faults.size(); j++) begin
        if (seen_faults[i] == expected_faults[j]) begin
          seen_faults.delete(i);
          expected_faults.delete(j);
          break;
        end
      end
    end
  endfunction

  function automatic addr_t group_addr(int slot, int group);
    return SPILL_BASE + addr_t'(slot) * addr_t'(stride_bytes) + addr_t'(32 * group);
  endfunction

  // Stand-in response queues

  typedef struct {
    int          due;
    int          slot;
    op_kind_e    kind;
    line_ptr_t   line;
    logic        level;
    logic [31:0] inst_id;
    bit          fault;
    int          index;
    int          leaf_step;
    int          rest;
  } response_t;

  response_t box_queue  [$];
  response_t inst_queue [$];
  response_t leaf_queue [$];
  response_t fault_queue[$];
  response_t free_queue [$];

  function automatic int take_due(ref response_t queue[$]);
    for (int i = 0; i < queue.size(); i++) begin
      if (queue[i].due <= cycle) return i;
    end
    return -1;
  endfunction

  function automatic int latency();
    if (rate_test) return $urandom_range(20, 30);
    if ($urandom_range(99) < long_percent) return $urandom_range(60, 200);
    return $urandom_range(2, 30);
  endfunction

  // Memory stand-in of the spill area

  typedef struct {
    axi_id_t   id;
    addr_t     addr;
    int        slot;
    int        beats;
    int        due;
    bit        error;
    axi_data_t data[2];
  } burst_t;

  burst_t    write_bursts[       $];
  burst_t    write_done  [       $];
  burst_t    read_bursts [       $];
  axi_data_t memory      [  addr_t];
  bit        write_ids   [axi_id_t];
  bit        read_ids    [axi_id_t];

  function automatic bit decode_addr(input addr_t addr, output int slot, output int group);
    addr_t offset;
    offset = addr - SPILL_BASE;
    if (addr < SPILL_BASE || addr[4:0] != '0 || stride_bytes == 0) return 0;
    slot  = int'(offset / addr_t'(stride_bytes));
    group = int'((offset % addr_t'(stride_bytes)) / 32);
    return slot < NUM_SLOTS;
  endfunction

  // Packet source, in the manner of the bin manager

  bit   streaming;
  int   stream_ctx;
  int   stream_left;
  int   stream_size;
  logic stream_epoch;
  int   next_ctx;
  int   packets_started;

  function automatic pkt_ray_t beat_of(int id, int size, bit first, bit last, logic epoch);
    pkt_ray_t beat;
    beat              = '0;
    beat.ray.ctx      = rays[id].ctx;
    beat.ray.tag      = 16'(id);
    beat.ray.flags    = rays[id].flags;
    beat.ray.tmin     = rays[id].tmin;
    beat.ray.tmax     = rays[id].tmax;
    beat.ray.ray_time = rays[id].ray_time;
    beat.ray.mask     = 8'hff;
    beat.ray.org      = '{x: 32'h3f80_0000, y: 32'h4000_0000, z: 32'h4040_0000};
    beat.ray.dir      = '{x: 32'h3f80_0000, y: 32'h0000_0000, z: 32'hbf80_0000};
    beat.epoch        = epoch;
    beat.count        = PKT_COUNT_W'(size);
    beat.sop          = first;
    beat.eop          = last;
    return beat;
  endfunction

  // Offer each shown context's next packet once its previous one has left
  function automatic void offer_packets(input logic [NUM_CTX-1:0] shown);
    for (int c = 0; c < NUM_CTX; c++) begin
      bit offered;
      offered = shown[c] && packet_size[c].size() != 0 && !(streaming && stream_ctx == c) &&
          !(abort_test && c == ABORT_CTX && (cycle + 1 >= abort_start && cycle + 1 < abort_end));
      pkt.head_count[c] <= offered ? PKT_COUNT_W'(packet_size[c][0]) : '0;
    end
  endfunction

  // Quota changes of sched_quota_small: first cycle of the new quota, context, value
  typedef struct {
    int at;
    int ctx;
    int value;
  } quota_change_t;

  quota_change_t quota_changes[$];

  // Everything the stand-ins do, once a cycle

  int ready_draw[2];

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Track each reset, and note the packets that stayed offered through it
    if (!rst_n) begin
      if (rst_before) reset_first = cycle;
      reset_last = cycle;
    end else if (!rst_before) begin
      int held;
      held = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        held_ray[c] = -1;
        if (held_offers[c] && pkt.head_count[c] != '0) begin
          held_ray[c] = packets[c][0];
          held++;
        end
      end
      resets_ended++;
      if (held != 0) resets_held++;
      $display("sched: reset of cycles %0d to %0d ended, %0d packets offered through it",
               reset_first, reset_last, held);
    end
    rst_before = rst_n;

    if (rst_n) begin
      // Packets: a beat taken, or a packet started where its context has room
      if (pkt.valid && pkt.ready) begin
        int id;
        id = packets[stream_ctx].pop_front();
        sent[id] = 1;
        ray_alone[id] = stream_alone;
        in_use[stream_ctx]++;
        if (stream_alone) alone_held[stream_ctx]++;

        // Check that only a packet taken while its context held no slot goes over the quota
        if (in_use[stream_ctx] > take_quota[stream_ctx] &&
            in_use[stream_ctx] != alone_held[stream_ctx]) begin
          report($sformatf(
                 "context %0d holds %0d slots over its quota %0d, %0d of a packet taken alone",
                 stream_ctx,
                 in_use[stream_ctx],
                 take_quota[stream_ctx],
                 alone_held[stream_ctx]
                 ));
        end
        if (in_use[stream_ctx] > in_use_peak[stream_ctx]) begin
          in_use_peak[stream_ctx] = in_use[stream_ctx];
        end
        stream_left--;
        if (stream_left == 0) streaming = 0;
      end

      // Check every offer against the quota of two cycles before, from which it was decided
      for (int c = 0; c < NUM_CTX; c++) begin
        if (pkt.head_count[c] != '0 && pkt.take[c]) begin
          int offered;
          offered = int'(pkt.head_count[c]);
          if (quota_ruling[c] == 0) begin
            report($sformatf("take of context %0d with %0d offered, quota 0", c, offered));
          end else if (in_use[c] + offered > quota_ruling[c] && in_use[c] != 0) begin
            report($sformatf(
                   "take of context %0d with %0d held and %0d offered, quota %0d",
                   c,
                   in_use[c],
                   offered,
                   quota_ruling[c]
                   ));
          end
        end
      end

      if (!streaming) begin
        for (int k = 0; k < NUM_CTX; k++) begin
          int c;
          c = (next_ctx + k) % NUM_CTX;
          if (pkt.head_count[c] != '0 && pkt.take[c]) begin
            if (in_use[c] == 0 && int'(pkt.head_count[c]) > quota_ruling[c]) takes_over_quota[c]++;
            if (held_ray[c] >= 0) begin
              $display("sched: cycle %0d, context %0d takes the %0d rays it offered in reset",
                       cycle, c, int'(pkt.head_count[c]));
              held_ray[c] = -1;
            end
            stream_alone  = in_use[c] == 0;
            take_quota[c] = quota_ruling[c];
            streaming   = 1;
            stream_ctx  = c;
            stream_size = packet_size[c].pop_front();
            stream_left = stream_size;
            stream_epoch = 1'($urandom_range(1));
            next_ctx    = (c + 1) % NUM_CTX;
            packets_started++;
            break;
          end
        end
      end
      if (streaming && $urandom_range(99) < 85) begin
        pkt.valid <= 1'b1;
        pkt.data <= beat_of(
            packets[stream_ctx][0],
            stream_size,
            stream_left == stream_size,
            stream_left == 1,
            stream_epoch
        );
      end else begin
        pkt.valid <= 1'b0;
      end

      // Admission
      if (slot_init.valid) begin
        int s;
        int id;
        s  = int'(slot_init.data.slot);
        id = int'(slot_init.data.tag);
        if (slot_ray[s] >= 0)
          report($sformatf("slot %0d admitted while it holds ray %0d", s, slot_ray[s]));
        if (writes_out[s] != 0)
          report($sformatf("slot %0d reused with %0d spill writes out", s, writes_out[s]));
        if (admitted[id]) report($sformatf("ray %0d admitted twice", id));
        if (slot_init.data.tmax != rays[id].tmax || slot_init.data.flags != rays[id].flags) begin
          report($sformatf("slot init of ray %0d carries the wrong fields", id));
        end
        if (!world_ray_wr.valid || world_ray_wr.data.slot != slot_init.data.slot ||
            world_ray_wr.data.ray.ray_time != rays[id].ray_time ||
            world_ray_wr.data.ray.tmin != rays[id].tmin ||
            world_ray_wr.data.ray.flags != rays[id].flags) begin
          report($sformatf("world ray of ray %0d missing or with the wrong fields", id));
        end
        since_kind[s]  = 2;
        since_cycle[s] = cycle - 1;
        admitted[id]   = 1;
        ray_slot[id]   = s;
        slot_ray[s]    = id;
        slot_held[s]   = 1;
        freed[s]       = 0;
        has_hit[s]     = 0;
        qleaf_hit[s]   = 0;
        groups_mem[s]  = 0;
        slot_ctx[s]    = rays[id].ctx;
        slot_alone[s]  = ray_alone[id];
        closest_t[s] <= rays[id].tmax;
      end

      // Lookups, checked against the model in order
      for (int b = 0; b < 2; b++) begin
        logic        valid;
        lookup_req_t request;
        logic        ready;
        valid   = (b == 0) ? lookup_bank0.valid : lookup_bank1.valid;
        request = (b == 0) ? lookup_bank0.data : lookup_bank1.data;
        ready   = (b == 0) ? lookup_bank0.ready : lookup_bank1.ready;
        if (valid && ready) begin
          int        s;
          int        id;
          response_t response;
          op_kind_e  asked;
          s     = int'(request.slot);
          id    = slot_ray[s];
          asked = op_of_request(request.kind, request.inst_line, request.tri_pick);
          lookups++;
          if (since_kind[s] >= 0 && cycle - since_cycle[s] < fastest[since_kind[s]]) begin
            fastest[since_kind[s]] = cycle - since_cycle[s];
          end
          since_kind[s] = -1;
          if (cycle >= window_start && cycle < window_end) begin
            if (request.kind == STEP_BOX) window_box++;
            else window_leaf++;
          end
          if (request.line[0] != 1'(b))
            report($sformatf("line %h looked up in bank %0d", request.line, b));
          if ((request.kind != STEP_TRI || !request.tri_pick.quant) && request.tri_pick != '0) begin
            report($sformatf(
                   "slot %0d looks up line %h of kind %0d with triangle pick %b",
                   s,
                   request.line,
                   request.kind,
                   request.tri_pick
                   ));
          end
          response.index     = int'(request.tri_pick.index);
          response.leaf_step = 0;
          response.rest      = 0;
          if (id < 0) begin
            report($sformatf("lookup for idle slot %0d", s));
          end else begin
            if (lookup_out[s]) report($sformatf("second operation in flight for slot %0d", s));
            if (op_done[id] >= expects[id].ops.size()) begin
              report($sformatf(
                     "ray %0d looks up %h past its %0d expected steps",
                     id,
                     request.line,
                     expects[id].ops.size()
                     ));
            end else begin
              op_t op;
              op = expects[id].ops[op_done[id]];
              if (request.ctx != rays[id].ctx) begin
                report($sformatf(
                       "ray %0d of context %0d looks up %h as context %0d",
                       id,
                       rays[id].ctx,
                       request.line,
                       request.ctx
                       ));
              end
              if (asked != op.kind || request.line != op.line || request.level != op.level ||
                  (asked == OP_QTRI && int'(request.tri_pick.index) != op.index)) begin
                report($sformatf(
                       "ray %0d step %0d: kind %0d line %h index %0d level %0d, expected %0d %h %0d %0d",
                       id,
                       op_done[id],
                       asked,
                       request.line,
                       request.tri_pick.index,
                       request.level,
                       op.kind,
                       op.line,
                       op.index,
                       op.level
                       ));
              end else if (asked == OP_QTRI) begin
                // Count what the quantized steps met, from the model's place in the leaf
                response.leaf_step = op.leaf_step;
                response.rest      = op.rest;
                qtri_level[op.level]++;
                qtri_index[op.index]++;
                if (op.leaf_step == 0) begin
                  qleaf_hit[s] = 0;
                  qtri_count[op.leaf_step+op.rest+1]++;
                end
                if (op.leaf_step == 4) qtri_bank_change++;
              end
            end
            op_done[id]++;
            if ((spill_fault_at[id] >= 0 && cycle > spill_fault_at[id] + STEP_SLACK) ||
                (abort_test && rays[id].ctx == ABORT_CTX && cfg.abort[ABORT_CTX] &&
                 cycle > abort_start + STEP_SLACK)) begin
              steps_late[id]++;
            end
          end
          lookup_out[s] = 1;
          response.due  = cycle + latency();
          response.slot = s;
          response.kind = asked;
          if (response.kind == OP_MOTION1) motion_second++;
          if (request.kind != STEP_INST && request.inst_line != INST_LINE_STATIC) begin
            report($sformatf(
                   "slot %0d looks up a line of kind %0d as record line %0d",
                   s,
                   request.kind,
                   request.inst_line
                   ));
          end
          response.line    = request.line;
          response.level   = request.level;
          response.inst_id = '0;
          response.fault   = bad_lines.exists(request.line);
          if (response.fault) fault_queue.push_back(response);
          else if (request.kind == STEP_BOX) box_queue.push_back(response);
          else if (request.kind == STEP_INST) inst_queue.push_back(response);
          else leaf_queue.push_back(response);
        end
      end

      // Procedural candidates wait for a verdict
      if (proc_req.valid) begin
        int        s;
        int        id;
        response_t response;
        s  = int'(proc_req.data.slot);
        id = slot_ray[s];
        proc_reqs++;
        if (id < 0) begin
          report($sformatf("procedural request for idle slot %0d", s));
        end else begin
          if (op_done[id] >= expects[id].ops.size()) begin
            report($sformatf("ray %0d procedural request past its expected steps", id));
          end else begin
            op_t op;
            op = expects[id].ops[op_done[id]];
            if (op.kind != OP_PROC || proc_req.data.prim_id != op.line[31:0] ||
                proc_req.data.inst_id != op.inst_id) begin
              report($sformatf(
                     "ray %0d step %0d: procedural %0d inst %h, expected kind %0d %h %h",
                     id,
                     op_done[id],
                     proc_req.data.prim_id,
                     proc_req.data.inst_id,
                     op.kind,
                     op.line,
                     op.inst_id
                     ));
            end
          end
          op_done[id]++;
        end
        lookup_out[s]    = 1;
        response.due     = cycle + $urandom_range(1, 60);
        response.slot    = s;
        response.kind    = OP_PROC;
        response.line    = line_ptr_t'(proc_req.data.prim_id);
        response.level   = 1'b0;
        response.inst_id = proc_req.data.inst_id;
        response.fault   = 0;
        response.index   = 0;
        response.leaf_step = 0;
        response.rest    = 0;
        leaf_queue.push_back(response);
      end

      // Finish: the status the model predicts, or the one an error or abort allows
      if (finish.valid) begin
        int s;
        int id;
        s  = int'(finish.data.slot);
        id = slot_ray[s];
        finishes++;
        if (id < 0 || finished[id]) begin
          report($sformatf("finish for slot %0d without a ray in traversal", s));
        end else begin
          bit normal;
          bit allowed;
          finished[id] = 1;
          final_status[id] = finish.data.status;
          if (reset_test && cycle > reset_at) rays_after_reset++;
          normal = finish.data.status == expects[id].status &&
              op_done[id] == expects[id].ops.size();
          allowed = 0;
          if (spill_fault_at[id] >= 0 && finish.data.status == ST_FAULT &&
              steps_late[id] <= 1) begin
            allowed = 1;
          end
          if (abort_test && rays[id].ctx == ABORT_CTX && finish.data.status == ST_ABORTED &&
              cycle >= abort_start && cycle <= abort_end + STEP_SLACK && steps_late[id] <= 1) begin
            allowed = 1;
            aborted++;

            // Count the rays that the abort ended between the two lines of a motion record
            if (op_done[id] > 0 && op_done[id] < expects[id].ops.size() &&
                expects[id].ops[op_done[id]-1].kind == OP_MOTION0 &&
                expects[id].ops[op_done[id]].kind == OP_MOTION1) begin
              motion_aborted++;
            end

            // And the rays that it ended between two triangles of one quantized leaf
            if (op_done[id] > 0 && op_done[id] < expects[id].ops.size() &&
                expects[id].ops[op_done[id]-1].kind == OP_QTRI &&
                expects[id].ops[op_done[id]].kind == OP_QTRI &&
                expects[id].ops[op_done[id]].leaf_step != 0) begin
              qtri_aborted++;
            end
          end
          if (normal && spill_fault_at[id] >= 0 && cycle > spill_fault_at[id] + STEP_SLACK) begin
            report($sformatf(
                   "ray %0d kept going %0d cycles after its spill fault",
                   id,
                   cycle - spill_fault_at[id]
                   ));
          end
          if (normal && abort_test && rays[id].ctx == ABORT_CTX && cfg.abort[ABORT_CTX] &&
              cycle > abort_start + STEP_SLACK && steps_late[id] > 1) begin
            report($sformatf(
                   "ray %0d of the aborted context took %0d more steps", id, steps_late[id]));
          end
          if (!normal && !allowed) begin
            report($sformatf(
                   "ray %0d finished %s after %0d of %0d steps, expected %s",
                   id,
                   finish.data.status.name(),
                   op_done[id],
                   expects[id].ops.size(),
                   expects[id].status.name()
                   ));
          end
          if (!normal && allowed) relaxed_ok++;
          if (normal && expects[id].fault == FAULT_OVERFLOW) begin
            overflows++;
            expect_fault(rays[id].ctx, FAULT_OVERFLOW, AXI_OKAY, group_addr(
                         s, expects[id].fault_group));
          end
        end
        free_queue.push_back('{due: cycle + $urandom_range(1, 25), slot: s, kind: OP_BOX,
                             line: '0, level: 0, inst_id: '0, fault: 0, index: 0, leaf_step: 0,
                             rest: 0});
      end

      // Fault records
      if (evt.trav_fault_valid) begin
        faults_seen++;
        seen_faults.push_back(evt.trav_fault);
      end

      // Spill writes: address, beats, then a response after a random delay
      if (spill.aw_valid && spill.aw_ready) begin
        burst_t burst;
        int     s;
        int     group;
        burst.id    = spill.aw_id;
        burst.addr  = spill.aw_addr;
        burst.beats = 0;
        burst.error = 0;
        burst.slot  = -1;
        if (spill.aw_len != 8'd1) report($sformatf("spill burst of %0d beats", spill.aw_len + 1));
        if (spill.aw_id >= axi_id_t'(NUM_SPILL_IDS)) report($sformatf("spill ID %0d", spill.aw_id));
        if (write_ids.exists(spill.aw_id)) report($sformatf("spill ID %0d reused", spill.aw_id));
        write_ids[spill.aw_id] = 1;
        if (!decode_addr(spill.aw_addr, s, group)) begin
          report($sformatf("spill to address %h outside the spill area", spill.aw_addr));
        end else begin
          burst.slot = s;
          if (slot_ray[s] < 0) report($sformatf("spill for idle slot %0d", s));
          if (group != groups_mem[s]) begin
            report($sformatf(
                   "slot %0d spills group %0d, expected group %0d", s, group, groups_mem[s]));
          end
          if (group >= capacity) report($sformatf("slot %0d spills past its area", s));
          groups_mem[s] = group + 1;
          writes_out[s]++;
          spills++;
          if (slot_ray[s] >= 0 && rays[slot_ray[s]].spill_error && !spill_failed[slot_ray[s]]) begin
            burst.error = 1;
            spill_failed[slot_ray[s]] = 1;
          end
        end
        write_bursts.push_back(burst);
      end
      if (spill.w_valid && spill.w_ready) begin
        int i;
        i = -1;
        foreach (write_bursts[k]) begin
          if (write_bursts[k].beats < 2) begin
            i = k;
            break;
          end
        end
        if (i < 0) begin
          report("spill beat without an address");
        end else begin
          write_bursts[i].data[write_bursts[i].beats] = spill.w_data;
          if (spill.w_last != (write_bursts[i].beats == 1)) report("spill beat with a wrong last");
          if (spill.w_strb != '1) report("spill beat with partial strobes");
          write_bursts[i].beats++;
          if (write_bursts[i].beats == 2) begin
            burst_t burst;
            burst = write_bursts[i];
            write_bursts.delete(i);
            memory[burst.addr] = burst.data[0];
            memory[burst.addr+16] = burst.data[1];
            // Some responses come very late, after the ray has returned its result
            burst.due = cycle + (($urandom_range(99) < 8) ? $urandom_range(300, 700) : latency());
            write_done.push_back(burst);
          end
        end
      end

      // Refill reads: only after every spill of the slot has its response
      if (refill.ar_valid && refill.ar_ready) begin
        burst_t burst;
        int     s;
        int     group;
        burst.id    = refill.ar_id;
        burst.addr  = refill.ar_addr;
        burst.beats = 0;
        burst.error = 0;
        burst.due   = cycle + latency();
        burst.slot  = -1;
        if (refill.ar_len != 8'd1) report("refill burst of other than two beats");
        if (refill.ar_id < axi_id_t'(AXI_RID_REFILL_BASE) ||
            refill.ar_id >= axi_id_t'(AXI_RID_REFILL_BASE + NUM_REFILL_IDS)) begin
          report($sformatf("refill ID %0d", refill.ar_id));
        end
        if (read_ids.exists(refill.ar_id)) report($sformatf("refill ID %0d reused", refill.ar_id));
        read_ids[refill.ar_id] = 1;
        if (!decode_addr(refill.ar_addr, s, group)) begin
          report($sformatf("refill from address %h outside the spill area", refill.ar_addr));
        end else begin
          burst.slot = s;
          if (group != groups_mem[s] - 1) begin
            report($sformatf(
                   "slot %0d refills group %0d, expected the last spilled, %0d",
                   s,
                   group,
                   groups_mem[s] - 1
                   ));
          end
          if (writes_out[s] != 0) begin
            report($sformatf("slot %0d refills with %0d spill writes unanswered", s, writes_out[s]
                   ));
          end
          if (!memory.exists(refill.ar_addr))
            report($sformatf("refill of unwritten %h", refill.ar_addr));
          groups_mem[s] = group;
          refills++;
          if (slot_ray[s] >= 0) begin
            burst.error = rays[slot_ray[s]].refill_error && ray_refills[slot_ray[s]] == 0;
            ray_refills[slot_ray[s]]++;
          end
          burst.data[0] = memory.exists(refill.ar_addr) ? memory[refill.ar_addr] : 'x;
          burst.data[1] = memory.exists(refill.ar_addr + 16) ? memory[refill.ar_addr+16] : 'x;
        end
        read_bursts.push_back(burst);
      end
    end

    // Slots held over the measurement window
    if (rst_n && cycle >= window_start && cycle < window_end) begin
      window_full += in_use[0] + in_use[1] + in_use[2] + in_use[3];
    end

    // Drive the next cycle

    // Lookup ports
    lookup_bank0.ready <= rst_n && $urandom_range(99) < ready_percent;
    lookup_bank1.ready <= rst_n && $urandom_range(99) < ready_percent;

    // Box results
    begin
      int i;
      i = rst_n ? take_due(box_queue) : -1;
      box_result.valid <= 1'b0;
      if (i >= 0) begin
        response_t  response;
        box_res_t   result;
        int         num_hit;
        child_ref_t child    [CHILDREN];
        fp32_t      entry    [CHILDREN];
        response = box_queue[i];
        box_queue.delete(i);
        box_hits(rays[slot_ray[response.slot]], response.line, num_hit, child, entry);
        for (int c = 0; c < num_hit; c++) begin
          if (response.level && child[c].kind == CHILD_MINST) blas_motion++;
          if (response.level && child[c].kind == CHILD_INST) blas_static++;
        end
        result         = '0;
        result.slot    = SLOT_W'(response.slot);
        result.level   = response.level;
        result.num_hit = 3'(num_hit);
        for (int c = 0; c < CHILDREN; c++) begin
          result.child[c] = child[c];
          result.entry[c] = entry[c];
        end
        lookup_out[response.slot]  = 0;
        since_kind[response.slot]  = 0;
        since_cycle[response.slot] = cycle + 1;
        box_results++;
        box_result.valid <= 1'b1;
        box_result.data  <= result;
      end
    end

    // Instance results
    begin
      int i;
      i = rst_n ? take_due(inst_queue) : -1;
      inst_result.valid <= 1'b0;
      if (i >= 0) begin
        response_t response;
        inst_res_t result;
        line_ptr_t record;
        bit        pass;
        response = inst_queue[i];
        inst_queue.delete(i);
        record            = (response.kind == OP_MOTION1) ? response.line - 1 : response.line;
        pass              = inst_enter(rays[slot_ray[response.slot]], record);
        result            = '0;
        result.slot       = SLOT_W'(response.slot);
        result.inst_flags = 8'h5a;
        result.inst_id    = inst_recs[record].inst_id;
        result.blas_root  = inst_recs[record].blas_root;

        // Line 0 of a motion record asks for line 1 when the mask passes, and line 1 enters
        case (response.kind)
          OP_MOTION0: begin
            result.more = pass;
            if (pass) motion_passed++;
            else motion_failed++;

            // Start the abort as a ray of its context gets this answer, so that it ends
            // between the two lines
            if (abort_test && !abort_placed && cycle >= abort_start - 200 && pass &&
                rays[slot_ray[response.slot]].ctx == ABORT_CTX) begin
              abort_placed = 1;
              abort_start  = cycle + 1;
              abort_end    = abort_start + 3000;
            end
          end
          OP_MOTION1: result.enter = 1'b1;
          default:    result.enter = pass;
        endcase
        lookup_out[response.slot] = 0;
        inst_results++;
        inst_result.valid <= 1'b1;
        inst_result.data  <= result;
      end
    end

    // Triangle tests and verdicts end in a leaf done, with the closest hit updated first
    begin
      int i;
      i = rst_n ? take_due(leaf_queue) : -1;
      leaf_done.valid <= 1'b0;
      if (i >= 0) begin
        response_t response;
        int        s;
        int        id;
        fp32_t     t;
        fp32_t     closest;
        bit        hit_flag;
        bit        terminate;
        response = leaf_queue[i];
        leaf_queue.delete(i);
        s         = response.slot;
        id        = slot_ray[s];
        closest   = closest_t[s];
        hit_flag  = has_hit[s];
        terminate = 0;
        if (response.kind == OP_TRI) begin
          if (tri_hit(rays[id], response.line, -1, t)) begin
            terminate = accept_hit(rays[id], t, 1'b0, closest, hit_flag);
          end
        end else if (response.kind == OP_QTRI) begin
          // The triangle that the lookup named, as the triangle tester would pick it
          if (tri_hit(rays[id], response.line, response.index, t)) begin
            if (!fp_lt(t, rays[id].tmin) && !fp_lt(closest, t)) qleaf_hit[s] = 1;
            terminate = accept_hit(rays[id], t, 1'b0, closest, hit_flag);
            if (terminate && response.rest > 0) qtri_terminated++;
          end
        end else begin
          int verdict;
          verdict = proc_verdict(rays[id], response.line, response.inst_id, t);
          if (verdict != 0) begin
            terminate = accept_hit(rays[id], t, verdict == 2, closest, hit_flag);
          end
        end
        has_hit[s] = hit_flag;
        closest_t[s] <= closest;
        lookup_out[s]  = 0;
        since_kind[s]  = 1;
        since_cycle[s] = cycle + 1;
        leaf_dones++;
        leaf_done.valid <= 1'b1;
        leaf_done.data  <= '{slot: SLOT_W'(s), terminate: terminate};
      end
    end

    // Fill faults
    begin
      int i;
      i = rst_n ? take_due(fault_queue) : -1;
      fill_fault.valid <= 1'b0;
      if (i >= 0) begin
        response_t response;
        axi_resp_e resp;
        response = fault_queue[i];
        fault_queue.delete(i);
        lookup_out[response.slot] = 0;
        fill_faults++;
        if (response.kind == OP_MOTION0) motion_faults[0]++;
        if (response.kind == OP_MOTION1) motion_faults[1]++;
        if (response.kind == OP_QTRI) begin
          qtri_faults++;
          if (response.leaf_step >= 4 && qleaf_hit[response.slot]) qtri_fault_after_hit++;
        end
        resp = $urandom_range(1) ? AXI_DECERR : AXI_SLVERR;
        if (resp == AXI_DECERR) fill_decerrs++;
        expect_fault(rays[slot_ray[response.slot]].ctx, FAULT_FILL, resp, {response.line, 6'd0});
        fill_fault.valid <= 1'b1;
        fill_fault.data  <= '{slot: SLOT_W'(response.slot), resp: resp};
      end
    end

    // Results taken on the hit port free their slots
    begin
      int i;
      i = rst_n ? take_due(free_queue) : -1;
      slot_free.valid <= 1'b0;
      if (i >= 0) begin
        int s;
        s = free_queue[i].slot;
        free_queue.delete(i);
        freed[s] = 1;
        slot_ray[s] = -1;
        if (writes_out[s] == 0 && slot_held[s]) begin
          slot_held[s] = 0;
          in_use[slot_ctx[s]]--;
          if (slot_alone[s]) alone_held[slot_ctx[s]]--;
        end
        slot_free.valid <= 1'b1;
        slot_free.data  <= SLOT_W'(s);
      end
    end

    // Write responses, in any order of IDs
    begin
      int i;
      i = -1;
      if (rst_n) begin
        foreach (write_done[k]) begin
          if (write_done[k].due <= cycle && i < 0 && $urandom_range(3) != 0) i = k;
        end
      end
      spill.b_valid <= 1'b0;
      if (i >= 0) begin
        burst_t burst;
        int     s;
        burst = write_done[i];
        write_done.delete(i);
        write_ids.delete(burst.id);
        s = burst.slot;
        if (s >= 0) begin
          writes_out[s]--;
          if (burst.error) begin
            spill_errors++;
            expect_fault(slot_ctx[s], FAULT_SPILL, AXI_SLVERR, burst.addr);
            if (slot_ray[s] >= 0) spill_fault_at[slot_ray[s]] = cycle;
          end
          if (writes_out[s] == 0 && freed[s] && slot_held[s]) begin
            slot_held[s] = 0;
            in_use[slot_ctx[s]]--;
            if (slot_alone[s]) alone_held[slot_ctx[s]]--;
          end
        end
        spill.b_valid <= 1'b1;
        spill.b_id    <= burst.id;
        spill.b_resp  <= burst.error ? AXI_SLVERR : AXI_OKAY;
      end
    end

    // Read data, beats of different IDs interleaved
    begin
      int i;
      i = -1;
      if (rst_n) begin
        foreach (read_bursts[k]) begin
          if (read_bursts[k].due <= cycle && i < 0 && $urandom_range(2) != 0) i = k;
        end
      end
      refill.r_valid <= 1'b0;
      if (i >= 0) begin
        burst_t burst;
        bit     error_beat;
        burst = read_bursts[i];
        error_beat = burst.error && ((burst.beats == 1) || ($urandom_range(1) == 0));
        refill.r_valid <= 1'b1;
        refill.r_id    <= burst.id;
        refill.r_data  <= burst.data[burst.beats];
        refill.r_resp  <= error_beat ? AXI_SLVERR : AXI_OKAY;
        refill.r_last  <= burst.beats == 1;
        if (error_beat) begin
          read_bursts[i].error = 0;
          refill_errors++;
          expect_fault(slot_ctx[burst.slot], FAULT_REFILL, AXI_SLVERR, burst.addr);
        end
        read_bursts[i].beats++;
        if (burst.beats == 1) begin
          read_ids.delete(burst.id);
          read_bursts.delete(i);
        end
      end
    end

    // Memory channel readiness
    spill.aw_ready  <= rst_n && $urandom_range(99) < 70;
    spill.w_ready   <= rst_n && $urandom_range(99) < 70;
    refill.ar_ready <= rst_n && $urandom_range(99) < 70;

    // Abort of one context for a while
    if (abort_test) begin
      cfg.abort[ABORT_CTX] <= rst_n && cycle + 1 >= abort_start && cycle + 1 < abort_end;
    end

    // Change a quota on schedule, whether or not its context has rays in flight
    if (rst_n && quota_changes.size() != 0 && cycle + 1 >= quota_changes[0].at) begin
      quota_change_t change;
      change = quota_changes.pop_front();
      if (in_use[change.ctx] != 0) changes_in_flight++;
      $display("sched: cycle %0d, quota of context %0d from %0d to %0d with %0d slots held",
               cycle + 1, change.ctx, quota[change.ctx], change.value, in_use[change.ctx]);
      quota[change.ctx] = change.value;
      cfg.global_cfg.quota[change.ctx] <= QUOTA_W'(change.value);
    end

    // In reset only the contexts of held_offers show their waiting packets
    offer_packets(rst_n ? '1 : held_offers);

    // Reset in mid-traffic, then inputs on every port in the first cycle after it
    if (reset_test && cycle + 1 == reset_at) begin
      rst_n <= 1'b0;
      held_offers = 4'b0101;
      drop_traffic();
    end
    if (reset_test && cycle + 1 == reset_at + RESET_CYCLES) begin
      rst_n <= 1'b1;
      drive_stale();
    end

    // Check that nothing is taken in reset or while the slots are set up after it. The first cycle
    // of a reset is skipped, because take there still comes from the offer made before it.
    if (reset_test && cycle > reset_first && cycle <= reset_last + NUM_SLOTS / 2 &&
        (pkt.ready || pkt.take != '0)) begin
      if (!rst_n) begin
        report($sformatf(
               "packet port offers room %0d cycles into the reset, take %b",
               cycle - reset_first,
               pkt.take
               ));
      end else begin
        report($sformatf(
               "packet port offers room %0d cycles after the reset, take %b",
               cycle - reset_last - 1,
               pkt.take
               ));
      end
    end
    match_faults();

    // Count the cycles in which a packet waits behind a quota of 0, then age the quotas applied
    for (int c = 0; c < NUM_CTX; c++) begin
      if (rst_n && pkt.head_count[c] != '0 && quota_ruling[c] == 0) zero_quota_wait[c]++;
      quota_ruling[c] = quota_before[c];
      quota_before[c] = int'(cfg.global_cfg.quota[c]);
    end
  end

  // What was in flight at the reset, kept to be sent again after it
  int      stale_box_slot;
  int      stale_leaf_slot;
  int      stale_inst_slot;
  int      stale_fault_slot;
  int      stale_free_slot;
  axi_id_t stale_b_id;
  axi_id_t stale_r_id;

  function automatic void drop_traffic();
    stale_box_slot   = box_queue.size() != 0 ? box_queue[0].slot : 0;
    stale_leaf_slot  = leaf_queue.size() != 0 ? leaf_queue[0].slot : 1;
    stale_inst_slot  = inst_queue.size() != 0 ? inst_queue[0].slot : 2;
    stale_fault_slot = fault_queue.size() != 0 ? fault_queue[0].slot : 3;
    stale_free_slot  = free_queue.size() != 0 ? free_queue[0].slot : 4;
    stale_b_id       = write_done.size() != 0 ? write_done[0].id : '0;
    stale_r_id       = read_bursts.size() != 0 ? read_bursts[0].id : axi_id_t'(AXI_RID_REFILL_BASE);

    // Rays of the packet being streamed are lost with the ones in traversal
    if (streaming) begin
      repeat (stream_left) sent[packets[stream_ctx].pop_front()] = 1;
      streaming = 0;
    end
    for (int id = 0; id < num_rays; id++) begin
      if (sent[id] && !finished[id]) begin
        lost[id] = 1;
        lost_rays++;
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_ray[s]   = -1;
      lookup_out[s] = 0;
      groups_mem[s] = 0;
      writes_out[s] = 0;
      slot_held[s]  = 0;
      freed[s]      = 1;
      has_hit[s]    = 0;
      since_kind[s] = -1;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      in_use[c]     = 0;
      alone_held[c] = 0;
    end
    box_queue.delete();
    inst_queue.delete();
    leaf_queue.delete();
    fault_queue.delete();
    free_queue.delete();
    write_bursts.delete();
    write_done.delete();
    read_bursts.delete();
    write_ids.delete();
    read_ids.delete();
    expected_faults.delete();
    seen_faults.delete();
    $display("sched: reset at cycle %0d with %0d rays in flight", reset_at, lost_rays);
  endfunction

  // Results, responses and a packet beat for work from before the reset, which must all be dropped
  function automatic void drive_stale();
    box_result.valid        <= 1'b1;
    box_result.data         <= '0;
    box_result.data.slot    <= SLOT_W'(stale_box_slot);
    box_result.data.num_hit <= 3'd2;
    leaf_done.valid         <= 1'b1;
    leaf_done.data          <= '{slot: SLOT_W'(stale_leaf_slot), terminate: 1'b0};
    inst_result.valid       <= 1'b1;
    inst_result.data        <= '0;
    inst_result.data.slot   <= SLOT_W'(stale_inst_slot);
    inst_result.data.enter  <= 1'b1;
    fill_fault.valid        <= 1'b1;
    fill_fault.data         <= '{slot: SLOT_W'(stale_fault_slot), resp: AXI_DECERR};
    slot_free.valid         <= 1'b1;
    slot_free.data          <= SLOT_W'(stale_free_slot);
    spill.b_valid           <= 1'b1;
    spill.b_id              <= stale_b_id;
    spill.b_resp            <= AXI_SLVERR;
    refill.r_valid          <= 1'b1;
    refill.r_id             <= stale_r_id;
    refill.r_data           <= '1;
    refill.r_resp           <= AXI_OKAY;
    refill.r_last           <= 1'b1;
    lookup_bank0.ready      <= 1'b1;
    lookup_bank1.ready      <= 1'b1;
    spill.aw_ready          <= 1'b1;
    spill.w_ready           <= 1'b1;
    refill.ar_ready         <= 1'b1;
    pkt.valid               <= 1'b1;
    pkt.data                <= beat_of(0, 1, 1'b1, 1'b1, 1'b0);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!held_offers[c]) pkt.head_count[c] <= PKT_COUNT_W'(1);
    end
  endfunction


  // Test sequence

  int expected_ops;
  int spill_rays;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "traverse";
    if (!$value$plusargs("rays=%d", num_rays)) num_rays = 1500;
    stride_bytes     = (test_name == "overflow") ? 64 : 256;
    capacity         = stride_bytes / 32;
    rate_test        = test_name == "rate";
    quota_small_test = test_name == "quota_small";
    quota            = rate_test ? '{64, 64, 64, 64} : '{96, 64, 64, 16};
    watchdog_cycles  = quota_small_test ? QUOTA_SMALL_CYCLES : WATCHDOG_CYCLES;
    ready_percent    = rate_test ? 100 : 80;
    window_start     = 3000;
    window_end       = 13000;
    window_box       = 0;
    window_leaf      = 0;
    window_full      = 0;
    long_percent     = 10;
    abort_test       = test_name == "abort";
    reset_test       = test_name == "reset";
    reset_at         = 4000;
    lost_rays        = 0;
    rays_after_reset = 0;
    held_offers      = reset_test ? 4'b1111 : 4'b0000;
    rst_before       = 1;
    reset_first      = 0;
    reset_last       = -1;
    resets_ended     = 0;
    resets_held      = 0;
    held_ray         = '{default: -1};
    abort_start      = 3000;
    abort_end        = 6000;
    abort_placed     = 0;
    if (num_rays > MAX_RAYS) num_rays = MAX_RAYS;

    // Set quotas below the packet sizes, one of them 0 until cycle 3,000, and change them later
    quota_changes.delete();
    if (quota_small_test) begin
      quota = '{1, 4, 15, 0};
      quota_changes = '{
          '{at: 3000, ctx: 3, value: 6},
          '{at: 5000, ctx: 2, value: 2},
          '{at: 7000, ctx: 0, value: 0},
          '{at: 8500, ctx: 0, value: 1},
          '{at: 9000, ctx: 1, value: 2},
          '{at: 11000, ctx: 2, value: 15},
          '{at: 13000, ctx: 3, value: 16},
          '{at: 15000, ctx: 1, value: 4},
          '{at: 17000, ctx: 2, value: 40}
      };
    end

    build_scene(test_name == "errors");
    make_rays();
    expected_ops = 0;
    spill_rays   = 0;
    for (int id = 0; id < num_rays; id++) begin
      expected_ops += expects[id].ops.size();
      if (expects[id].spills > 0) spill_rays++;
    end
    $display("sched: test %s, %0d rays, %0d scene lines, spill area of %0d groups", test_name,
             num_rays, next_line - 34'h1_0000, capacity);
    $display("sched: the model expects %0d steps, %0d rays spill", expected_ops, spill_rays);

    // Configuration
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int e = 0; e < 2; e++) begin
        cfg.bank[c][e] = '0;
        cfg.bank[c][e].tlas_root = tlas_root;
      end
    end
    cfg.ring                    = '0;
    cfg.global_cfg              = '0;
    cfg.global_cfg.spill_base   = SPILL_BASE;
    cfg.global_cfg.spill_stride = 16'(stride_bytes);
    for (int c = 0; c < NUM_CTX; c++) cfg.global_cfg.quota[c] = QUOTA_W'(quota[c]);
    cfg.epoch     = '0;
    cfg.init_done = '1;
    cfg.abort     = '0;
    cfg.flush     = '0;
    cfg.commit    = '0;
    cfg.ring_rptr = '0;

    // Stand-in state
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_ray[s]   = -1;
      lookup_out[s] = 0;
      groups_mem[s] = 0;
      writes_out[s] = 0;
      slot_held[s]  = 0;
      freed[s]      = 1;
      has_hit[s]    = 0;
      closest_t[s]  = FP_POS_ZERO;
    end
    fastest = '{1000, 1000, 1000};
    for (int s = 0; s < NUM_SLOTS; s++) since_kind[s] = -1;
    for (int c = 0; c < NUM_CTX; c++) begin
      in_use[c]           = 0;
      in_use_peak[c]      = 0;
      quota_before[c]     = quota[c];
      quota_ruling[c]     = quota[c];
      take_quota[c]       = quota[c];
      alone_held[c]       = 0;
      takes_over_quota[c] = 0;
      zero_quota_wait[c]  = 0;
    end
    changes_in_flight  = 0;
    stream_alone       = 0;
    streaming          = 0;
    next_ctx           = 0;
    pkt.valid          = 1'b0;
    pkt.data           = '0;
    pkt.head_count     = '0;
    box_result.valid   = 1'b0;
    box_result.data    = '0;
    inst_result.valid  = 1'b0;
    inst_result.data   = '0;
    leaf_done.valid    = 1'b0;
    leaf_done.data     = '0;
    fill_fault.valid   = 1'b0;
    fill_fault.data    = '0;
    slot_free.valid    = 1'b0;
    slot_free.data     = '0;
    lookup_bank0.ready = 1'b0;
    lookup_bank1.ready = 1'b0;
    spill.aw_ready     = 1'b0;
    spill.w_ready      = 1'b0;
    spill.b_valid      = 1'b0;
    spill.b_id         = '0;
    spill.b_resp       = AXI_OKAY;
    refill.ar_ready    = 1'b0;
    refill.r_valid     = 1'b0;
    refill.r_id        = '0;
    refill.r_data      = '0;
    refill.r_resp      = AXI_OKAY;
    refill.r_last      = 1'b0;

    rst_n              = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Run until every ray has finished and every slot is free again
    while (cycle < watchdog_cycles) begin
      bit all_done;
      @(posedge clk);
      all_done = 1;
      for (int id = 0; id < num_rays; id++) begin
        if (!finished[id] && !lost[id]) begin
          all_done = 0;
          break;
        end
      end
      for (int s = 0; s < NUM_SLOTS && all_done; s++) begin
        if (slot_held[s] || writes_out[s] != 0) all_done = 0;
      end
      if (all_done && free_queue.size() == 0 && write_done.size() == 0 && read_bursts.size() == 0)
        break;
      if (cycle % 5000 == 0) begin
        int done_count;
        done_count = 0;
        for (int id = 0; id < num_rays; id++) done_count += int'(finished[id]);
        $display("sched: cycle %0d, %0d of %0d rays finished, %0d lookups, %0d spills, %0d refills",
                 cycle, done_count, num_rays, lookups, spills, refills);
      end
    end
    repeat (20) @(posedge clk);

    // Final accounting
    if (cycle >= watchdog_cycles) begin
      report($sformatf("watchdog: rays still in traversal after %0d cycles", watchdog_cycles));
    end
    for (int id = 0; id < num_rays; id++) begin
      if (!finished[id] && !lost[id]) begin
        report($sformatf(
               "ray %0d (ctx %0d) never finished, slot %0d, %0d of %0d steps",
               id,
               rays[id].ctx,
               ray_slot[id],
               op_done[id],
               expects[id].ops.size()
               ));
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (in_use[c] != 0) report($sformatf("context %0d still holds %0d slots", c, in_use[c]));
      if (held_ray[c] >= 0) begin
        report($sformatf("packet of context %0d offered through the reset was never taken", c));
      end
    end
    match_faults();
    foreach (expected_faults[i]) begin
      report($sformatf("fault record %p never reported", expected_faults[i]));
    end
    foreach (seen_faults[i]) begin
      report($sformatf("unexpected fault record %p", seen_faults[i]));
    end

    $display("sched: %0d lookups, %0d box results, %0d leaf dones, %0d instance results", lookups,
             box_results, leaf_dones, inst_results);
    $display("sched: %0d procedural requests, %0d fill faults (%0d DECERR), %0d finishes",
             proc_reqs, fill_faults, fill_decerrs, finishes);
    $display("sched: %0d spills, %0d refills, %0d spill errors, %0d refill errors, %0d overflows",
             spills, refills, spill_errors, refill_errors, overflows);
    $display("sched: %0d fault records, %0d rays ended early by an error or abort (%0d aborted)",
             faults_seen, relaxed_ok, aborted);
    $display("sched: peak slots held per context %0d %0d %0d %0d, quotas %0d %0d %0d %0d",
             in_use_peak[0], in_use_peak[1], in_use_peak[2], in_use_peak[3], quota[0], quota[1],
             quota[2], quota[3]);
    $display("sched: %0d packets in %0d cycles", packets_started, cycle);
    $display("sched: takes over the quota while holding no slot %0d %0d %0d %0d",
             takes_over_quota[0], takes_over_quota[1], takes_over_quota[2], takes_over_quota[3]);
    $display("sched: cycles with a packet held back by a quota of 0 %0d %0d %0d %0d",
             zero_quota_wait[0], zero_quota_wait[1], zero_quota_wait[2], zero_quota_wait[3]);
    $display("sched: %0d quota changes with rays in flight", changes_in_flight);
    $display("sched: motion records: %0d masks passed, %0d failed, %0d line 1 lookups, %0d BLAS",
             motion_passed, motion_failed, motion_second, blas_motion);
    $display("sched: %0d instance children reported in a BLAS, %0d rays aborted between two lines",
             blas_static, motion_aborted);
    $display("sched: %0d fill faults on line 0 and %0d on line 1 of a motion record",
             motion_faults[0], motion_faults[1]);
    $display("sched: quantized steps %0d in the TLAS and %0d in a BLAS, %0d %0d %0d %0d at index 0 to 3",
             qtri_level[0], qtri_level[1], qtri_index[0], qtri_index[1], qtri_index[2],
             qtri_index[3]);
    $display("sched: quantized leaves of 1 to 8 triangles started %0d %0d %0d %0d %0d %0d %0d %0d",
             qtri_count[1], qtri_count[2], qtri_count[3], qtri_count[4], qtri_count[5],
             qtri_count[6], qtri_count[7], qtri_count[8]);
    $display("sched: %0d quantized steps changed line and bank, %0d rays ended mid-leaf on a first hit",
             qtri_bank_change, qtri_terminated);
    $display("sched: %0d fill faults on quantized steps, %0d on a second line after a hit on the first",
             qtri_faults, qtri_fault_after_hit);
    $display("sched: %0d rays aborted between two triangles of a quantized leaf", qtri_aborted);
    $display(
        "sched: fastest next lookup %0d cycles after a box result, %0d after a leaf done, %0d after a packet beat",
        fastest[0], fastest[1], fastest[2]);
    if (rate_test) begin
      $display("sched: in cycles %0d to %0d, %.1f slots held on average", window_start, window_end,
               real'(window_full) / real'(window_end - window_start));
      $display("sched: %.3f box steps and %.3f leaf steps issued a cycle",
               real'(window_box) / real'(window_end - window_start),
               real'(window_leaf) / real'(window_end - window_start));
      // Whole packets leave a context's last few slots of quota unused at times
      if (window_full < (window_end - window_start) * (NUM_SLOTS - 32)) begin
        report("the measurement window did not keep the slots busy");
      end
    end

    // The run must have reached what it was written to exercise
    if (lookups < expected_ops / 2) report("too few lookups checked");
    if (spills == 0 || refills == 0) report("no spill or refill took place");
    if (test_name == "errors" && (spill_errors == 0 || refill_errors == 0 || fill_decerrs == 0 ||
                                  fill_decerrs == fill_faults)) begin
      report("an error kind was never injected");
    end
    if (test_name == "overflow" && overflows == 0) report("no overflow took place");
    if (motion_passed == 0 || motion_failed == 0 || motion_second == 0 || blas_motion == 0) begin
      report("motion records were not met with passing and failing masks and in a BLAS");
    end
    if (blas_static == 0) report("no instance child of a BLAS node was reported hit");
    if (test_name == "abort" && motion_aborted == 0) report("no ray was aborted between two lines");
    if (test_name == "errors" && (motion_faults[0] == 0 || motion_faults[1] == 0)) begin
      report("no fill fault on either line of a motion record");
    end
    if (test_name == "abort" && aborted == 0) report("no ray was aborted");
    if (qtri_level[0] == 0 || qtri_level[1] == 0 || qtri_index[0] == 0 || qtri_index[1] == 0 ||
        qtri_index[2] == 0 || qtri_index[3] == 0 || qtri_bank_change == 0) begin
      report("quantized steps were not met at both levels, every index and across two lines");
    end
    for (int count = 1; count <= 8; count++) begin
      if (qtri_count[count] == 0) report($sformatf("no quantized leaf of %0d triangles", count));
    end
    if (qtri_terminated == 0) report("no ray ended on a first hit inside a quantized leaf");
    if (test_name == "errors" && qtri_fault_after_hit == 0) begin
      report("no fill fault on the second line of a quantized leaf after a hit on its first");
    end
    if (test_name == "abort" && qtri_aborted == 0) begin
      report("no ray was aborted between two triangles of a quantized leaf");
    end
    if (reset_test) begin
      $display("sched: %0d rays lost to the reset, %0d finished after it", lost_rays,
               rays_after_reset);
      if (lost_rays == 0 || rays_after_reset < num_rays / 4) begin
        report("the reset did not meet traffic on both sides");
      end
      if (resets_ended != 2 || resets_held != resets_ended) begin
        report($sformatf("%0d of %0d resets kept a packet offered through them", resets_held,
                         resets_ended));
      end
    end
    if (!quota_small_test && in_use_peak[3] != quota[3]) begin
      report("the smallest quota was never reached");
    end
    if (quota_small_test) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (takes_over_quota[c] == 0) begin
          report($sformatf("context %0d never took a packet over its quota with no slot held", c));
        end
      end
      if (zero_quota_wait[0] == 0 || zero_quota_wait[3] == 0) begin
        report("a packet of context 0 or 3 never waited behind a quota of 0");
      end
      if (quota_changes.size() != 0 || changes_in_flight < QUOTA_CHANGES_IN_FLIGHT) begin
        report($sformatf(
               "%0d quota changes with rays in flight and %0d not made",
               changes_in_flight,
               quota_changes.size()
               ));
      end
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
