module tsh_search_chk
  import tsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tsh_search_if.engine     search,
    tsh_cache_read_if.client read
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
