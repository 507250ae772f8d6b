module tsh_search_chk
  import tsh_pkg::*;
  import tsh_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tsh_search_if.engine     search,
    tsh_cache_read_if.client read,

    // evaluation results, with the sequence number of their block
    input logic       result_valid,
    input block_seq_t result_seq,
    input eval_tag_t  result_tag,
    input mv_t        result_mv,
    input cost_t      result_cost,
    input sad_t       result_sad
);

  localparam int unsigned SEQ_COUNT = 2 ** BLOCK_SEQ_BITS;
  localparam int unsigned BLOCK_RING = 16;
  localparam int unsigned BLOCK_RING_BITS = $clog2(BLOCK_RING);
  localparam int unsigned READ_RING = 64;
  localparam int unsigned READ_RING_BITS = $clog2(READ_RING);
  localparam int unsigned MAX_READS = 2 * MAX_EVALUATIONS;
  localparam int X_REACH = MV_X_LIMIT / 2;
  localparam int Y_REACH = MV_Y_LIMIT / 2;

  typedef logic [BLOCK_RING_BITS-1:0] block_pointer_t;
  typedef logic [READ_RING_BITS-1:0] read_pointer_t;
  typedef logic [5:0] read_count_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic block_accept;
  logic block_respond;
  logic read_accept;

  assign block_accept  = search.req_valid && search.req_ready;
  assign block_respond = search.rsp_valid && search.rsp_ready;
  assign read_accept   = read.req_valid && read.req_ready;

  // handshakes
  request_held :
  assert property (search.req_valid && !search.req_ready |=> search.req_valid && $stable(
      search.req_seq
  ) && $stable(
      search.req_x
  ) && $stable(
      search.req_y
  ) && $stable(
      search.req_lambda
  ) && $stable(
      search.req_keep
  ) && $stable(
      search.req_candidates
  ) && $stable(
      search.req_predictor
  ) && $stable(
      search.req_luma
  ))
  else $error("search request changed before it was accepted");

  response_held :
  assert property (search.rsp_valid && !search.rsp_ready |=> search.rsp_valid && $stable(
      search.rsp_seq
  ) && $stable(
      search.rsp_mv
  ) && $stable(
      search.rsp_cost
  ) && $stable(
      search.rsp_reference
  ) && $stable(
      search.rsp_step_sad
  ) && $stable(
      search.rsp_sad
  ) && $stable(
      search.rsp_zero_sad
  ) && $stable(
      search.rsp_zero_valid
  ) && $stable(
      search.rsp_error
  ) && $stable(
      search.rsp_evaluations
  ))
  else $error("search result changed before it was taken");

  read_held :
  assert property (read.req_valid && !read.req_ready |=> read.req_valid && $stable(
      read.req_seq
  ) && $stable(
      read.req_x
  ) && $stable(
      read.req_y
  ))
  else $error("luma read changed before it was accepted");

  // request contents
  function automatic logic vector_in_range(input mv_t mv);
    int x;
    int y;
    x = int'($signed(mv.x));
    y = int'($signed(mv.y));
    return x >= -MV_X_LIMIT && x <= MV_X_LIMIT && y >= -MV_Y_LIMIT && y <= MV_Y_LIMIT;
  endfunction

  logic candidates_in_range;

  always_comb begin
    candidates_in_range = vector_in_range(search.req_predictor);
    for (int k = 0; k < MAX_CANDIDATES; k++) begin
      candidates_in_range &= vector_in_range(search.req_candidates[k]);
    end
  end

  request_has_candidate :
  assert property (search.req_valid |-> search.req_keep != '0)
  else $error("block %0d has no candidate", search.req_seq);

  request_in_range :
  assert property (search.req_valid |-> candidates_in_range)
  else $error("block %0d has a candidate or predictor outside the vector range", search.req_seq);

  response_zero_final :
  assert property (search.rsp_valid && search.rsp_mv == '0 |->
      search.rsp_zero_valid && search.rsp_zero_sad == search.rsp_sad)
  else $error("block %0d ends at the zero vector without its SAD as ZERO_SAD", search.rsp_seq);

  // blocks in flight
  logic [SEQ_COUNT-1:0] active;
  coord_t origin_x[SEQ_COUNT];
  coord_t origin_y[SEQ_COUNT];
  read_count_t reads_issued[SEQ_COUNT];
  read_count_t reads_returned[SEQ_COUNT];
  coord_t last_read_x[SEQ_COUNT];
  coord_t last_read_y[SEQ_COUNT];

  block_seq_t block_ring[BLOCK_RING];
  block_pointer_t block_head;
  block_pointer_t block_tail;
  logic [BLOCK_RING_BITS:0] blocks_in_flight;

  block_seq_t read_ring[READ_RING];
  read_pointer_t read_head;
  read_pointer_t read_tail;
  logic [READ_RING_BITS:0] reads_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active            <= '0;
      block_head        <= '0;
      block_tail        <= '0;
      blocks_in_flight  <= '0;
      read_head         <= '0;
      read_tail         <= '0;
      reads_outstanding <= '0;
    end else begin
      if (block_accept) begin
        active[search.req_seq]         <= 1'b1;
        origin_x[search.req_seq]       <= search.req_x;
        origin_y[search.req_seq]       <= search.req_y;
        reads_issued[search.req_seq]   <= '0;
        reads_returned[search.req_seq] <= '0;
        block_ring[block_tail]         <= search.req_seq;
        block_tail                     <= block_tail + 1'b1;
      end
      if (block_respond) begin
        active[search.rsp_seq] <= 1'b0;
        block_head             <= block_head + 1'b1;
      end
      blocks_in_flight <= blocks_in_flight + (BLOCK_RING_BITS + 1)'(block_accept) -
          (BLOCK_RING_BITS + 1)'(block_respond);

      if (read_accept) begin
        reads_issued[read.req_seq] <= reads_issued[read.req_seq] + 1'b1;
        last_read_x[read.req_seq]  <= read.req_x;
        last_read_y[read.req_seq]  <= read.req_y;
        read_ring[read_tail]       <= read.req_seq;
        read_tail                  <= read_tail + 1'b1;
      end
      if (read.rsp_valid) begin
        reads_returned[read_ring[read_head]] <= reads_returned[read_ring[read_head]] + 1'b1;
        read_head <= read_head + 1'b1;
      end
      reads_outstanding <= reads_outstanding + (READ_RING_BITS + 1)'(read_accept) -
          (READ_RING_BITS + 1)'(read.rsp_valid);
    end
  end

  // order of results
  request_seq_unused :
  assert property (block_accept |-> !active[search.req_seq])
  else $error("block %0d requested while still in flight", search.req_seq);

  block_ring_room :
  assert property (32'(blocks_in_flight) < BLOCK_RING)
  else $error("more than %0d blocks in flight", BLOCK_RING - 1);

  response_in_order :
  assert property (search.rsp_valid |-> blocks_in_flight != '0 &&
      search.rsp_seq == block_ring[block_head])
  else $error("result for block %0d out of request order", search.rsp_seq);

  evaluations_bounded :
  assert property (search.rsp_valid |-> search.rsp_evaluations != '0 &&
      32'(search.rsp_evaluations) <= MAX_EVALUATIONS)
  else $error("block %0d reports %0d evaluations", search.rsp_seq, search.rsp_evaluations);

  response_after_reads :
  assert property (search.rsp_valid |->
      reads_issued[search.rsp_seq] == read_count_t'(2 * search.rsp_evaluations) &&
      reads_returned[search.rsp_seq] == reads_issued[search.rsp_seq])
  else
    $error(
        "block %0d answered with %0d evaluations, %0d reads issued and %0d returned",
        search.rsp_seq,
        search.rsp_evaluations,
        reads_issued[search.rsp_seq],
        reads_returned[search.rsp_seq]
    );

  // every integer step in range evaluated once, and the largest of their SADs
  cost_t candidate_cost[SEQ_COUNT];
  mv_t candidate_mv[SEQ_COUNT];
  logic [STEPS-1:0] steps_seen[SEQ_COUNT];
  sad_t step_sad_max[SEQ_COUNT];
  logic [STEPS-1:0] steps_in_range;
  logic [STEPS-1:0] result_step_match;
  logic result_step_new;

  function automatic logic [STEPS-1:0] steps_around(input mv_t center, input mv_t mv);
    logic [STEPS-1:0] match;
    int dx;
    int dy;
    dx = int'($signed(mv.x)) - int'($signed(center.x));
    dy = int'($signed(mv.y)) - int'($signed(center.y));
    match[STEP_LEFT] = dx == -2 && dy == 0;
    match[STEP_RIGHT] = dx == 2 && dy == 0;
    match[STEP_UP] = dx == 0 && dy == -2;
    match[STEP_DOWN] = dx == 0 && dy == 2;
    return match;
  endfunction

  always_comb begin
    int x;
    int y;
    x = int'($signed(candidate_mv[search.rsp_seq].x));
    y = int'($signed(candidate_mv[search.rsp_seq].y));
    steps_in_range[STEP_LEFT] = x - 2 >= -MV_X_LIMIT;
    steps_in_range[STEP_RIGHT] = x + 2 <= MV_X_LIMIT;
    steps_in_range[STEP_UP] = y - 2 >= -MV_Y_LIMIT;
    steps_in_range[STEP_DOWN] = y + 2 <= MV_Y_LIMIT;
  end

  // integer result at a new step of c
  always_comb begin
    logic [STEPS-1:0] repeated;
    result_step_match = steps_around(candidate_mv[result_seq], result_mv);
    repeated = steps_seen[result_seq] & result_step_match;
    result_step_new = $countones(result_step_match) == 1 && repeated == '0;
  end

  always_ff @(posedge clk) begin
    if (block_accept) begin
      candidate_cost[search.req_seq] <= '1;
      steps_seen[search.req_seq] <= '0;
      step_sad_max[search.req_seq] <= '0;
    end
    if (result_valid && result_tag.phase == SEARCH_CANDIDATES &&
        result_cost < candidate_cost[result_seq]) begin
      candidate_cost[result_seq] <= result_cost;
      candidate_mv[result_seq]   <= result_mv;
    end
    if (result_valid && result_tag.phase == SEARCH_INTEGER) begin
      steps_seen[result_seq] <= steps_seen[result_seq] | result_step_match;
      if (result_sad > step_sad_max[result_seq]) begin
        step_sad_max[result_seq] <= result_sad;
      end
    end
  end

  integer_step_placed :
  assert property (result_valid && result_tag.phase == SEARCH_INTEGER |-> result_step_new)
  else
    $error(
        "block %0d evaluates an integer step at (%0d, %0d) off the best candidate",
        result_seq,
        result_mv.x,
        result_mv.y
    );

  response_step_sad :
  assert property (search.rsp_valid |-> steps_seen[search.rsp_seq] == steps_in_range &&
      search.rsp_step_sad == step_sad_max[search.rsp_seq])
  else
    $error(
        "block %0d returns step SAD %0d over steps %b, expected %0d over steps %b",
        search.rsp_seq,
        search.rsp_step_sad,
        steps_seen[search.rsp_seq],
        step_sad_max[search.rsp_seq],
        steps_in_range
    );

  // reads
  int   read_dx;
  int   read_dy;
  logic read_first;

  assign read_dx = int'(read.req_x) - int'(origin_x[read.req_seq]);
  assign read_dy = int'(read.req_y) - int'(origin_y[read.req_seq]);
  assign read_first = !reads_issued[read.req_seq][0];

  read_of_active_block :
  assert property (read.req_valid |-> active[read.req_seq])
  else $error("read for block %0d, which is not in flight", read.req_seq);

  read_budget :
  assert property (read.req_valid |-> 32'(reads_issued[read.req_seq]) < MAX_READS)
  else $error("block %0d reads more than %0d times", read.req_seq, MAX_READS);

  read_in_range :
  assert property (read.req_valid && read_first |-> read_dx >= -X_REACH && read_dx <= X_REACH &&
      read_dy >= -Y_REACH && read_dy <= Y_REACH)
  else
    $error(
        "read of block %0d at offset (%0d, %0d) outside the vector range",
        read.req_seq,
        read_dx,
        read_dy
    );

  read_pair :
  assert property (read.req_valid && !read_first |->
      read.req_x == last_read_x[read.req_seq] &&
      read.req_y == last_read_y[read.req_seq] + coord_t'(REGION_HEIGHT))
  else $error("second read of block %0d is not five rows below the first", read.req_seq);

  read_response_expected :
  assert property (read.rsp_valid |-> reads_outstanding != '0)
  else $error("read response with no read outstanding");

  read_ring_room :
  assert property (32'(reads_outstanding) < READ_RING)
  else $error("more than %0d reads outstanding", READ_RING - 1);

  // throughput figures
  int unsigned cycle;
  int unsigned start_cycle[SEQ_COUNT];
  int unsigned port_clocks[SEQ_COUNT];
  logic result_waiting;
  int unsigned blocks_done;
  int unsigned port_clocks_max;
  longint unsigned port_clocks_sum;
  int unsigned latency_max;
  longint unsigned latency_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle           <= 0;
      result_waiting  <= 1'b0;
      blocks_done     <= 0;
      port_clocks_max <= 0;
      port_clocks_sum <= 0;
      latency_max     <= 0;
      latency_sum     <= 0;
    end else begin
      cycle <= cycle + 1;
      if (block_accept) begin
        start_cycle[search.req_seq] <= cycle;
        port_clocks[search.req_seq] <= 0;
      end
      if (read.req_valid) begin
        port_clocks[read.req_seq] <= port_clocks[read.req_seq] + 1;
      end
      result_waiting <= search.rsp_valid && !search.rsp_ready;
      if (search.rsp_valid && !result_waiting) begin
        blocks_done <= blocks_done + 1;
        port_clocks_sum <= port_clocks_sum + longint'(port_clocks[search.rsp_seq]);
        latency_sum <= latency_sum + 64'(cycle - start_cycle[search.rsp_seq]);
        if (port_clocks[search.rsp_seq] > port_clocks_max) begin
          port_clocks_max <= port_clocks[search.rsp_seq];
        end
        if (cycle - start_cycle[search.rsp_seq] > latency_max) begin
          latency_max <= cycle - start_cycle[search.rsp_seq];
        end
      end
    end
  end

  final begin
    if (blocks_done == 0) begin
      $display("measure search: no blocks searched");
    end else begin
      $display(
          "measure search: %0d blocks, read port %0d clocks per block at most, %0.2f on average",
          blocks_done, port_clocks_max, real'(port_clocks_sum) / real'(blocks_done));
      $display("measure search: request to result %0d clocks at most, %0.2f on average",
               latency_max, real'(latency_sum) / real'(blocks_done));
    end
  end

endmodule
