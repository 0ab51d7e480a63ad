// Ray store banks and free lists
module bhr_bin_store
  import bhr_pkg::*;
  import bhr_bin_pkg::*;
#(
    parameter  int DEPTH   = STORE_DEPTH_FULL,
    localparam int INDEX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // Drain reads, which free their entries
    input  logic                read_valid,
    input  logic  [INDEX_W-1:0] read_entry,
    output word_t               read_word,

    // Intake writes into a free entry of the bank that is not being read
    output logic                alloc_ready,
    output logic  [INDEX_W-1:0] alloc_entry,
    input  logic                write_valid,
    input  word_t               write_word,

    output logic [      1:0][INDEX_W-1:0] free_count,
    output logic [INDEX_W:0]              used
);

  localparam int BANK_DEPTH = DEPTH / 2;
  localparam int BANK_ADDR_W = INDEX_W - 1;

  logic  [      1:0]                  bank_init_done;
  logic  [      1:0]                  head_valid;
  logic  [      1:0][BANK_ADDR_W-1:0] head_addr;
  logic  [      1:0]                  pop;
  logic  [      1:0]                  push;
  logic  [      1:0][  BANK_ADDR_W:0] bank_free;
  logic  [      1:0]                  bank_en;
  logic  [      1:0]                  bank_we;
  logic  [      1:0][BANK_ADDR_W-1:0] bank_addr;
  word_t [      1:0]                  bank_rdata;
  logic                               read_bank;
  logic                               read_bank_q;
  logic                               prefer_q;
  logic                               choose;
  logic  [INDEX_W:0]                  free_total;

  assign read_bank = read_entry[INDEX_W-1];

  // Steer the write away from the bank being read, else to the bank with more free entries
  always_comb begin
    if (read_valid) begin
      choose = !read_bank;
    end else if (head_valid[prefer_q]) begin
      choose = prefer_q;
    end else begin
      choose = !prefer_q;
    end
  end

  assign alloc_ready = head_valid[choose];
  assign alloc_entry = {choose, head_addr[choose]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_q <= 1'b0;
    end else begin
      prefer_q <= bank_free[1] > bank_free[0];
    end
  end

  // Banks and their free lists
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign pop[b]  = write_valid && (choose == 1'(b));
    assign push[b] = read_valid && (read_bank == 1'(b));

    bhr_bin_free #(
        .DEPTH(BANK_DEPTH)
    ) u_free (
        .clk       (clk),
        .rst_n     (rst_n),
        .init_done (bank_init_done[b]),
        .push      (push[b]),
        .push_addr (read_entry[BANK_ADDR_W-1:0]),
        .head_valid(head_valid[b]),
        .head_addr (head_addr[b]),
        .pop       (pop[b]),
        .count     (bank_free[b])
    );

    // Hold the enables low in reset, where the flops behind them start unknown
    assign bank_en[b]   = rst_n && (pop[b] || push[b]);
    assign bank_we[b]   = rst_n && pop[b];
    assign bank_addr[b] = pop[b] ? head_addr[b] : read_entry[BANK_ADDR_W-1:0];

    bhr_ram_1p #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(write_word),
        .rdata(bank_rdata[b])
    );

    assign free_count[b] = INDEX_W'(bank_free[b]);
  end

  // Return the word read in the previous cycle
  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_bank_q <= read_bank;
    end
  end

  assign read_word = bank_rdata[read_bank_q];

  assign init_done = &bank_init_done;
  assign free_total = (INDEX_W + 1)'(bank_free[0]) + (INDEX_W + 1)'(bank_free[1]);
  assign used = (INDEX_W + 1)'(DEPTH) - free_total;

endmodule
