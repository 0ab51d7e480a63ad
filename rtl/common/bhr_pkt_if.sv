// Packet drain from the bin manager, one ray per beat
interface bhr_pkt_if;
  import bhr_pkg::*;

  logic                                  valid;
  logic                                  ready;
  pkt_ray_t                              data;
  logic [NUM_CTX-1:0][PKT_COUNT_W-1:0]   head_count;
  logic [NUM_CTX-1:0]                    take;

  modport src(output valid, output data, output head_count, input ready, input take);
  modport dst(input valid, input data, input head_count, output ready, output take);
endinterface
