// Internal write channel to the memory port; a burst's beats follow its address in order
interface bhr_axi_wr_if;
  import bhr_pkg::*;

  logic                  aw_valid;
  logic                  aw_ready;
  axi_id_t               aw_id;
  addr_t                 aw_addr;
  logic [AXI_LEN_W-1:0]  aw_len;

  logic                  w_valid;
  logic                  w_ready;
  axi_data_t             w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic                  w_last;

  logic                  b_valid;
  axi_id_t               b_id;
  axi_resp_e             b_resp;

  modport req(
      output aw_valid, output aw_id, output aw_addr, output aw_len, input aw_ready,
      output w_valid, output w_data, output w_strb, output w_last, input w_ready,
      input b_valid, input b_id, input b_resp
  );
  modport port(
      input aw_valid, input aw_id, input aw_addr, input aw_len, output aw_ready,
      input w_valid, input w_data, input w_strb, input w_last, output w_ready,
      output b_valid, output b_id, output b_resp
  );
endinterface
