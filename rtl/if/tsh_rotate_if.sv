interface tsh_rotate_if;
  import tsh_pkg::*;

  logic request;
  ctx_tag_t tag;
  logic done;
  logic error_table_full;

  modport requester(output request, output tag, input done, input error_table_full);
  modport cache(input request, input tag, output done, output error_table_full);
endinterface
