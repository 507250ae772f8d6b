interface tsh_axi_wr_if;
  import tsh_pkg::*;

  logic aw_valid;
  logic aw_ready;
  addr_t aw_addr;
  axi_len_t aw_len;
  logic w_valid;
  logic w_ready;
  axi_data_t w_data;
  axi_strb_t w_strb;
  logic w_last;
  logic b_valid;
  logic [1:0] b_resp;

  modport client(
      output aw_valid,
      output aw_addr,
      output aw_len,
      output w_valid,
      output w_data,
      output w_strb,
      output w_last,
      input aw_ready,
      input w_ready,
      input b_valid,
      input b_resp
  );

  modport arbiter(
      input aw_valid,
      input aw_addr,
      input aw_len,
      input w_valid,
      input w_data,
      input w_strb,
      input w_last,
      output aw_ready,
      output w_ready,
      output b_valid,
      output b_resp
  );
endinterface
