interface tsh_lb_port_if;
  import tsh_pkg::*;

  logic req_valid;
  logic req_ready;
  logic req_write;
  lb_slot_t req_slot;
  lb_col_t req_col;
  lb_word_t req_wdata;
  logic rsp_valid;
  lb_word_t rsp_data;

  modport client(
      output req_valid,
      output req_write,
      output req_slot,
      output req_col,
      output req_wdata,
      input req_ready,
      input rsp_valid,
      input rsp_data
  );

  modport linebuf(
      input req_valid,
      input req_write,
      input req_slot,
      input req_col,
      input req_wdata,
      output req_ready,
      output rsp_valid,
      output rsp_data
  );
endinterface
