module tsh_mcfetch_chk
  import tsh_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          tsh_job_if.sink          jobs_in,
          tsh_job_if.source        jobs_out,
          tsh_pred_if.source       pred,
          tsh_cache_read_if.client read_luma,
          tsh_cache_read_if.client read_chroma,
          tsh_rotate_if.retire     retire
);

  localparam int unsigned SEQS = 1 << BLOCK_SEQ_BITS;
  localparam int unsigned PORTS = 2;
  localparam int unsigned READ_RING = 64;
  localparam int unsigned READ_RING_BITS = $clog2(READ_RING);
  localparam logic [3:0] LAST_PRED_ROW = 4'(PRED_ROWS - 1);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  typedef struct packed {
    block_seq_t seq;
    coord_t     x;
    coord_t     y;
  } read_t;

  // gaps between sequence numbers, negative when the second lies behind
  function automatic logic behind(input block_seq_t first, input block_seq_t second);
    block_seq_t gap;
    gap = second - first;
    return gap[BLOCK_SEQ_BITS-1];
  endfunction

  logic in_take;
  logic out_take;
  logic pred_take;
  logic [PORTS-1:0] request_take;
  logic [PORTS-1:0] response;

  assign in_take = jobs_in.valid && jobs_in.ready;
  assign out_take = jobs_out.valid && jobs_out.ready;
  assign pred_take = pred.valid && pred.ready;
  assign request_take = {
    read_chroma.req_valid && read_chroma.req_ready, read_luma.req_valid && read_luma.req_ready
  };
  assign response = {read_chroma.rsp_valid, read_luma.rsp_valid};

  // reset state
  property p_quiet_after_reset(signal);
    !rst_n |=> !signal;
  endproperty

  jobs_out_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(jobs_out.valid));
  pred_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(pred.valid));
  luma_request_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(read_luma.req_valid));
  chroma_request_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(read_chroma.req_valid));
  oldest_reset :
  assert property (disable iff (1'b0) !rst_n |=> retire.oldest == '0);

  // handshakes hold until taken
  jobs_out_stable :
  assert property (jobs_out.valid && !jobs_out.ready |=> jobs_out.valid && $stable(
      jobs_out.seq
  ) && $stable(
      jobs_out.mode
  ) && $stable(
      jobs_out.record
  ) && $stable(
      jobs_out.lines
  ) && $stable(
      jobs_out.row_end
  ) && $stable(
      jobs_out.frame_end
  ))
  else $error("jobs_out changed while held");

  pred_stable :
  assert property (pred.valid && !pred.ready |=> pred.valid && $stable(
      pred.seq
  ) && $stable(
      pred.row
  ) && $stable(
      pred.zero
  ) && $stable(
      pred.last
  ) && $stable(
      pred.data
  ))
  else $error("pred changed while held");

  luma_request_stable :
  assert property (read_luma.req_valid && !read_luma.req_ready |=> read_luma.req_valid && $stable(
      read_luma.req_x
  ) && $stable(
      read_luma.req_y
  ) && $stable(
      read_luma.req_seq
  ))
  else $error("luma request changed while held");

  chroma_request_stable :
  assert property (read_chroma.req_valid && !read_chroma.req_ready |=> read_chroma.req_valid
      && $stable(
      read_chroma.req_x
  ) && $stable(
      read_chroma.req_y
  ) && $stable(
      read_chroma.req_seq
  ))
  else $error("chroma request changed while held");

  // jobs in block order, in and out
  logic in_seen;
  logic out_seen;
  block_seq_t last_in;
  block_seq_t last_out;
  block_mode_e mode_of[SEQS];
  block_record_t record_of[SEQS];
  logic [3:0] lines_of[SEQS];
  logic reads_of[SEQS];
  logic pred_sent[SEQS];
  logic failed[SEQS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_seen  <= 1'b0;
      out_seen <= 1'b0;
      last_in  <= '0;
      last_out <= '0;
    end else begin
      if (in_take) begin
        in_seen                <= 1'b1;
        last_in                <= jobs_in.seq;
        mode_of[jobs_in.seq]   <= jobs_in.mode;
        record_of[jobs_in.seq] <= jobs_in.record;
        lines_of[jobs_in.seq]  <= jobs_in.lines;
        reads_of[jobs_in.seq]  <= jobs_in.reads;
        pred_sent[jobs_in.seq] <= 1'b0;
        failed[jobs_in.seq]    <= 1'b0;
      end
      if (out_take) begin
        out_seen <= 1'b1;
        last_out <= jobs_out.seq;
        if (jobs_out.record.error && reads_of[jobs_out.seq]) begin
          failed[jobs_out.seq] <= 1'b1;
        end
      end
      if (pred_take) begin
        pred_sent[pred.seq] <= 1'b1;
      end
    end
  end

  jobs_in_order :
  assert property (in_take && in_seen |-> jobs_in.seq == last_in + 1'b1)
  else $error("job %0d accepted after %0d", jobs_in.seq, last_in);

  jobs_in_consistent :
  assert property (in_take |-> jobs_in.reads == (jobs_in.mode != MODE_PASS))
  else $error("job %0d reads %0b with mode %0d", jobs_in.seq, jobs_in.reads, jobs_in.mode);

  jobs_out_order :
  assert property (out_take |-> (out_seen ? jobs_out.seq == last_out + 1'b1 : 1'b1)
      && in_seen && !behind(
      jobs_out.seq, last_in
  ))
  else $error("job %0d leaves after %0d", jobs_out.seq, last_out);

  jobs_out_kept :
  assert property (out_take |-> jobs_out.lines == lines_of[jobs_out.seq]
      && jobs_out.record.tag == record_of[jobs_out.seq].tag
      && jobs_out.record.row == record_of[jobs_out.seq].row
      && jobs_out.record.col == record_of[jobs_out.seq].col
      && (jobs_out.mode == mode_of[jobs_out.seq] ? jobs_out.record == record_of[jobs_out.seq]
      : jobs_out.mode == MODE_PASS && jobs_out.record.error && !jobs_out.record.valid
      && jobs_out.record.mv == '0 && jobs_out.record.confidence == '0 && !jobs_out.reads
      && reads_of[jobs_out.seq]))
  else $error("job %0d leaves changed", jobs_out.seq);

  // the reads of each block, in the order both ports issue them
  read_t expected[PORTS][READ_RING];
  logic [READ_RING_BITS:0] expected_write[PORTS];
  logic [READ_RING_BITS:0] expected_read[PORTS];
  block_seq_t request_seq[PORTS][READ_RING];
  logic [READ_RING_BITS:0] flight_write[PORTS];
  logic [READ_RING_BITS:0] flight_read[PORTS];
  logic [2:0] reads_expected[SEQS];
  logic [2:0] reads_back[PORTS][SEQS];
  read_t request[PORTS];

  assign request[0] = '{seq: read_luma.req_seq, x: read_luma.req_x, y: read_luma.req_y};
  assign request[1] = '{seq: read_chroma.req_seq, x: read_chroma.req_x, y: read_chroma.req_y};

  function automatic coord_t column(input block_col_t col, input logic signed [MV_BITS-1:0] vx,
                                    input logic chroma, input logic zero);
    coord_t origin;
    coord_t offset;
    origin = coord_t'({col, 4'b0000});
    offset = coord_t'(vx);
    if (zero) begin
      return origin;
    end
    return chroma ? origin + ((offset >>> 2) <<< 1) : origin + (offset >>> 1);
  endfunction

  function automatic coord_t line(input block_row_t row, input logic signed [MV_BITS-1:0] vy,
                                  input logic second, input logic zero);
    coord_t origin;
    coord_t offset;
    origin = coord_t'({row, 3'b000}) + (second ? coord_t'(REGION_HEIGHT) : '0);
    offset = coord_t'(vy);
    return zero ? origin : origin + (offset >>> 1);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        expected_write[port] <= '0;
        expected_read[port]  <= '0;
        flight_write[port]   <= '0;
        flight_read[port]    <= '0;
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        logic [READ_RING_BITS:0] slot;
        slot = expected_write[port];
        if (in_take && jobs_in.reads) begin
          if (jobs_in.above_usable) begin
            expected[port][READ_RING_BITS'(slot)] <= '{
                seq: jobs_in.seq,
                x: column(jobs_in.record.col, jobs_in.mv_above.x, port == 1, 1'b0),
                y: line(jobs_in.record.row, jobs_in.mv_above.y, 1'b0, 1'b0)
            };
            slot = slot + 1'b1;
          end
          for (int half = 0; half < 2; half++) begin
            expected[port][READ_RING_BITS'(slot)] <= '{
                seq: jobs_in.seq,
                x: column(jobs_in.record.col, jobs_in.record.mv.x, port == 1, 1'b0),
                y: line(jobs_in.record.row, jobs_in.record.mv.y, half == 1, 1'b0)
            };
            slot = slot + 1'b1;
          end
          if (jobs_in.mode == MODE_FALLBACK) begin
            for (int half = 0; half < 2; half++) begin
              expected[port][READ_RING_BITS'(slot)] <= '{
                  seq: jobs_in.seq,
                  x: column(jobs_in.record.col, '0, port == 1, 1'b1),
                  y: line(jobs_in.record.row, '0, half == 1, 1'b1)
              };
              slot = slot + 1'b1;
            end
          end
          expected_write[port] <= slot;
        end
        if (request_take[port]) begin
          expected_read[port] <= expected_read[port] + 1'b1;
          request_seq[port][READ_RING_BITS'(flight_write[port])] <= request[port].seq;
          flight_write[port] <= flight_write[port] + 1'b1;
        end
        if (response[port]) begin
          flight_read[port] <= flight_read[port] + 1'b1;
          reads_back[port][request_seq[port][READ_RING_BITS'(flight_read[port])]] <=
              reads_back[port][request_seq[port][READ_RING_BITS'(flight_read[port])]] + 1'b1;
        end
        if (in_take) begin
          reads_back[port][jobs_in.seq] <= '0;
        end
      end
      if (in_take) begin
        reads_expected[jobs_in.seq] <= !jobs_in.reads ? '0
            : 3'd2 + 3'(jobs_in.above_usable) + ((jobs_in.mode == MODE_FALLBACK) ? 3'd2 : 3'd0);
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    read_only_for_its_block :
    assert property (request_take[port] |-> expected_read[port] != expected_write[port]
        && request[port] == expected[port][READ_RING_BITS'(expected_read[port])])
    else
      $error(
          "port %0d read (%0d, %0d) for block %0d is not the next read due",
          port,
          request[port].x,
          request[port].y,
          request[port].seq
      );

    read_not_retired :
    assert property (request_take[port] |-> !behind(retire.oldest, request[port].seq))
    else
      $error(
          "port %0d reads for block %0d behind oldest %0d", port, request[port].seq, retire.oldest
      );

    no_response_without_read :
    assert property (response[port] |-> flight_read[port] != flight_write[port])
    else $error("port %0d response with no read outstanding", port);
  end

  // oldest moves forward, stays behind the jobs taken and passes a block only
  // once both planes have answered all its reads
  block_seq_t oldest_past;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oldest_past <= '0;
    end else begin
      oldest_past <= retire.oldest;
    end
  end

  oldest_monotonic :
  assert property (!behind(oldest_past, retire.oldest))
  else $error("oldest went back from %0d to %0d", oldest_past, retire.oldest);

  oldest_behind_jobs :
  assert property (retire.oldest != '0 |-> in_seen && !behind(retire.oldest, last_in + 1'b1))
  else $error("oldest %0d ahead of the last job %0d", retire.oldest, last_in);

  oldest_after_responses :
  assert property (retire.oldest != oldest_past |-> retire.oldest == oldest_past + 1'b1
      && reads_back[0][oldest_past] == reads_expected[oldest_past]
      && reads_back[1][oldest_past] == reads_expected[oldest_past])
  else $error("block %0d retired before its responses", oldest_past);

  // prediction rows: M rows 0 to 8, then Z rows 0 to 8 for FALLBACK
  logic pred_open;
  block_seq_t pred_block;
  logic [3:0] pred_next_row;
  logic pred_next_zero;
  logic pred_recent;

  // Forget the last predicted block once the jobs have moved half the
  // sequence range past it, because a run of PASS frames longer than that
  // would make the next predicted block look older than it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pred_open      <= 1'b0;
      pred_recent    <= 1'b0;
      pred_block     <= '0;
      pred_next_row  <= '0;
      pred_next_zero <= 1'b0;
    end else if (pred_take) begin
      pred_recent <= 1'b1;
      pred_block  <= pred.seq;
      if (pred.last) begin
        pred_open      <= 1'b0;
        pred_next_row  <= '0;
        pred_next_zero <= 1'b0;
      end else begin
        pred_open      <= 1'b1;
        pred_next_row  <= (pred.row == LAST_PRED_ROW) ? '0 : pred.row + 1'b1;
        pred_next_zero <= pred.zero || pred.row == LAST_PRED_ROW;
      end
    end else if (in_take && jobs_in.seq - pred_block == block_seq_t'(SEQS / 2)) begin
      pred_recent <= 1'b0;
    end
  end

  pred_rows_in_order :
  assert property (pred_take |-> pred.row == pred_next_row && pred.zero == pred_next_zero
      && (pred_open ? pred.seq == pred_block : (!pred_recent || !behind(
      pred_block, pred.seq - 1'b1
  ))))
  else $error("pred row %0d zero %0b of block %0d out of order", pred.row, pred.zero, pred.seq);

  pred_for_predicted_blocks :
  assert property (pred_take |-> reads_of[pred.seq] && mode_of[pred.seq] != MODE_PASS
      && !failed[pred.seq] && (!pred.zero || mode_of[pred.seq] == MODE_FALLBACK))
  else $error("pred row for block %0d, which has no prediction", pred.seq);

  pred_last_row :
  assert property (pred_take |-> pred.last == (pred.row == LAST_PRED_ROW
      && (pred.zero || mode_of[pred.seq] != MODE_FALLBACK)))
  else $error("last flag %0b on row %0d of block %0d", pred.last, pred.row, pred.seq);

  failed_without_pred :
  assert property (out_take && jobs_out.record.error && reads_of[jobs_out.seq]
      |-> !pred_sent[jobs_out.seq])
  else $error("block %0d sent prediction rows and then failed", jobs_out.seq);

endmodule
