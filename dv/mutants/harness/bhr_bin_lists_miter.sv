// List manager equivalence miter
module bhr_bin_lists_miter
  import bhr_pkg::*;
  import bhr_bin_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter int BINS = 2,
    parameter int RELEASES = 1,
    localparam int INDEX_W = $clog2(DEPTH),
    localparam int LIST_W = $clog2(BINS) + 1,
    localparam int SLOTS = RELEASES + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                       in_valid,
    input keyed_ray_t                                 in_data,
    input logic                                       store_ready,
    input logic       [  NUM_CTX-1:0][1:0]            threshold16,
    input logic       [  NUM_CTX-1:0][1:0][AGE_W-1:0] age_limit,
    input logic       [  NUM_CTX-1:0]                 epoch,
    input logic       [  NUM_CTX-1:0]                 abort,
    input logic       [  NUM_CTX-1:0]                 flush,
    input logic       [  NUM_CTX-1:0]                 commit,
    input logic       [STORE_IDX_W:0]                 store_hwm,
    input logic                                       alloc_ready,
    input logic       [  INDEX_W-1:0]                 alloc_entry,
    input logic                                       entry_freed
);

  // Outputs of one design
  typedef struct packed {
    logic                              in_ready;
    logic                              write_valid;
    word_t                             write_word;
    logic [INDEX_W:0]                  open_rays;
    logic                              intake_wait;
    logic                              append_valid;
    logic [INDEX_W-1:0]                append_entry;
    logic [INDEX_W-1:0]                append_next;
    logic                              list_opened;
    logic [LIST_W-1:0]                 intake_list;
    logic [SLOTS-1:0]                  release_valid;
    logic [SLOTS-1:0][CTX_W-1:0]       release_ctx;
    logic [SLOTS-1:0][INDEX_W-1:0]     release_head;
    logic [SLOTS-1:0][INDEX_W-1:0]     release_tail;
    logic [SLOTS-1:0][PKT_COUNT_W-1:0] release_count;
    logic [SLOTS-1:0][LIST_W-1:0]      release_list;
    reason_e [SLOTS-1:0]               release_reason;
    logic [NUM_CTX-1:0]                flush_busy;
    logic                              age_release;
    logic                              due_overflow;
    logic                              order_overflow;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;
  logic reset_n;

  bhr_bin_lists_gold #(
      .DEPTH   (DEPTH),
      .BINS    (BINS),
      .RELEASES(RELEASES)
  ) u_gold (
      .clk           (clk),
      .rst_n         (reset_n),
      .in_valid      (in_valid),
      .in_ready      (gold.in_ready),
      .in_data       (in_data),
      .store_ready   (store_ready),
      .threshold16   (threshold16),
      .age_limit     (age_limit),
      .epoch         (epoch),
      .abort         (abort),
      .flush         (flush),
      .commit        (commit),
      .store_hwm     (store_hwm),
      .alloc_ready   (alloc_ready),
      .alloc_entry   (alloc_entry),
      .write_valid   (gold.write_valid),
      .write_word    (gold.write_word),
      .open_rays     (gold.open_rays),
      .entry_freed   (entry_freed),
      .intake_wait   (gold.intake_wait),
      .append_valid  (gold.append_valid),
      .append_entry  (gold.append_entry),
      .append_next   (gold.append_next),
      .list_opened   (gold.list_opened),
      .intake_list   (gold.intake_list),
      .release_valid (gold.release_valid),
      .release_ctx   (gold.release_ctx),
      .release_head  (gold.release_head),
      .release_tail  (gold.release_tail),
      .release_count (gold.release_count),
      .release_list  (gold.release_list),
      .release_reason(gold.release_reason),
      .flush_busy    (gold.flush_busy),
      .age_release   (gold.age_release),
      .due_overflow  (gold.due_overflow),
      .order_overflow(gold.order_overflow)
  );

  bhr_bin_lists_gate #(
      .DEPTH   (DEPTH),
      .BINS    (BINS),
      .RELEASES(RELEASES)
  ) u_gate (
      .clk           (clk),
      .rst_n         (reset_n),
      .in_valid      (in_valid),
      .in_ready      (gate.in_ready),
      .in_data       (in_data),
      .store_ready   (store_ready),
      .threshold16   (threshold16),
      .age_limit     (age_limit),
      .epoch         (epoch),
      .abort         (abort),
      .flush         (flush),
      .commit        (commit),
      .store_hwm     (store_hwm),
      .alloc_ready   (alloc_ready),
      .alloc_entry   (alloc_entry),
      .write_valid   (gate.write_valid),
      .write_word    (gate.write_word),
      .open_rays     (gate.open_rays),
      .entry_freed   (entry_freed),
      .intake_wait   (gate.intake_wait),
      .append_valid  (gate.append_valid),
      .append_entry  (gate.append_entry),
      .append_next   (gate.append_next),
      .list_opened   (gate.list_opened),
      .intake_list   (gate.intake_list),
      .release_valid (gate.release_valid),
      .release_ctx   (gate.release_ctx),
      .release_head  (gate.release_head),
      .release_tail  (gate.release_tail),
      .release_count (gate.release_count),
      .release_list  (gate.release_list),
      .release_reason(gate.release_reason),
      .flush_busy    (gate.flush_busy),
      .age_release   (gate.age_release),
      .due_overflow  (gate.due_overflow),
      .order_overflow(gate.order_overflow)
  );

  // Reset both in the first cycle, then as the input asks
  // verilator lint_off PROCASSINIT
  logic started = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) started <= 1'b1;
  assign reset_n = rst_n && started;

  // Compare the controls in every cycle and the data where its valid bit is set, as the store and
  // the chain read it
  a_controls :
  assert property (@(posedge clk) !reset_n ||
                   (gold.in_ready == gate.in_ready && gold.write_valid == gate.write_valid &&
                    gold.open_rays == gate.open_rays && gold.intake_wait == gate.intake_wait &&
                    gold.append_valid == gate.append_valid && gold.list_opened == gate.list_opened &&
                    gold.release_valid == gate.release_valid && gold.flush_busy == gate.flush_busy &&
                    gold.age_release == gate.age_release && gold.due_overflow == gate.due_overflow &&
                    gold.order_overflow == gate.order_overflow));

  a_write :
  assert property (@(posedge clk) !reset_n || !gold.write_valid || gold.write_word == gate.write_word);

  a_append :
  assert property (@(posedge clk) !reset_n || !gold.append_valid ||
                   (gold.append_entry == gate.append_entry && gold.append_next == gate.append_next));

  a_opened :
  assert property (@(posedge clk) !reset_n || !gold.list_opened || gold.intake_list == gate.intake_list);

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    a_release :
    assert property (@(posedge clk) !reset_n || !gold.release_valid[k] ||
                     (gold.release_ctx[k] == gate.release_ctx[k] &&
                      gold.release_head[k] == gate.release_head[k] &&
                      gold.release_tail[k] == gate.release_tail[k] &&
                      gold.release_count[k] == gate.release_count[k] &&
                      gold.release_list[k] == gate.release_list[k] &&
                      gold.release_reason[k] == gate.release_reason[k]));
  end

endmodule
