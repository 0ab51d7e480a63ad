// Queue of slot numbers with several pushes a cycle
module bhr_sched_queue
  import bhr_pkg::*;
#(
    parameter  int               PORTS     = 8,
    parameter  logic [PORTS-1:0] PORT_MASK = '1,
    parameter  int               BANKS     = 8,
    parameter  int               WIDTH     = SLOT_W,
    parameter  int               DEPTH     = NUM_SLOTS,
    localparam int               FILL_W    = $clog2(DEPTH + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [ PORTS-1:0]            push_valid,
    input  logic [ PORTS-1:0][WIDTH-1:0] push_slot,
    input  logic                         pop,
    output logic                         filled,
    output logic [ WIDTH-1:0]            head,
    output logic [FILL_W-1:0]            count
);

  localparam int BANK_W = $clog2(BANKS);
  localparam int POS_W = $clog2(DEPTH);
  localparam int ROW_W = POS_W - BANK_W;
  localparam int ROWS = DEPTH / BANKS;
  localparam int RANK_W = $clog2(PORTS + 1);

  // Give each push its rank among the pushes of the cycle, in port order

  logic [ PORTS-1:0]             valid;
  logic [ PORTS-1:0][RANK_W-1:0] rank;
  logic [RANK_W-1:0]             pushes;
  logic [ WIDTH-1:0]             first_slot;

  assign valid = push_valid & PORT_MASK;

  always_comb begin
    pushes     = '0;
    first_slot = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (valid[p]) first_slot = push_slot[p];
    end
    for (int p = 0; p < PORTS; p++) begin
      rank[p] = pushes;
      pushes  = pushes + RANK_W'(valid[p]);
    end
  end

  // Positions: pushes are written from the write position on, reads take the read position

  logic [ POS_W-1:0] write_pos;
  logic [ POS_W-1:0] read_pos;
  logic [FILL_W-1:0] stored;
  logic              out_valid;
  logic              out_fresh;
  logic [ WIDTH-1:0] out_slot;
  logic [BANK_W-1:0] read_bank;
  logic              taken;
  logic              load;
  logic              advance;
  logic              bypass;
  logic              fetch;

  assign taken   = pop && out_valid;
  assign load    = !out_valid || pop;
  assign fetch   = stored != '0 && load;
  assign bypass  = stored == '0 && load && pushes != '0;
  assign advance = load && (stored != '0 || pushes != '0);

  // Form the sums for both outcomes ahead of pop, and pick with gates rather than a multiplexer.
  // The consumer derives pop from the head through a slot select, and synthesis turns a plain
  // choice between the two sums back into a subtract after pop.
  logic [FILL_W-1:0] stored_kept;
  logic [FILL_W-1:0] stored_left;
  logic [FILL_W-1:0] count_kept;
  logic [FILL_W-1:0] count_left;
  logic [ POS_W-1:0] read_next;

  assign stored_kept = stored + FILL_W'(pushes);
  assign stored_left = stored_kept - 1'b1;
  assign count_kept  = count + FILL_W'(pushes);
  assign count_left  = count_kept - 1'b1;
  assign read_next   = read_pos + 1'b1;

  // Bank b takes the push whose position falls on it, so the pushes of a cycle never share a bank
  logic [BANKS-1:0][WIDTH-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [BANK_W-1:0] offset;
    logic              write;
    logic [ WIDTH-1:0] wdata;
    logic [ ROW_W-1:0] waddr;
    logic              read;

    assign offset = BANK_W'(b) - write_pos[BANK_W-1:0];
    assign waddr  = ROW_W'((write_pos + POS_W'(offset)) >> BANK_W);
    assign read   = fetch && read_pos[BANK_W-1:0] == BANK_W'(b) && rst_n;

    always_comb begin
      write = 1'b0;
      wdata = '0;
      for (int p = 0; p < PORTS; p++) begin
        if (valid[p] && rank[p] == RANK_W'(offset)) begin
          write = 1'b1;
          wdata = push_slot[p];
        end
      end
    end

    bhr_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(ROWS)
    ) u_bank (
        .clk  (clk),
        .re   (read),
        .raddr(read_pos[POS_W-1:BANK_W]),
        .rdata(bank_rdata[b]),
        .we   (write && rst_n),
        .waddr(waddr),
        .wdata(wdata)
    );
  end

  // Hold the head in a register, loaded from a bank read or, into an empty queue, from the first push

  assign filled = out_valid;
  assign head   = out_fresh ? bank_rdata[read_bank] : out_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pos <= '0;
      read_pos  <= '0;
      stored    <= '0;
      count     <= '0;
      out_valid <= 1'b0;
      out_fresh <= 1'b0;
    end else begin
      write_pos <= write_pos + POS_W'(pushes);
      read_pos  <= ({POS_W{advance}} & read_next) | ({POS_W{!advance}} & read_pos);
      stored    <= ({FILL_W{advance}} & stored_left) | ({FILL_W{!advance}} & stored_kept);
      count     <= ({FILL_W{taken}} & count_left) | ({FILL_W{!taken}} & count_kept);
      out_fresh <= fetch;
      if (advance) begin
        out_valid <= 1'b1;
      end else if (taken) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_slot <= bypass ? first_slot : head;
    if (fetch) read_bank <= read_pos[BANK_W-1:0];
  end

endmodule
