// Internal read channel to the memory port; read data is never backpressured
interface bhr_axi_rd_if;
  import bhr_pkg::*;

  logic                 ar_valid;
  logic                 ar_ready;
  axi_id_t              ar_id;
  addr_t                ar_addr;
  logic [AXI_LEN_W-1:0] ar_len;

  logic                 r_valid;
  axi_id_t              r_id;
  axi_data_t            r_data;
  axi_resp_e            r_resp;
  logic                 r_last;

  modport req(
      output ar_valid, output ar_id, output ar_addr, output ar_len,
      input ar_ready,
      input r_valid, input r_id, input r_data, input r_resp, input r_last
  );
  modport port(
      input ar_valid, input ar_id, input ar_addr, input ar_len,
      output ar_ready,
      output r_valid, output r_id, output r_data, output r_resp, output r_last
  );
endinterface
