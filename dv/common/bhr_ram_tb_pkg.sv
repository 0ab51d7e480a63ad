// Stimulus and checks of the RAM wrapper benches
package bhr_ram_tb_pkg;

  // Helpers for a RAM of one shape, called from the bench's own processes so that each seed
  // keeps its stream of random numbers
  class ram_shape #(
      int WIDTH = 32,
      int DEPTH = 64
  );
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    static function logic [WIDTH-1:0] random_word();
      logic [WIDTH+31:0] bits;
      for (int word = 0; word * 32 < WIDTH; word++) begin
        bits[word*32+:32] = $urandom;
      end
      return bits[WIDTH-1:0];
    endfunction

    // Aim most accesses at a small window, so reads often find recent writes
    static function logic [ADDR_W-1:0] random_addr(int hot_base);
      if ($urandom_range(3) == 0) begin
        return ADDR_W'($urandom_range(DEPTH - 1));
      end
      return ADDR_W'((hot_base + $urandom_range(7)) % DEPTH);
    endfunction

    static function void move_window(ref int hot_base);
      if ($urandom_range(99) == 0) begin
        hot_base = $urandom_range(DEPTH - 1);
      end
    endfunction

    // Check the read of the previous cycle, if there was one
    static function void check_read(logic pending, int addr, logic [WIDTH-1:0] rdata,
                                    logic [WIDTH-1:0] expected, ref int reads_checked,
                                    ref int errors);
      if (pending) begin
        reads_checked++;
        if (rdata !== expected) begin
          errors++;
          $error("%0dx%0d: read of %0d gave %h, expected %h", DEPTH, WIDTH, addr, rdata, expected);
        end
      end
    endfunction

    // Compare the tiling with the one expected from the macro sizes
    static function void check_tiling(int macro, int columns, int rows, int got_macro,
                                      int got_columns, int got_rows, ref int errors);
      $display("%0dx%0d: macro %0d in %0d columns and %0d rows", DEPTH, WIDTH, got_macro,
               got_columns, got_rows);
      if (got_macro != macro || got_columns != columns || got_rows != rows) begin
        errors++;
        $error("%0dx%0d: tiling differs from macro %0d in %0d by %0d", DEPTH, WIDTH, macro,
               columns, rows);
      end
    endfunction

    static function void report(int writes, int reads_checked, int errors);
      $display("%0dx%0d: %0d writes, %0d reads checked, %0d errors", DEPTH, WIDTH, writes,
               reads_checked, errors);
    endfunction
  endclass

endpackage
