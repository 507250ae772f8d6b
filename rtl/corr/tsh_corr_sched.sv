module tsh_corr_sched
  import tsh_pkg::*;
  import tsh_corr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
           tsh_window_if.correlation window,
           tsh_ctx_if.unit           ctx,
    output corr_read_job_t           dec_job,
    output logic                     dec_job_valid,
    input  logic                     dec_job_done,
    output corr_read_job_t           load_job,
    output logic                     load_job_valid,
    input  logic                     load_job_done,
    output logic                     product_correlate,
    output logic                     product_job_valid,
    input  logic                     product_job_done,
    output corr_read_job_t           write_job,
    output logic                     write_job_valid,
    input  logic                     write_job_done,
    output corr_result_job_t         result_job,
    output logic                     result_job_valid,
    input  logic                     result_job_done,
    output logic                     claim,
    output logic                     claim_bank,
    output ctx_tag_t                 claim_tag,
    input  logic                     spec_write_idle
);

  localparam int unsigned EVENT_DEPTH = 6;
  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned RESULT_DEPTH = 3;
  localparam int unsigned FLIGHT_BITS = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned READ_BITS = $clog2(EVENT_DEPTH + 1);

  typedef struct packed {
    logic                         end_only;
    ctx_tag_t                     tag;
    window_row_t                  row;
    logic [WINDOW_COUNT_BITS-1:0] columns;
    logic                         restart;
    logic [7:0]                   peak_frac;
    addr_t                        dec_base;
    addr_t                        spec_rd_base;
    addr_t                        spec_wr_base;
  } window_event_t;

  window_event_t                              event_in;
  window_event_t                              event_head;
  logic                                       event_empty;
  logic                                       event_pop;
  logic                                       event_push;
  window_col_t                                column;
  logic                                       last_column;
  logic                                       any_frame;
  ctx_tag_t                                   frame_tag;
  logic                                       frame_bank;
  logic                                       frame_parity;
  logic                                       new_frame;
  logic                                       job_bank;
  logic                                       job_parity;
  corr_job_t                                  job;
  logic                                       dispatch;
  logic                                       room;
  logic                                       dec_full;
  logic                                       load_full;
  logic                                       product_full;
  logic                                       write_full;
  logic                                       result_full;
  logic                                       dec_empty;
  logic                                       load_empty;
  logic                                       product_empty;
  logic                                       write_empty;
  logic                                       result_empty;
  logic                                       change_ok;
  logic                                       frame_single;
  logic          [           FLIGHT_BITS-1:0] in_flight       [2];
  logic                                       dec_last;
  logic                                       row_read;
  logic          [             READ_BITS-1:0] rows_read;
  logic                                       retire_push;
  logic                                       retire_end;
  logic                                       retire_empty;
  logic                                       retire_now;

  // unused queue counts and flags
  // verilator lint_off UNUSEDSIGNAL
  logic                                       event_full;
  logic          [ $clog2(EVENT_DEPTH+1)-1:0] event_count;
  logic          [ $clog2(STAGE_DEPTH+1)-1:0] dec_count;
  logic          [ $clog2(STAGE_DEPTH+1)-1:0] load_count;
  logic          [ $clog2(STAGE_DEPTH+1)-1:0] product_count;
  logic          [ $clog2(STAGE_DEPTH+1)-1:0] write_count;
  logic          [$clog2(RESULT_DEPTH+1)-1:0] result_count;
  logic                                       dec_last_full;
  logic                                       dec_last_empty;
  logic          [ $clog2(STAGE_DEPTH+1)-1:0] dec_last_count;
  logic                                       retire_full;
  logic          [ $clog2(EVENT_DEPTH+1)-1:0] retire_count;
  logic                                       last_row_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign last_row_unused = window.last_row;

  // An event takes its frame fields on arrival, while the context is live.
  assign event_push = window.row_ready || window.frame_end;
  assign event_in.end_only = window.frame_end;
  assign event_in.tag = window.tag;
  assign event_in.row = window.row;
  assign event_in.columns = window.columns;
  assign event_in.restart = ctx.ctx[window.tag].restart;
  assign event_in.peak_frac = ctx.ctx[window.tag].peak_frac;
  assign event_in.dec_base = ctx.ctx[window.tag].dec_wr_base;
  assign event_in.spec_rd_base = ctx.ctx[window.tag].spec_rd_base;
  assign event_in.spec_wr_base = ctx.ctx[window.tag].spec_wr_base;

  tsh_fifo #(
      .DEPTH(EVENT_DEPTH),
      .WIDTH($bits(window_event_t))
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (event_push),
      .push_data(event_in),
      .full     (event_full),
      .pop      (event_pop),
      .pop_data (event_head),
      .empty    (event_empty),
      .count    (event_count)
  );

  // table bank and error slot per frame
  assign new_frame = !event_empty && (!any_frame || event_head.tag != frame_tag);
  assign job_bank = new_frame ? !frame_bank : frame_bank;
  assign job_parity = new_frame ? !frame_parity : frame_parity;

  // A new frame waits for the frame two back to leave its bank, for the fit of
  // a lone window before it, whose marks the new frame's DEC reads would set,
  // and for every SPEC write that its loads may read back.
  assign change_ok = in_flight[job_bank] == '0 &&
      !(frame_single && in_flight[frame_bank] != '0) &&
      write_empty && spec_write_idle;

  assign room = !dec_full && !load_full && !product_full && !write_full && !result_full;
  assign last_column = {1'b0, column} + 1'b1 == event_head.columns;
  assign dispatch = !event_empty && !event_head.end_only && room && (!new_frame || change_ok);
  assign event_pop = !event_empty &&
      (event_head.end_only ? !new_frame || change_ok : dispatch && last_column);

  assign claim = new_frame && change_ok && (event_head.end_only || dispatch);
  assign claim_bank = job_bank;
  assign claim_tag = event_head.tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column <= '0;
      any_frame <= 1'b0;
      frame_tag <= '0;
      frame_bank <= 1'b1;
      frame_parity <= 1'b1;
      frame_single <= 1'b0;
    end else begin
      if (dispatch) begin
        column <= last_column ? '0 : column + 1'b1;
      end
      if (claim) begin
        any_frame <= 1'b1;
        frame_tag <= event_head.tag;
        frame_bank <= job_bank;
        frame_parity <= job_parity;
        frame_single <= dispatch;
      end else if (dispatch) begin
        frame_single <= 1'b0;
      end
    end
  end

  // jobs in flight per bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight[0] <= '0;
      in_flight[1] <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        in_flight[b] <= in_flight[b] + FLIGHT_BITS'(dispatch && job_bank == 1'(b)) -
            FLIGHT_BITS'(result_job_done && result_job.job.bank == 1'(b));
      end
    end
  end

  // Events retire in order, one a clock. A row event waits for the DEC reads
  // of its last window, because the ingress may write its slot again then.
  tsh_fifo #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(1)
  ) u_dec_last (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dispatch),
      .push_data(last_column),
      .full     (dec_last_full),
      .pop      (dec_job_done),
      .pop_data (dec_last),
      .empty    (dec_last_empty),
      .count    (dec_last_count)
  );

  assign row_read = dec_job_done && dec_last;
  assign retire_push = event_pop;

  tsh_fifo #(
      .DEPTH(EVENT_DEPTH),
      .WIDTH(1)
  ) u_retires (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (retire_push),
      .push_data(event_head.end_only),
      .full     (retire_full),
      .pop      (retire_now),
      .pop_data (retire_end),
      .empty    (retire_empty),
      .count    (retire_count)
  );

  assign retire_now = !retire_empty && (retire_end || rows_read != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_read <= '0;
      window.retire <= 1'b0;
    end else begin
      rows_read <= rows_read + READ_BITS'(row_read) - READ_BITS'(retire_now && !retire_end);
      window.retire <= retire_now;
    end
  end

  // window jobs for every stage
  assign job.tag = event_head.tag;
  assign job.row = event_head.row;
  assign job.col = column;
  assign job.correlate = !event_head.restart;
  assign job.bank = job_bank;
  assign job.parity = job_parity;

  tsh_fifo #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH($bits(corr_read_job_t))
  ) u_dec_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dispatch),
      .push_data({job, event_head.dec_base + addr_t'({job.row, job.col, 11'b0})}),
      .full     (dec_full),
      .pop      (dec_job_done),
      .pop_data (dec_job),
      .empty    (dec_empty),
      .count    (dec_count)
  );

  tsh_fifo #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH($bits(corr_read_job_t))
  ) u_load_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dispatch),
      .push_data({job, event_head.spec_rd_base + addr_t'({job.row, job.col, 12'b0})}),
      .full     (load_full),
      .pop      (load_job_done),
      .pop_data (load_job),
      .empty    (load_empty),
      .count    (load_count)
  );

  tsh_fifo #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(1)
  ) u_product_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dispatch),
      .push_data(job.correlate),
      .full     (product_full),
      .pop      (product_job_done),
      .pop_data (product_correlate),
      .empty    (product_empty),
      .count    (product_count)
  );

  tsh_fifo #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH($bits(corr_read_job_t))
  ) u_write_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dispatch),
      .push_data({job, event_head.spec_wr_base + addr_t'({job.row, job.col, 12'b0})}),
      .full     (write_full),
      .pop      (write_job_done),
      .pop_data (write_job),
      .empty    (write_empty),
      .count    (write_count)
  );

  tsh_fifo #(
      .DEPTH(RESULT_DEPTH),
      .WIDTH($bits(corr_result_job_t))
  ) u_result_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dispatch),
      .push_data({job, event_head.peak_frac}),
      .full     (result_full),
      .pop      (result_job_done),
      .pop_data (result_job),
      .empty    (result_empty),
      .count    (result_count)
  );

  assign dec_job_valid = !dec_empty;
  assign load_job_valid = !load_empty;
  assign product_job_valid = !product_empty;
  assign write_job_valid = !write_empty;
  assign result_job_valid = !result_empty;

endmodule
