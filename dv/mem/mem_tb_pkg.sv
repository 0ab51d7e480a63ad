// Shared definitions of the memory port testbenches
package mem_tb_pkg;
  import bhr_pkg::*;

  // Memory content that no write has touched, a function of the 16-byte word address
  function automatic logic [AXI_DATA_W-1:0] background(addr_t beat_addr);
    logic [63:0] mix;
    mix = {24'h5a17c3, beat_addr} ^ 64'h9e37_79b9_7f4a_7c15;
    mix = mix ^ (mix >> 29);
    mix = mix * 64'hbf58_476d_1ce4_e5b9;
    mix = mix ^ (mix >> 32);
    return {mix, ~mix ^ {24'h0, beat_addr}};
  endfunction

  // True in the given percentage of calls
  function automatic logic chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  // Watchdog of every phase, in cycles
  localparam int DRAIN_LIMIT = 20_000;

endpackage
