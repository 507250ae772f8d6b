interface tsh_rotate_if;
  import tsh_pkg::*;

  // frame change, from the matcher
  logic request;
  ctx_tag_t tag;
  block_seq_t first_seq;
  logic done;

  // block retirement, from the mc fetch
  block_seq_t oldest;

  logic error_table_full;

  modport requester(output request, output tag, output first_seq, input done, input error_table_full);
  modport retire(output oldest);
  modport cache(
      input request,
      input tag,
      input first_seq,
      input oldest,
      output done,
      output error_table_full
  );
  modport monitor(
      input request,
      input tag,
      input first_seq,
      input oldest,
      input done,
      input error_table_full
  );
endinterface
