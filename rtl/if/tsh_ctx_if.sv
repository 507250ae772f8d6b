interface tsh_ctx_if;
  import tsh_pkg::*;

  // frame start at the input
  logic start;
  logic input_error;
  logic full;
  ctx_tag_t start_tag;
  frame_ctx_t next;

  // committed contexts
  frame_ctx_t ctx[CTX_DEPTH];
  logic [CTX_DEPTH-1:0] live;

  // frame leaves the output
  logic retire;
  ctx_tag_t retire_tag;

  modport ctrl(
      input start,
      input input_error,
      input retire,
      input retire_tag,
      output full,
      output start_tag,
      output next,
      output ctx,
      output live
  );

  modport ingress(
      output start,
      output input_error,
      input full,
      input start_tag,
      input next
  );

  modport writer(
      input ctx,
      input live,
      output retire,
      output retire_tag
  );

  modport unit(input ctx, input live);
endinterface
