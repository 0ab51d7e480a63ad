// Lists in opening order
module bhr_bin_order #(
    parameter  int LISTS  = 128,
    parameter  int CLOSES = 3,
    parameter  int WINDOW = 4,
    localparam int LIST_W = $clog2(LISTS)
) (
    input logic clk,
    input logic rst_n,

    input logic              open,
    input logic [LIST_W-1:0] open_list,

    input logic [CLOSES-1:0]             close,
    input logic [CLOSES-1:0][LIST_W-1:0] close_list,

    input  logic [LISTS-1:0] request,
    output logic [LISTS-1:0] oldest,
    output logic             overflow
);

  // One entry per open list, room for the holes of one cycle's closes, which wait a cycle before
  // they can be removed, and one entry so that an opened list always has a place
  localparam int ENTRIES = LISTS + CLOSES + 2;

  typedef logic [LIST_W-1:0] list_t;

  // Entries from the oldest at 0: a used entry whose list has closed is a hole
  logic  [ENTRIES-1:0] used;
  logic  [ENTRIES-1:0] live;
  list_t [ENTRIES-1:0] list_at;

  logic  [ENTRIES-1:0] kill;
  logic  [ENTRIES-1:0] hole;
  logic  [ENTRIES-1:0] older_hole;
  logic  [ENTRIES-1:0] shift;
  logic  [ENTRIES-1:0] shift_next;
  logic  [ENTRIES-1:0] tail;
  logic  [  ENTRIES:0] added_used;
  logic  [  ENTRIES:0] added_live;
  list_t [  ENTRIES:0] added_list;

  // Mark the entries of the lists that close in this cycle
  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      kill[k] = 1'b0;
      for (int j = 0; j < CLOSES; j++) begin
        if (close[j] && close_list[j] == list_at[k]) kill[k] = 1'b1;
      end
    end
  end

  // Append an opened list at the first unused entry, before the queue moves up
  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      tail[k] = !used[k] && (k == 0 || used[k-1]);
      added_used[k] = used[k] || (open && tail[k]);
      added_live[k] = (live[k] && !kill[k]) || (open && tail[k]);
      added_list[k] = (open && tail[k]) ? open_list : list_at[k];
    end
    added_used[ENTRIES] = 1'b0;
    added_live[ENTRIES] = 1'b0;
    added_list[ENTRIES] = list_at[ENTRIES-1];
  end

  assign overflow = open && used[ENTRIES-1];

  // Close a hole by moving every later entry one place forward. The hole is the first one of the
  // previous cycle, found then by a prefix OR and registered, so that no prefix runs in front of
  // the entries. A hole made by a close waits one cycle before it can be removed.
  localparam int LEVELS = $clog2(ENTRIES);

  assign hole = used & ~live;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      if (!shift[k]) older_hole[k] = hole[k];
      else if (k + 1 < ENTRIES) older_hole[k] = hole[k+1];
      else older_hole[k] = 1'b0;
    end
  end

  for (genvar level = 0; level <= LEVELS; level++) begin : g_prefix
    logic [ENTRIES-1:0] any;

    if (level == 0) begin : g_leaf
      assign any = older_hole;
    end else begin : g_span
      assign any = g_prefix[level-1].any | (g_prefix[level-1].any << (1 << (level - 1)));
    end
  end

  assign shift_next = g_prefix[LEVELS].any;

  always_ff @(posedge clk) begin
    if (!rst_n) shift <= '0;
    else shift <= shift_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
      live <= '0;
    end else begin
      for (int k = 0; k < ENTRIES; k++) begin
        used[k] <= shift[k] ? added_used[k+1] : added_used[k];
        live[k] <= shift[k] ? added_live[k+1] : added_live[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < ENTRIES; k++) begin
      list_at[k] <= shift[k] ? added_list[k+1] : added_list[k];
    end
  end

  // Offer the oldest requesting list among the first entries. Lists ahead of it that do not
  // request are leaving for another reason, so waiting for them keeps the order.
  always_comb begin
    logic found;
    found  = 1'b0;
    oldest = '0;
    for (int k = 0; k < WINDOW && k < ENTRIES; k++) begin
      if (!found && live[k] && request[list_at[k]]) begin
        found = 1'b1;
        oldest[list_at[k]] = 1'b1;
      end
    end
  end

endmodule
