// Configuration and commands from the context manager
interface bhr_cfg_if;
  import bhr_pkg::*;

  ctx_cfg_t [NUM_CTX-1:0][1:0]     bank;
  ring_cfg_t [NUM_CTX-1:0]         ring;
  global_cfg_t                     global_cfg;
  logic [NUM_CTX-1:0]              epoch;
  logic [NUM_CTX-1:0]              init_done;
  logic [NUM_CTX-1:0]              abort;
  logic [NUM_CTX-1:0]              flush;
  logic [NUM_CTX-1:0]              commit;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] ring_rptr;

  modport ctx(
      output bank, output ring, output global_cfg, output epoch, output init_done,
      output abort, output flush, output commit, output ring_rptr
  );
  modport unit(
      input bank, input ring, input global_cfg, input epoch, input init_done,
      input abort, input flush, input commit, input ring_rptr
  );
endinterface
