interface tsh_search_if;
  import tsh_pkg::*;

  // one block to search
  logic req_valid;
  logic req_ready;
  block_seq_t req_seq;
  coord_t req_x;
  coord_t req_y;
  logic [7:0] req_lambda;
  logic [MAX_CANDIDATES-1:0] req_keep;
  mv_t [MAX_CANDIDATES-1:0] req_candidates;
  mv_t req_predictor;
  block_luma_t req_luma;

  // its result, in request order
  logic rsp_valid;
  logic rsp_ready;
  block_seq_t rsp_seq;
  mv_t rsp_mv;
  cost_t rsp_cost;
  sad_t rsp_reference;
  sad_t rsp_step_sad;
  sad_t rsp_sad;
  sad_t rsp_zero_sad;
  logic rsp_zero_valid;
  logic rsp_error;
  logic [3:0] rsp_evaluations;

  modport control(
      output req_valid,
      output req_seq,
      output req_x,
      output req_y,
      output req_lambda,
      output req_keep,
      output req_candidates,
      output req_predictor,
      output req_luma,
      input req_ready,
      input rsp_valid,
      input rsp_seq,
      input rsp_mv,
      input rsp_cost,
      input rsp_reference,
      input rsp_step_sad,
      input rsp_sad,
      input rsp_zero_sad,
      input rsp_zero_valid,
      input rsp_error,
      input rsp_evaluations,
      output rsp_ready
  );

  modport engine(
      input req_valid,
      input req_seq,
      input req_x,
      input req_y,
      input req_lambda,
      input req_keep,
      input req_candidates,
      input req_predictor,
      input req_luma,
      output req_ready,
      output rsp_valid,
      output rsp_seq,
      output rsp_mv,
      output rsp_cost,
      output rsp_reference,
      output rsp_step_sad,
      output rsp_sad,
      output rsp_zero_sad,
      output rsp_zero_valid,
      output rsp_error,
      output rsp_evaluations,
      input rsp_ready
  );
endinterface
