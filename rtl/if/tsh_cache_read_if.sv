interface tsh_cache_read_if;
  import tsh_pkg::*;

  logic req_valid;
  logic req_ready;
  block_seq_t req_seq;
  coord_t req_x;
  coord_t req_y;
  logic rsp_valid;
  logic [REGION_BITS-1:0] rsp_data;
  logic rsp_error;

  modport client(
      output req_valid,
      output req_seq,
      output req_x,
      output req_y,
      input req_ready,
      input rsp_valid,
      input rsp_data,
      input rsp_error
  );

  modport cache(
      input req_valid,
      input req_seq,
      input req_x,
      input req_y,
      output req_ready,
      output rsp_valid,
      output rsp_data,
      output rsp_error
  );

  modport monitor(
      input req_valid,
      input req_seq,
      input req_x,
      input req_y,
      input req_ready,
      input rsp_valid,
      input rsp_data,
      input rsp_error
  );
endinterface
