module tsh_corr
  import tsh_pkg::*;
  import tsh_corr_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input  logic                     clk,
    input  logic                     rst_n,
           tsh_window_if.correlation window,
           tsh_ctx_if.unit           ctx,
           tsh_fft_if.client         fft,
           tsh_axi_rd_if.client      dec_rd,
           tsh_axi_rd_if.client      spec_rd,
           tsh_axi_wr_if.client      spec_wr,
           tsh_peak_if.table_side    peaks,
    output events_t                  events
);

  localparam int unsigned MAX_COLUMNS = MAX_LINE_WIDTH / WINDOW_PIXELS;
  localparam int unsigned MAX_WINDOWS = (2 ** WINDOW_ROW_BITS) * MAX_COLUMNS;
  localparam int unsigned ERROR_DEPTH = 4;
  localparam int unsigned OPEN_WRITE_BITS = 4;

  corr_read_job_t                               dec_job;
  logic                                         dec_job_valid;
  logic                                         dec_job_done;
  logic                                         dec_error;
  corr_read_job_t                               load_job;
  logic                                         load_job_valid;
  logic                                         load_job_done;
  logic                                         load_error;
  logic                                         product_correlate;
  logic                                         product_job_valid;
  logic                                         product_job_start;
  logic                                         product_job_done;
  corr_read_job_t                               write_job;
  logic                                         write_job_valid;
  logic                                         write_job_done;
  corr_result_job_t                             result_job;
  logic                                         result_job_valid;
  logic                                         result_job_done;
  logic                                         claim;
  logic                                         claim_bank;
  ctx_tag_t                                     claim_tag;
  logic                                         dec_read_error;
  logic                                         spec_read_error;
  logic                                         spec_write_error;
  logic             [           POINT_BITS-1:0] spec_write_error_window;
  logic                                         spec_write_error_parity;
  logic             [                      1:0] loaded;
  logic                                         product_in_ready;
  logic                                         peaks_in_ready;
  logic                                         product_stage_re;
  logic             [      STAGE_ADDR_BITS-1:0] product_stage_raddr;
  logic                                         product_stage_we;
  logic             [      STAGE_ADDR_BITS-1:0] product_stage_waddr;
  axi_data_t                                    product_stage_wdata;
  logic                                         load_we;
  logic             [      STAGE_ADDR_BITS-1:0] load_waddr;
  axi_data_t                                    load_wdata;
  logic                                         write_re;
  logic             [      STAGE_ADDR_BITS-1:0] write_raddr;
  axi_data_t                                    stage_rdata;
  logic                                         peaks_done;
  logic                                         peaks_take;
  corr_candidate_t  [     PEAKS_PER_WINDOW-1:0] candidates;
  plane_t                                       origin;
  logic signed      [         FFT_EXP_BITS-1:0] plane_shift;
  logic                                         table_we;
  corr_entry_t                                  table_entry;
  logic                                         dec_error_head;
  logic                                         load_error_head;
  logic                                         previous_bad;
  logic             [          MAX_WINDOWS-1:0] bad                     [2];
  logic             [      OPEN_WRITE_BITS-1:0] open_writes;
  logic                                         spec_write_idle;

  // queue flags, and the job fields that the table does not need
  // verilator lint_off UNUSEDSIGNAL
  corr_job_t                                    table_job;
  logic                                         dec_error_full;
  logic                                         dec_error_empty;
  logic             [$clog2(ERROR_DEPTH+1)-1:0] dec_error_count;
  logic                                         load_error_full;
  logic                                         load_error_empty;
  logic             [$clog2(ERROR_DEPTH+1)-1:0] load_error_count;
  logic                                         out_last_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign out_last_unused = fft.out_last;

  function automatic int unsigned window_number(window_row_t window_row, window_col_t window_col);
    return int'(window_row) * MAX_COLUMNS + int'(window_col);
  endfunction

  tsh_corr_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .window           (window),
      .ctx              (ctx),
      .dec_job          (dec_job),
      .dec_job_valid    (dec_job_valid),
      .dec_job_done     (dec_job_done),
      .load_job         (load_job),
      .load_job_valid   (load_job_valid),
      .load_job_done    (load_job_done),
      .product_correlate(product_correlate),
      .product_job_valid(product_job_valid),
      .product_job_done (product_job_done),
      .write_job        (write_job),
      .write_job_valid  (write_job_valid),
      .write_job_done   (write_job_done),
      .result_job       (result_job),
      .result_job_valid (result_job_valid),
      .result_job_done  (result_job_done),
      .claim            (claim),
      .claim_bank       (claim_bank),
      .claim_tag        (claim_tag),
      .spec_write_idle  (spec_write_idle)
  );

  // SPEC writes without their response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_writes <= '0;
    end else begin
      open_writes <= open_writes + OPEN_WRITE_BITS'(spec_wr.aw_valid && spec_wr.aw_ready) -
          OPEN_WRITE_BITS'(spec_wr.b_valid);
    end
  end

  assign spec_write_idle = open_writes == '0;

  // decimated samples into the engine
  tsh_corr_dec u_dec (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_addr    (dec_job.addr),
      .job_valid   (dec_job_valid),
      .job_done    (dec_job_done),
      .job_error   (dec_error),
      .rd          (dec_rd),
      .sample_valid(fft.sample_valid),
      .sample_ready(fft.sample_ready),
      .sample      (fft.sample),
      .sample_last (fft.sample_last),
      .read_error  (dec_read_error)
  );

  // previous spectrum in, current spectrum out
  tsh_corr_spec u_spec (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_job          (load_job),
      .load_job_valid    (load_job_valid),
      .load_job_done     (load_job_done),
      .load_error        (load_error),
      .write_job         (write_job),
      .write_job_valid   (write_job_valid),
      .write_job_done    (write_job_done),
      .product_done      (product_job_done),
      .rd                (spec_rd),
      .wr                (spec_wr),
      .load_we           (load_we),
      .load_waddr        (load_waddr),
      .load_wdata        (load_wdata),
      .write_re          (write_re),
      .write_raddr       (write_raddr),
      .write_rdata       (stage_rdata),
      .read_error        (spec_read_error),
      .write_error       (spec_write_error),
      .write_error_window(spec_write_error_window),
      .write_error_parity(spec_write_error_parity)
  );

  // The staging words are used by one stage at a time: the product while it
  // runs, the load and the write-out of the neighbouring windows otherwise.
  tsh_ram_1r1w #(
      .DEPTH(STAGE_WORDS),
      .WIDTH(AXI_DATA_BITS)
  ) u_staging (
      .clk  (clk),
      .re   (product_stage_re || write_re),
      .raddr(product_stage_re ? product_stage_raddr : write_raddr),
      .rdata(stage_rdata),
      .we   (product_stage_we || load_we),
      .waddr(product_stage_we ? product_stage_waddr : load_waddr),
      .wdata(product_stage_we ? product_stage_wdata : load_wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= '0;
    end else if (load_job_done && !product_job_start) begin
      loaded <= loaded + 1'b1;
    end else if (!load_job_done && product_job_start) begin
      loaded <= loaded - 1'b1;
    end
  end

  tsh_corr_product u_product (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_correlate(product_correlate),
      .job_valid    (product_job_valid),
      .job_loaded   (loaded != '0),
      .job_start    (product_job_start),
      .job_done     (product_job_done),
      .in_valid     (fft.out_valid && fft.out_pass == FFT_FORWARD_COLUMNS),
      .in_ready     (product_in_ready),
      .in_re        (fft.out_re),
      .in_im        (fft.out_im),
      .in_index     (fft.out_index),
      .stage_re     (product_stage_re),
      .stage_raddr  (product_stage_raddr),
      .stage_rdata  (stage_rdata),
      .stage_we     (product_stage_we),
      .stage_waddr  (product_stage_waddr),
      .stage_wdata  (product_stage_wdata),
      .product_valid(fft.product_valid),
      .product_ready(fft.product_ready),
      .product_re   (fft.product_re),
      .product_im   (fft.product_im),
      .product_last (fft.product_last)
  );

  // phase plane
  assign fft.out_ready = fft.out_pass == FFT_INVERSE_ROWS ? peaks_in_ready : product_in_ready;

  tsh_corr_peaks u_peaks (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (fft.out_valid && fft.out_pass == FFT_INVERSE_ROWS),
      .in_ready   (peaks_in_ready),
      .in_value   (fft.out_re),
      .in_index   (fft.out_index),
      .in_exponent(fft.out_exponent),
      .done       (peaks_done),
      .take       (peaks_take),
      .candidates (candidates),
      .origin     (origin),
      .plane_shift(plane_shift)
  );

  // errors of each window, in window order
  tsh_fifo #(
      .DEPTH(ERROR_DEPTH),
      .WIDTH(1)
  ) u_dec_errors (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dec_job_done),
      .push_data(dec_error),
      .full     (dec_error_full),
      .pop      (result_job_done),
      .pop_data (dec_error_head),
      .empty    (dec_error_empty),
      .count    (dec_error_count)
  );

  tsh_fifo #(
      .DEPTH(ERROR_DEPTH),
      .WIDTH(1)
  ) u_load_errors (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (load_job_done),
      .push_data(load_error),
      .full     (load_error_full),
      .pop      (result_job_done),
      .pop_data (load_error_head),
      .empty    (load_error_empty),
      .count    (load_error_count)
  );

  // A spectrum read from a bad DEC window or lost on its write must not be
  // correlated by the next frame. Each frame parity keeps its own marks.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad[0] <= '0;
      bad[1] <= '0;
    end else begin
      if (dec_job_done) begin
        bad[dec_job.job.parity][window_number(dec_job.job.row, dec_job.job.col)] <= dec_error;
      end
      if (spec_write_error) begin
        bad[spec_write_error_parity][window_number(
            spec_write_error_window[POINT_BITS-1:WINDOW_COL_BITS],
            spec_write_error_window[WINDOW_COL_BITS-1:0]
        )] <= 1'b1;
      end
    end
  end

  assign previous_bad = bad[!result_job.job.parity][window_number(
      result_job.job.row, result_job.job.col
  )];

  tsh_corr_fit u_fit (
      .clk        (clk),
      .rst_n      (rst_n),
      .peaks_done (peaks_done),
      .peaks_take (peaks_take),
      .candidates (candidates),
      .origin     (origin),
      .plane_shift(plane_shift),
      .job        (result_job),
      .job_valid  (result_job_valid),
      .job_done   (result_job_done),
      .dropped    (dec_error_head || load_error_head || previous_bad),
      .table_we   (table_we),
      .table_job  (table_job),
      .table_entry(table_entry)
  );

  tsh_corr_table #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .peaks      (peaks),
      .claim      (claim),
      .claim_bank (claim_bank),
      .claim_tag  (claim_tag),
      .write      (table_we),
      .write_bank (table_job.bank),
      .write_tag  (table_job.tag),
      .write_row  (table_job.row),
      .write_col  (table_job.col),
      .write_entry(table_entry)
  );

  always_comb begin
    events = '0;
    events.aux_read_error = dec_read_error || spec_read_error;
    events.write_error = spec_write_error;
  end

endmodule
