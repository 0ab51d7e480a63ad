// Ray store and bin manager
module bhr_bin
  import bhr_pkg::*;
  import bhr_bin_pkg::*;
#(
    parameter build_e BUILD = BUILD_FULL,
    parameter int DEPTH = store_depth(BUILD),
    parameter int BINS = num_bins(BUILD),
    parameter int RELEASES = releases_per_cycle(BUILD)
) (
    input logic clk,
    input logic rst_n,

    bhr_vr_if.dst   ray_in,
    bhr_pkt_if.src  pkt,
    bhr_vr_if.src   aborted,
    bhr_cfg_if.unit cfg,
    bhr_evt_if.bin  evt
);

  localparam int INDEX_W = $clog2(DEPTH);
  localparam int LISTS = 2 * BINS;
  localparam int LIST_W = $clog2(LISTS);
  localparam int SLOTS = RELEASES + 1;

  // Store
  logic                                              store_ready;
  logic                                              read_valid;
  logic    [INDEX_W-1:0]                             read_entry;
  word_t                                             read_word;
  logic                                              alloc_ready;
  logic    [INDEX_W-1:0]                             alloc_entry;
  logic                                              write_valid;
  word_t                                             write_word;
  logic    [        1:0][    INDEX_W-1:0]            free_count;
  logic    [  INDEX_W:0]                             used;
  logic    [  INDEX_W:0]                             open_rays;

  // Link array writes and releases
  logic                                              append_valid;
  logic    [INDEX_W-1:0]                             append_entry;
  logic    [INDEX_W-1:0]                             append_next;
  logic                                              list_opened;
  logic    [ LIST_W-1:0]                             intake_list;
  logic    [  SLOTS-1:0]                             release_valid;
  logic    [  SLOTS-1:0][      CTX_W-1:0]            release_ctx;
  logic    [  SLOTS-1:0][    INDEX_W-1:0]            release_head;
  logic    [  SLOTS-1:0][    INDEX_W-1:0]            release_tail;
  logic    [  SLOTS-1:0][PKT_COUNT_W-1:0]            release_count;
  logic    [  SLOTS-1:0][     LIST_W-1:0]            release_list;
  reason_e [  SLOTS-1:0]                             release_reason;
  logic                                              due_overflow;
  logic                                              order_overflow;
  logic                                              intake_wait;

  // Drain decisions
  logic                                              decide;
  logic    [  CTX_W-1:0]                             decide_ctx;
  logic    [INDEX_W-1:0]                             decide_entry;
  logic                                              decide_sop;
  logic    [  SLOTS-1:0]                             link_release;
  logic    [  SLOTS-1:0]                             link_join;

  // Release settings of each (context, epoch) bank
  logic    [NUM_CTX-1:0][            1:0]            threshold16;
  logic    [NUM_CTX-1:0][            1:0][AGE_W-1:0] age_limit;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    for (genvar e = 0; e < 2; e++) begin : g_epoch
      assign threshold16[c][e] = cfg.bank[c][e].threshold16;
      assign age_limit[c][e]   = cfg.bank[c][e].age_limit;
    end
  end

  bhr_bin_store #(
      .DEPTH(DEPTH)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (store_ready),
      .read_valid (read_valid),
      .read_entry (read_entry),
      .read_word  (read_word),
      .alloc_ready(alloc_ready),
      .alloc_entry(alloc_entry),
      .write_valid(write_valid),
      .write_word (write_word),
      .free_count (free_count),
      .used       (used)
  );

  bhr_bin_lists #(
      .DEPTH   (DEPTH),
      .BINS    (BINS),
      .RELEASES(RELEASES)
  ) u_lists (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (ray_in.valid),
      .in_ready      (ray_in.ready),
      .in_data       (ray_in.data),
      .store_ready   (store_ready),
      .threshold16   (threshold16),
      .age_limit     (age_limit),
      .epoch         (cfg.epoch),
      .abort         (cfg.abort),
      .flush         (cfg.flush),
      .commit        (cfg.commit),
      .store_hwm     (cfg.global_cfg.store_hwm),
      .alloc_ready   (alloc_ready),
      .alloc_entry   (alloc_entry),
      .write_valid   (write_valid),
      .write_word    (write_word),
      .open_rays     (open_rays),
      .entry_freed   (read_valid),
      .intake_wait   (intake_wait),
      .append_valid  (append_valid),
      .append_entry  (append_entry),
      .append_next   (append_next),
      .list_opened   (list_opened),
      .intake_list   (intake_list),
      .release_valid (release_valid),
      .release_ctx   (release_ctx),
      .release_head  (release_head),
      .release_tail  (release_tail),
      .release_count (release_count),
      .release_list  (release_list),
      .release_reason(release_reason),
      .flush_busy    (evt.flush_busy),
      .age_release   (evt.perf_age_release),
      .due_overflow  (due_overflow),
      .order_overflow(order_overflow)
  );

  bhr_bin_chain #(
      .DEPTH   (DEPTH),
      .BINS    (BINS),
      .RELEASES(RELEASES)
  ) u_chain (
      .clk          (clk),
      .rst_n        (rst_n),
      .append_valid (append_valid),
      .append_entry (append_entry),
      .append_next  (append_next),
      .release_valid(release_valid),
      .release_ctx  (release_ctx),
      .release_head (release_head),
      .release_tail (release_tail),
      .release_count(release_count),
      .release_list (release_list),
      .abort        (cfg.abort),
      .intake_wait  (intake_wait),
      .read_valid   (read_valid),
      .read_entry   (read_entry),
      .read_word    (read_word),
      .head_count   (pkt.head_count),
      .take         (pkt.take),
      .pkt_valid    (pkt.valid),
      .pkt_ready    (pkt.ready),
      .pkt_data     (pkt.data),
      .aborted_valid(aborted.valid),
      .aborted_ready(aborted.ready),
      .aborted_data (aborted.data),
      .decide       (decide),
      .decide_ctx   (decide_ctx),
      .decide_entry (decide_entry),
      .decide_sop   (decide_sop),
      .link_release (link_release),
      .link_join    (link_join),
      .perf_packet  (evt.perf_packet)
  );

  assign evt.store_init_done = store_ready;

  // Report every ray taken from the intake queue a cycle late, which keeps the port's handshake off
  // the context manager's counts
  logic store_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_q <= 1'b0;
    end else begin
      store_q <= ray_in.valid && ray_in.ready;
    end
  end

  assign evt.store_valid = store_q;

  always_ff @(posedge clk) begin
    if (ray_in.valid && ray_in.ready) begin
      evt.store_ctx <= ray_in.data.ray.ctx;
    end
  end

endmodule
