module tsh_mcfetch
  import tsh_pkg::*;
  import tsh_mcfetch_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    // no context fields needed
    /* verilator lint_off UNUSEDSIGNAL */
          tsh_ctx_if.unit          ctx,
    /* verilator lint_on UNUSEDSIGNAL */
          tsh_job_if.sink          jobs_in,
          tsh_job_if.source        jobs_out,
          tsh_pred_if.source       pred,
          tsh_cache_read_if.client read_luma,
          tsh_cache_read_if.client read_chroma,
          tsh_rotate_if.retire     retire
);

  localparam int unsigned PORTS = 2;
  localparam int unsigned LUMA = 0;
  localparam int unsigned CHROMA = 1;
  localparam int unsigned ROW_STEP = REGION_HEIGHT;

  typedef logic [JOB_PTR_BITS-1:0] job_index_t;

  // job ring
  job_t [JOB_SLOTS-1:0] job_ring;
  logic [JOB_SLOTS-1:0] job_done;
  logic [JOB_SLOTS-1:0] job_failed;
  job_ptr_t tail;
  job_ptr_t issue_ptr;
  job_ptr_t retire_ptr;
  job_ptr_t process_ptr;
  job_ptr_t out_ptr;
  logic ring_full;
  logic job_accept;
  job_t job_in;

  assign ring_full = (tail - out_ptr) == job_ptr_t'(JOB_SLOTS);
  assign jobs_in.ready = !ring_full;
  assign job_accept = jobs_in.valid && !ring_full;

  assign job_in = '{
          seq: jobs_in.seq,
          mode: jobs_in.mode,
          record: jobs_in.record,
          lines: jobs_in.lines,
          last_row: jobs_in.last_row,
          row_end: jobs_in.row_end,
          frame_end: jobs_in.frame_end,
          reads: jobs_in.reads,
          mv_above: jobs_in.mv_above,
          above_usable: jobs_in.above_usable,
          left_usable: jobs_in.left_usable
      };

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_ring[job_index_t'(tail)] <= job_in;
    end
  end

  // read issue
  /* verilator lint_off UNUSEDSIGNAL */
  job_t issue_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic issue_valid;
  logic issue_skip;
  logic issue_advance;
  logic [PORTS-1:0] port_done;
  logic [PORTS-1:0] port_started;
  read_kind_e port_kind[PORTS];
  read_kind_e kind_now[PORTS];
  logic [PORTS-1:0] port_load;
  logic [PORTS-1:0] port_finish;
  credit_t credits_used[PORTS];
  logic [PORTS-1:0] request_valid;
  logic [PORTS-1:0] request_ready;
  coord_t request_x[PORTS];
  coord_t request_y[PORTS];
  block_seq_t request_seq[PORTS];
  logic [PORTS-1:0] response_valid;
  logic [PORTS-1:0] response_pop;

  assign issue_job = job_ring[job_index_t'(issue_ptr)];
  assign issue_valid = issue_ptr != tail;
  assign issue_skip = issue_valid && !issue_job.reads;
  assign request_ready = {read_chroma.req_ready, read_luma.req_ready};
  assign response_valid = {read_chroma.rsp_valid, read_luma.rsp_valid};

  // region origin of one read
  function automatic coord_t read_x(input block_col_t col, input logic signed [MV_BITS-1:0] vx,
                                    input read_kind_e kind, input logic chroma);
    coord_t origin;
    coord_t offset;
    coord_t result;
    origin = coord_t'({col, 4'b0000});
    offset = coord_t'(vx);
    if (kind == READ_ZERO0 || kind == READ_ZERO1) begin
      result = origin;
    end else if (chroma) begin
      result = origin + ((offset >>> 2) <<< 1);
    end else begin
      result = origin + (offset >>> 1);
    end
    return result;
  endfunction

  function automatic coord_t read_y(input block_row_t row, input logic signed [MV_BITS-1:0] vy,
                                    input read_kind_e kind);
    coord_t origin;
    coord_t offset;
    coord_t result;
    origin = coord_t'({row, 3'b000});
    offset = coord_t'(vy);
    unique case (kind)
      READ_ZERO0: result = origin;
      READ_ZERO1: result = origin + coord_t'(ROW_STEP);
      READ_OWN1:  result = origin + (offset >>> 1) + coord_t'(ROW_STEP);
      default:    result = origin + (offset >>> 1);
    endcase
    return result;
  endfunction

  for (genvar port = 0; port < PORTS; port++) begin : g_issue
    logic request_free;
    logic credit_free;
    mv_t  port_vector;

    assign port_vector = (kind_now[port] == READ_SEAM) ? issue_job.mv_above : issue_job.record.mv;
    assign kind_now[port] = port_started[port] ? port_kind[port] : first_read(
        issue_job.above_usable
    );
    assign request_free = !request_valid[port] || request_ready[port];
    assign credit_free = credits_used[port] < credit_t'(RESPONSE_DEPTH) || response_pop[port];
    assign port_load[port] = issue_valid && issue_job.reads && !port_done[port] && request_free
        && credit_free;
    assign port_finish[port] = port_done[port] || (port_load[port] && last_read(
        issue_job.mode, kind_now[port]
    ));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        request_valid[port] <= 1'b0;
        credits_used[port]  <= '0;
      end else begin
        if (port_load[port]) begin
          request_valid[port] <= 1'b1;
        end else if (request_ready[port]) begin
          request_valid[port] <= 1'b0;
        end
        credits_used[port] <= credits_used[port] + credit_t'(port_load[port])
            - credit_t'(response_pop[port]);
      end
    end

    always_ff @(posedge clk) begin
      if (port_load[port]) begin
        request_x[port] <= read_x(
            issue_job.record.col, port_vector.x, kind_now[port], port == CHROMA
        );
        request_y[port] <= read_y(issue_job.record.row, port_vector.y, kind_now[port]);
        request_seq[port] <= issue_job.seq;
      end
    end
  end

  assign issue_advance = issue_skip || (issue_valid && issue_job.reads && (&port_finish));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_done    <= '0;
      port_started <= '0;
      for (int port = 0; port < PORTS; port++) begin
        port_kind[port] <= READ_SEAM;
      end
    end else if (issue_advance) begin
      port_done    <= '0;
      port_started <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (port_load[port]) begin
          port_started[port] <= 1'b1;
          port_kind[port]    <= next_read(kind_now[port]);
          port_done[port]    <= last_read(issue_job.mode, kind_now[port]);
        end
      end
    end
  end

  assign read_luma.req_valid = request_valid[LUMA];
  assign read_luma.req_x = request_x[LUMA];
  assign read_luma.req_y = request_y[LUMA];
  assign read_luma.req_seq = request_seq[LUMA];
  assign read_chroma.req_valid = request_valid[CHROMA];
  assign read_chroma.req_x = request_x[CHROMA];
  assign read_chroma.req_y = request_y[CHROMA];
  assign read_chroma.req_seq = request_seq[CHROMA];

  // wait for both planes
  localparam int unsigned RESPONSE_BITS = REGION_BITS + 1;

  logic [RESPONSE_BITS-1:0] response_head[PORTS];
  logic [PORTS-1:0] response_empty;
  logic [RESPONSE_BITS-1:0] response_in[PORTS];

  assign response_in[LUMA]   = {read_luma.rsp_error, read_luma.rsp_data};
  assign response_in[CHROMA] = {read_chroma.rsp_error, read_chroma.rsp_data};

  for (genvar port = 0; port < PORTS; port++) begin : g_response
    // The last luma column is never interpolated, so it is not queued.
    localparam int unsigned KEPT_COLUMNS = (port == LUMA) ? REGION_WIDTH - 1 : REGION_WIDTH;
    localparam int unsigned KEPT_ROW_BITS = KEPT_COLUMNS * SAMPLE_BITS;
    localparam int unsigned KEPT_BITS = REGION_HEIGHT * KEPT_ROW_BITS + 1;

    // credits bound occupancy
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(RESPONSE_DEPTH + 1)-1:0] response_count;
    logic response_full;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [KEPT_BITS-1:0] kept_in;
    logic [KEPT_BITS-1:0] kept_head;

    always_comb begin
      kept_in[KEPT_BITS-1] = response_in[port][REGION_BITS];
      response_head[port] = '0;
      response_head[port][REGION_BITS] = kept_head[KEPT_BITS-1];
      for (int row = 0; row < REGION_HEIGHT; row++) begin
        kept_in[row*KEPT_ROW_BITS+:KEPT_ROW_BITS] =
            response_in[port][row*REGION_ROW_BITS+:KEPT_ROW_BITS];
        response_head[port][row*REGION_ROW_BITS+:KEPT_ROW_BITS] =
            kept_head[row*KEPT_ROW_BITS+:KEPT_ROW_BITS];
      end
    end

    tsh_fifo #(
        .DEPTH(RESPONSE_DEPTH),
        .WIDTH(KEPT_BITS)
    ) u_responses (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (response_valid[port]),
        .push_data(kept_in),
        .full     (response_full),
        .pop      (response_pop[port]),
        .pop_data (kept_head),
        .empty    (response_empty[port]),
        .count    (response_count)
    );
  end

  // retirement
  read_count_t arrived[PORTS];
  read_count_t retired_reads[PORTS];
  /* verilator lint_off UNUSEDSIGNAL */
  job_t retire_job;
  /* verilator lint_on UNUSEDSIGNAL */
  read_count_t retire_reads;
  logic retire_valid;
  logic retire_now;
  logic [PORTS-1:0] reads_in;
  block_seq_t oldest;

  assign retire_job   = job_ring[job_index_t'(retire_ptr)];
  assign retire_valid = retire_ptr != tail;
  assign retire_reads = reads_per_port(retire_job.above_usable, retire_job.mode);

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      reads_in[port] = (arrived[port] - retired_reads[port]) >= retire_reads;
    end
  end

  assign retire_now = retire_valid && (!retire_job.reads || (&reads_in));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oldest <= '0;
      for (int port = 0; port < PORTS; port++) begin
        arrived[port]       <= '0;
        retired_reads[port] <= '0;
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (response_valid[port]) begin
          arrived[port] <= arrived[port] + 1'b1;
        end
        if (retire_now && retire_job.reads) begin
          retired_reads[port] <= retired_reads[port] + retire_reads;
        end
      end
      if (retire_now) begin
        oldest <= retire_job.seq + 1'b1;
      end
    end
  end

  assign retire.oldest = oldest;

  // interpolation
  job_t process_job;
  logic process_valid;
  logic process_skip;
  logic process_take;
  logic finish;
  job_index_t finish_index;
  logic finish_error;
  logic store_we;
  store_addr_t store_waddr;
  pred_row_t store_wdata;
  logic emit_push;
  emit_t emit_entry;
  logic [STORE_SLOTS-1:0] slot_release;

  assign process_job   = job_ring[job_index_t'(process_ptr)];
  assign process_valid = process_ptr != tail;
  assign process_skip  = process_valid && !process_job.reads;

  tsh_mcfetch_interp u_interp (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (process_valid && process_job.reads),
      .job         (process_job),
      .job_index   (job_index_t'(process_ptr)),
      .job_take    (process_take),
      .luma_valid  (!response_empty[LUMA]),
      .luma_data   (response_head[LUMA][REGION_BITS-1:0]),
      .luma_error  (response_head[LUMA][REGION_BITS]),
      .chroma_valid(!response_empty[CHROMA]),
      .chroma_data (response_head[CHROMA][REGION_BITS-1:0]),
      .chroma_error(response_head[CHROMA][REGION_BITS]),
      .response_pop(response_pop[LUMA]),
      .finish      (finish),
      .finish_index(finish_index),
      .finish_error(finish_error),
      .store_we    (store_we),
      .store_waddr (store_waddr),
      .store_wdata (store_wdata),
      .emit_push   (emit_push),
      .emit_entry  (emit_entry),
      .slot_release(slot_release)
  );

  assign response_pop[CHROMA] = response_pop[LUMA];

  tsh_mcfetch_emit u_emit (
      .clk         (clk),
      .rst_n       (rst_n),
      .store_we    (store_we),
      .store_waddr (store_waddr),
      .store_wdata (store_wdata),
      .emit_push   (emit_push),
      .emit_entry  (emit_entry),
      .slot_release(slot_release),
      .pred        (pred)
  );

  // ring pointers and completion flags
  job_t out_job;
  logic out_ready_job;
  logic out_take;
  logic out_passed;
  logic skid_ready;
  job_t out_final;

  assign out_job = job_ring[job_index_t'(out_ptr)];
  assign out_passed = out_ptr != tail && out_ptr != retire_ptr && out_ptr != process_ptr;
  assign out_ready_job = out_passed && (!out_job.reads || job_done[job_index_t'(out_ptr)]);
  assign out_take = out_ready_job && skid_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail        <= '0;
      issue_ptr   <= '0;
      retire_ptr  <= '0;
      process_ptr <= '0;
      out_ptr     <= '0;
      job_done    <= '0;
      job_failed  <= '0;
    end else begin
      if (job_accept) begin
        tail                           <= tail + 1'b1;
        job_done[job_index_t'(tail)]   <= 1'b0;
        job_failed[job_index_t'(tail)] <= 1'b0;
      end
      if (issue_advance) begin
        issue_ptr <= issue_ptr + 1'b1;
      end
      if (retire_now) begin
        retire_ptr <= retire_ptr + 1'b1;
      end
      if (process_skip || process_take) begin
        process_ptr <= process_ptr + 1'b1;
      end
      if (finish) begin
        job_done[finish_index]   <= 1'b1;
        job_failed[finish_index] <= finish_error;
      end
      if (out_take) begin
        out_ptr <= out_ptr + 1'b1;
      end
    end
  end

  // a block with an errored read leaves as PASS with a zero record
  always_comb begin
    out_final = out_job;
    if (out_job.reads && job_failed[job_index_t'(out_ptr)]) begin
      out_final.mode = MODE_PASS;
      out_final.reads = 1'b0;
      out_final.record = '{
          tag: out_job.record.tag,
          row: out_job.record.row,
          col: out_job.record.col,
          error: 1'b1,
          default: '0
      };
    end
  end

  job_t out_data;
  logic out_valid;

  tsh_skid #(
      .WIDTH($bits(job_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_ready_job),
      .in_ready (skid_ready),
      .in_data  (out_final),
      .out_valid(out_valid),
      .out_ready(jobs_out.ready),
      .out_data (out_data)
  );

  assign jobs_out.valid = out_valid;
  assign jobs_out.seq = out_data.seq;
  assign jobs_out.mode = out_data.mode;
  assign jobs_out.record = out_data.record;
  assign jobs_out.lines = out_data.lines;
  assign jobs_out.last_row = out_data.last_row;
  assign jobs_out.row_end = out_data.row_end;
  assign jobs_out.frame_end = out_data.frame_end;
  assign jobs_out.reads = out_data.reads;
  assign jobs_out.mv_above = out_data.mv_above;
  assign jobs_out.above_usable = out_data.above_usable;
  assign jobs_out.left_usable = out_data.left_usable;

endmodule
