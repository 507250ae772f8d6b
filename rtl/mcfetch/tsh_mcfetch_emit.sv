module tsh_mcfetch_emit
  import tsh_pkg::*;
  import tsh_mcfetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        store_we,
    input store_addr_t store_waddr,
    input pred_row_t   store_wdata,

    input  logic                    emit_push,
    input  emit_t                   emit_entry,
    output logic  [STORE_SLOTS-1:0] slot_release,

    tsh_pred_if.source pred
);

  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned COUNT_BITS = $clog2(OUT_DEPTH + 1);
  localparam logic [STORE_ROW_BITS-1:0] LAST_OWN_ROW = STORE_ROW_BITS'(PRED_ROWS - 1);
  localparam logic [STORE_ROW_BITS-1:0] LAST_ZERO_ROW = STORE_ROW_BITS'(STORE_ROWS - 1);

  typedef struct packed {
    block_seq_t seq;
    logic [3:0] row;
    logic       zero;
    logic       last;
    pred_row_t  data;
  } pred_beat_t;

  // blocks ready to leave
  emit_t head;
  logic queue_empty;
  logic queue_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_full;
  logic [$clog2(STORE_SLOTS + 1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tsh_fifo #(
      .DEPTH(STORE_SLOTS),
      .WIDTH($bits(emit_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (emit_push),
      .push_data(emit_entry),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  // store reads, row per clock
  logic [STORE_ROW_BITS-1:0] store_row;
  logic read_issue;
  logic read_last;
  logic [COUNT_BITS-1:0] out_count;
  logic out_empty;
  logic out_pop;
  logic in_flight;
  store_addr_t read_addr;
  pred_row_t read_data;

  assign read_last = store_row == (head.fallback ? LAST_ZERO_ROW : LAST_OWN_ROW);
  assign read_issue = !queue_empty && (32'(out_count) + 32'(in_flight) < OUT_DEPTH);
  assign queue_pop = read_issue && read_last;
  assign read_addr = ((head.slot != '0) ? store_addr_t'(STORE_ROWS) : '0)
      + store_addr_t'(store_row);

  always_comb begin
    for (int index = 0; index < STORE_SLOTS; index++) begin
      slot_release[index] = queue_pop && head.slot == store_slot_t'(index);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_row <= '0;
      in_flight <= 1'b0;
    end else begin
      in_flight <= read_issue;
      if (read_issue) begin
        store_row <= read_last ? '0 : store_row + 1'b1;
      end
    end
  end

  tsh_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(PRED_ROW_BITS)
  ) u_store (
      .clk  (clk),
      .re   (read_issue),
      .raddr(read_addr),
      .rdata(read_data),
      .we   (store_we),
      .waddr(store_waddr),
      .wdata(store_wdata)
  );

  // row tags one clock behind
  pred_beat_t beat_in;
  pred_beat_t beat_out;
  // full flag unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_full;
  /* verilator lint_on UNUSEDSIGNAL */
  block_seq_t flight_seq;
  logic [3:0] flight_row;
  logic flight_zero;
  logic flight_last;

  always_ff @(posedge clk) begin
    if (read_issue) begin
      flight_seq <= head.seq;
      flight_zero <= store_row > LAST_OWN_ROW;
      flight_row  <= (store_row > LAST_OWN_ROW) ? 4'(store_row - STORE_ROW_BITS'(PRED_ROWS))
          : 4'(store_row);
      flight_last <= read_last;
    end
  end

  assign beat_in = '{
          seq: flight_seq,
          row: flight_row,
          zero: flight_zero,
          last: flight_last,
          data: read_data
      };

  tsh_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(pred_beat_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (in_flight),
      .push_data(beat_in),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (beat_out),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign out_pop = !out_empty && pred.ready;
  assign pred.valid = !out_empty;
  assign pred.seq = beat_out.seq;
  assign pred.row = beat_out.row;
  assign pred.zero = beat_out.zero;
  assign pred.last = beat_out.last;
  assign pred.data = beat_out.data;

endmodule
