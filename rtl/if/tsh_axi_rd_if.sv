interface tsh_axi_rd_if;
  import tsh_pkg::*;

  logic ar_valid;
  logic ar_ready;
  addr_t ar_addr;
  axi_len_t ar_len;
  rd_tag_t ar_tag;
  logic r_valid;
  axi_data_t r_data;
  logic [1:0] r_resp;
  logic r_last;
  rd_tag_t r_tag;

  modport client(
      output ar_valid,
      output ar_addr,
      output ar_len,
      output ar_tag,
      input ar_ready,
      input r_valid,
      input r_data,
      input r_resp,
      input r_last,
      input r_tag
  );

  modport arbiter(
      input ar_valid,
      input ar_addr,
      input ar_len,
      input ar_tag,
      output ar_ready,
      output r_valid,
      output r_data,
      output r_resp,
      output r_last,
      output r_tag
  );
endinterface
