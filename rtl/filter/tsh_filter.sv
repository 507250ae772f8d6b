module tsh_filter
  import tsh_pkg::*;
  import tsh_filter_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input logic                       clk,
    input logic                       rst_n,
          tsh_ctx_if.unit             ctx,
          tsh_job_if.sink             jobs,
          tsh_pred_if.sink            pred,
          tsh_lb_status_if.processing lb_status,
          tsh_lb_port_if.client       lb,
          tsh_lut_if.reader           lut,
          tsh_record_if.source        records
);

  localparam int unsigned ERROR_WORDS = MAX_LINE_WIDTH / ERROR_WORD_ENTRIES;
  localparam int unsigned ERROR_ADDR_BITS = $clog2(ERROR_WORDS);

  // rho tables
  logic [CTX_DEPTH-1:0] table_ready;
  logic release_valid;
  ctx_tag_t release_tag;
  logic lookup_table;
  logic [RHO_INDEX_BITS-1:0] lookup_index[LANES];
  rho_t lookup_rho[LANES];
  coring_t lookup_coring[LANES];

  tsh_filter_recip u_recip (
      .clk          (clk),
      .rst_n        (rst_n),
      .live         (ctx.live),
      .lut          (lut),
      .release_valid(release_valid),
      .release_tag  (release_tag),
      .ready        (table_ready),
      .lookup_table (lookup_table),
      .lookup_index (lookup_index),
      .lookup_rho   (lookup_rho),
      .lookup_coring(lookup_coring)
  );

  // block rows start here
  logic   gate_valid;
  logic   gate_pop;
  block_t gate_block;

  tsh_filter_gate u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx        (ctx.ctx),
      .table_ready(table_ready),
      .jobs       (jobs),
      .written    (lb_status.written),
      .meta       (lb_status.meta),
      .block_valid(gate_valid),
      .block_pop  (gate_pop),
      .block      (gate_block),
      .records    (records)
  );

  // current luma, error row above
  logic fetch_valid;
  block_t fetch_block;
  logic fetch_pop;
  logic read_valid;
  lb_slot_t read_slot;
  lb_col_t read_col;
  port_tag_t read_tag;
  logic read_take;
  logic word_valid;
  port_tag_t word_tag;
  logic [ROW_INDEX_BITS-1:0] store_row;
  logic [ROW_INDEX_BITS-1:0] store_row_next;
  luma_row_t store_main;
  sample_t store_next;
  logic [ROW_INDEX_BITS-1:0] main_rows;
  logic [ROW_INDEX_BITS-1:0] next_rows;
  logic store_pop;
  logic above_valid;
  error_row_t above;
  logic above_pop;
  logic error_we;
  logic [ERROR_ADDR_BITS-1:0] error_waddr;
  logic [ERROR_WORD_BITS-1:0] error_wdata;

  tsh_filter_fetch #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .block_valid   (gate_valid),
      .block         (gate_block),
      .block_pop     (gate_pop),
      .next_valid    (fetch_valid),
      .next_block    (fetch_block),
      .next_pop      (fetch_pop),
      .read_valid    (read_valid),
      .read_slot     (read_slot),
      .read_col      (read_col),
      .read_tag      (read_tag),
      .read_take     (read_take),
      .word_valid    (word_valid),
      .word_tag      (word_tag),
      .word_data     (lb.rsp_data),
      .store_row     (store_row),
      .store_row_next(store_row_next),
      .store_main    (store_main),
      .store_next    (store_next),
      .main_rows     (main_rows),
      .next_rows     (next_rows),
      .store_pop     (store_pop),
      .above_valid   (above_valid),
      .above         (above),
      .above_pop     (above_pop),
      .error_we      (error_we),
      .error_waddr   (error_waddr),
      .error_wdata   (error_wdata)
  );

  // unused tags and column 16 chroma
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BLOCK_SEQ_BITS+ROW_INDEX_BITS+2+SAMPLE_BITS-1:0] pred_unread;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pred_unread = {
    pred.seq, pred.row, pred.zero, pred.last, pred.data[PRED_ROW_BITS-1-:SAMPLE_BITS]
  };

  // errors and smoothing by rows
  logic out_push;
  block_t out_block;
  logic out_full;
  logic ring_valid;
  ring_entry_t ring_head;
  logic ring_pop;
  logic zero_valid;
  pred_entry_t zero_head;
  logic zero_pop;

  tsh_filter_rows #(
      .ERROR_ADDR_BITS(ERROR_ADDR_BITS)
  ) u_rows (
      .clk           (clk),
      .rst_n         (rst_n),
      .block_valid   (fetch_valid),
      .block         (fetch_block),
      .block_pop     (fetch_pop),
      .pred          (pred),
      .store_row     (store_row),
      .store_row_next(store_row_next),
      .store_main    (store_main),
      .store_next    (store_next),
      .main_rows     (main_rows),
      .next_rows     (next_rows),
      .store_pop     (store_pop),
      .above_valid   (above_valid),
      .above         (above),
      .above_pop     (above_pop),
      .error_we      (error_we),
      .error_waddr   (error_waddr),
      .error_wdata   (error_wdata),
      .out_push      (out_push),
      .out_block     (out_block),
      .out_full      (out_full),
      .ring_valid    (ring_valid),
      .ring_head     (ring_head),
      .ring_pop      (ring_pop),
      .zero_valid    (zero_valid),
      .zero_head     (zero_head),
      .zero_pop      (zero_pop)
  );

  // gains, outputs and write-back
  logic cur_valid;
  lb_slot_t cur_slot;
  lb_col_t cur_col;
  logic cur_take;
  logic cur_word_valid;
  logic write_valid;
  lb_slot_t write_slot;
  lb_col_t write_col;
  lb_word_t write_data;
  logic write_take;
  logic write_done;

  tsh_filter_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx           (ctx.ctx),
      .block_push    (out_push),
      .block_in      (out_block),
      .block_full    (out_full),
      .ring_valid    (ring_valid),
      .ring_head     (ring_head),
      .ring_pop      (ring_pop),
      .zero_valid    (zero_valid),
      .zero_head     (zero_head),
      .zero_pop      (zero_pop),
      .lookup_table  (lookup_table),
      .lookup_index  (lookup_index),
      .lookup_rho    (lookup_rho),
      .lookup_coring (lookup_coring),
      .cur_valid     (cur_valid),
      .cur_slot      (cur_slot),
      .cur_col       (cur_col),
      .cur_take      (cur_take),
      .cur_word_valid(cur_word_valid),
      .cur_word      (lb.rsp_data),
      .write_valid   (write_valid),
      .write_slot    (write_slot),
      .write_col     (write_col),
      .write_data    (write_data),
      .write_take    (write_take),
      .write_done    (write_done),
      .processed     (lb_status.processed),
      .processed_cols(lb_status.processed_cols),
      .release_valid (release_valid),
      .release_tag   (release_tag)
  );

  // port order: writes, current, luma
  typedef enum logic {
    DEST_FETCH = 1'b0,
    DEST_OUT   = 1'b1
  } dest_e;

  typedef struct packed {
    logic      valid;
    dest_e     dest;
    port_tag_t tag;
  } flight_t;

  logic load;
  logic granted;
  dest_e request_dest;
  port_tag_t request_tag;
  flight_t flight[LB_READ_LATENCY];

  assign load = !lb.req_valid || lb.req_ready;
  assign write_take = load && write_valid;
  assign cur_take = load && !write_valid && cur_valid;
  assign read_take = load && !write_valid && !cur_valid && read_valid;
  assign granted = lb.req_valid && lb.req_ready;
  assign write_done = granted && lb.req_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lb.req_valid <= 1'b0;
      lb.req_write <= 1'b0;
    end else if (load) begin
      lb.req_valid <= write_valid || cur_valid || read_valid;
      lb.req_write <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      if (write_valid) begin
        lb.req_slot  <= write_slot;
        lb.req_col   <= write_col;
        lb.req_wdata <= write_data;
      end else if (cur_valid) begin
        lb.req_slot  <= cur_slot;
        lb.req_col   <= cur_col;
        request_dest <= DEST_OUT;
      end else begin
        lb.req_slot  <= read_slot;
        lb.req_col   <= read_col;
        request_dest <= DEST_FETCH;
        request_tag  <= read_tag;
      end
    end
  end

  // read tag delay line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LB_READ_LATENCY; stage++) begin
        flight[stage].valid <= 1'b0;
      end
    end else begin
      flight[0].valid <= granted && !lb.req_write;
      for (int stage = 1; stage < LB_READ_LATENCY; stage++) begin
        flight[stage].valid <= flight[stage-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    flight[0].dest <= request_dest;
    flight[0].tag  <= request_tag;
    for (int stage = 1; stage < LB_READ_LATENCY; stage++) begin
      flight[stage].dest <= flight[stage-1].dest;
      flight[stage].tag  <= flight[stage-1].tag;
    end
  end

  assign cur_word_valid = lb.rsp_valid && flight[LB_READ_LATENCY-1].dest == DEST_OUT;
  assign word_valid = lb.rsp_valid && flight[LB_READ_LATENCY-1].dest == DEST_FETCH;
  assign word_tag = flight[LB_READ_LATENCY-1].tag;

endmodule
