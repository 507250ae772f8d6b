module tsh_dec_writer
  import tsh_pkg::*;
#(
    parameter int unsigned SAMPLE_DEPTH = 128,
    parameter int unsigned MAX_WRITES   = 32
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         sample_push,
    input  axi_data_t                                    sample_data,
    input  logic                                         burst_push,
    input  addr_t                                        burst_addr,
    input  logic                                         burst_row_final,
    input  ctx_tag_t                                     burst_tag,
    input  logic                 [  WINDOW_ROW_BITS-1:0] burst_row,
    input  logic                 [WINDOW_COUNT_BITS-1:0] burst_columns,
    input  logic                                         burst_last_row,
    input  logic                                         frame_end,
    input  ctx_tag_t                                     frame_end_tag,
    input  logic                                         frame_start,
    input  ctx_tag_t                                     frame_start_tag,
    input  logic                                         frame_start_en,
    output logic                                         room,
    output logic                                         start_room,
           tsh_axi_wr_if.client                          dec_wr,
           tsh_window_if.ingress                         window,
    output logic                                         write_error
);

  localparam int unsigned BURST_BEATS = DEC_ROW_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned BURST_DEPTH = SAMPLE_DEPTH / BURST_BEATS + CTX_DEPTH;
  localparam int unsigned EVENT_DEPTH = 2;
  localparam int unsigned STAGE_DEPTH = 3;
  localparam int unsigned SAMPLE_ADDR_BITS = $clog2(SAMPLE_DEPTH);
  localparam int unsigned SAMPLE_COUNT_BITS = $clog2(SAMPLE_DEPTH + 1);
  localparam int unsigned STAGE_COUNT_BITS = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned BURST_COUNT_BITS = $clog2(BURST_DEPTH + 1);
  localparam int unsigned EVENT_COUNT_BITS = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned WRITE_COUNT_BITS = $clog2(MAX_WRITES) + 1;
  localparam int unsigned PENDING_BITS = $clog2(BURST_DEPTH + 1);
  localparam logic [SAMPLE_COUNT_BITS-1:0] ROOM_LIMIT = SAMPLE_COUNT_BITS'(SAMPLE_DEPTH - 2);
  localparam logic [SAMPLE_ADDR_BITS-1:0] LAST_SAMPLE = SAMPLE_ADDR_BITS'(SAMPLE_DEPTH - 1);
  localparam axi_len_t BURST_LEN = axi_len_t'(BURST_BEATS - 1);
  localparam int unsigned HOLD_EVENTS = 3;
  localparam int unsigned OWED_DEPTH = 8;
  localparam int unsigned OWED_BITS = $clog2(OWED_DEPTH + 1);
  localparam int unsigned SLOTS = 2;

  typedef logic [WRITE_COUNT_BITS-1:0] write_count_t;

  typedef struct packed {
    addr_t addr;
    logic end_only;
    logic row_final;
    ctx_tag_t tag;
    logic [WINDOW_ROW_BITS-1:0] row;
    logic [WINDOW_COUNT_BITS-1:0] columns;
    logic last_row;
  } burst_t;

  typedef struct packed {
    write_count_t marker;
    logic end_only;
    ctx_tag_t tag;
    logic [WINDOW_ROW_BITS-1:0] row;
    logic [WINDOW_COUNT_BITS-1:0] columns;
    logic last_row;
  } row_event_t;

  logic                                 sample_empty;
  logic         [SAMPLE_COUNT_BITS-1:0] sample_count;
  axi_data_t                            sample_head;
  logic                                 sample_pop;
  logic         [ SAMPLE_ADDR_BITS-1:0] sample_write;
  logic         [ SAMPLE_ADDR_BITS-1:0] sample_read;
  logic         [SAMPLE_COUNT_BITS-1:0] stored;
  logic                                 ram_read;
  logic                                 read_pending;
  axi_data_t                            ram_data;
  logic         [ STAGE_COUNT_BITS-1:0] stage_count;
  burst_t                               burst_in;
  burst_t                               burst_head;
  logic                                 burst_empty;
  row_event_t                           event_in;
  row_event_t                           event_head;
  logic                                 event_full;
  logic                                 event_empty;
  logic                                 event_push;
  logic                                 event_pop;
  logic                                 end_delay;
  ctx_tag_t                             end_delay_tag;
  logic                                 end_push;
  ctx_tag_t                             end_push_tag;
  logic                                 end_move;
  logic                                 burst_queue_push;
  logic                                 burst_pop;

  // Room, the refill gate and the address gate keep the queues from filling,
  // so their full flags and counts are left unread.
  // verilator lint_off UNUSEDSIGNAL
  logic                                 stage_full;
  logic                                 burst_full;
  logic         [ BURST_COUNT_BITS-1:0] burst_count;
  logic         [ EVENT_COUNT_BITS-1:0] event_count;
  // verilator lint_on UNUSEDSIGNAL

  write_count_t                         issued;
  write_count_t                         answered;
  write_count_t                         outstanding;
  logic         [     PENDING_BITS-1:0] pending;
  logic                                 second_beat;
  logic                                 aw_fire;
  logic                                 w_fire;
  logic                                 w_done;

  logic                                 started;
  ctx_tag_t                             started_tag;
  logic                                 started_slot;
  logic                                 retired_slot;
  logic                                 started_end;
  logic                                 retired_end;
  logic         [        OWED_BITS-1:0] owed_ends;
  logic         [        OWED_BITS-1:0] owed_ends_next;
  logic         [        CTX_DEPTH-1:0] slot_of_tag;
  logic                                 slot_parity;
  logic                                 slot_parity_next;
  logic         [        OWED_BITS-1:0] owed             [SLOTS];
  logic         [        OWED_BITS-1:0] owed_next        [SLOTS];
  logic         [          OWED_BITS:0] owed_total_next;

  // The owed-slot queue never fills, because the hold-off bounds the owed
  // events.
  // verilator lint_off UNUSEDSIGNAL
  logic                                 owed_full;
  logic                                 owed_empty;
  logic         [        OWED_BITS-1:0] owed_count;
  // verilator lint_on UNUSEDSIGNAL

  // sample queue
  // Samples wait in the RAM and move to a three-entry stage that feeds the
  // data channel. The stage is refilled from registered counts only, which
  // keeps w_ready out of the RAM enable and still passes a beat per clock.
  assign ram_read = stored != '0 &&
      {1'b0, stage_count} + {STAGE_COUNT_BITS'(0), read_pending} < (STAGE_COUNT_BITS + 1)'(STAGE_DEPTH);

  tsh_ram_1r1w #(
      .DEPTH(SAMPLE_DEPTH),
      .WIDTH(AXI_DATA_BITS)
  ) u_sample_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(sample_read),
      .rdata(ram_data),
      .we   (sample_push),
      .waddr(sample_write),
      .wdata(sample_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_write <= '0;
      sample_read <= '0;
      stored <= '0;
      read_pending <= 1'b0;
      sample_count <= '0;
    end else begin
      if (sample_push) begin
        sample_write <= (sample_write == LAST_SAMPLE) ? '0 : sample_write + 1'b1;
      end
      if (ram_read) begin
        sample_read <= (sample_read == LAST_SAMPLE) ? '0 : sample_read + 1'b1;
      end
      if (sample_push && !ram_read) begin
        stored <= stored + 1'b1;
      end else if (ram_read && !sample_push) begin
        stored <= stored - 1'b1;
      end
      read_pending <= ram_read;
      if (sample_push && !sample_pop) begin
        sample_count <= sample_count + 1'b1;
      end else if (sample_pop && !sample_push) begin
        sample_count <= sample_count - 1'b1;
      end
    end
  end

  tsh_fifo #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(AXI_DATA_BITS)
  ) u_sample_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_pending),
      .push_data(ram_data),
      .full     (stage_full),
      .pop      (sample_pop),
      .pop_data (sample_head),
      .empty    (sample_empty),
      .count    (stage_count)
  );

  // The end of a short frame is queued behind the frame's bursts. It is
  // delayed past the decimator's three stages, so its last burst is already
  // queued, and it can never meet a burst push, which needs a word that the
  // next frame has not finished yet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_delay <= 1'b0;
      end_push <= 1'b0;
      end_delay_tag <= '0;
      end_push_tag <= '0;
    end else begin
      end_delay <= frame_end;
      end_push <= end_delay;
      end_delay_tag <= frame_end_tag;
      end_push_tag <= end_delay_tag;
    end
  end

  always_comb begin
    burst_in.addr = burst_addr;
    burst_in.end_only = 1'b0;
    burst_in.row_final = burst_row_final;
    burst_in.tag = burst_tag;
    burst_in.row = burst_row;
    burst_in.columns = burst_columns;
    burst_in.last_row = burst_last_row;
    if (end_push) begin
      burst_in = '0;
      burst_in.end_only = 1'b1;
      burst_in.tag = end_push_tag;
    end
  end

  assign burst_queue_push = burst_push || end_push;

  tsh_fifo #(
      .DEPTH(BURST_DEPTH),
      .WIDTH($bits(burst_t))
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (burst_queue_push),
      .push_data(burst_in),
      .full     (burst_full),
      .pop      (burst_pop),
      .pop_data (burst_head),
      .empty    (burst_empty),
      .count    (burst_count)
  );

  // events owed to the correlation
  assign started = (burst_push && burst_row_final) || end_push;
  assign started_end = end_push;
  assign started_tag = end_push ? end_push_tag : burst_tag;
  assign started_slot = slot_of_tag[started_tag];
  assign slot_parity_next = (frame_start && frame_start_en) ? !slot_parity : slot_parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_of_tag <= '0;
      slot_parity <= 1'b0;
    end else begin
      if (frame_start) begin
        slot_of_tag[frame_start_tag] <= slot_parity;
      end
      slot_parity <= slot_parity_next;
    end
  end

  tsh_fifo #(
      .DEPTH(OWED_DEPTH),
      .WIDTH(2)
  ) u_owed_slots (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (started),
      .push_data({started_end, started_slot}),
      .full     (owed_full),
      .pop      (window.retire),
      .pop_data ({retired_end, retired_slot}),
      .empty    (owed_empty),
      .count    (owed_count)
  );

  // A frame end has no DEC data, so it counts towards the queue bound but
  // never holds a start.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      owed_next[s] = owed[s] + OWED_BITS'(started && !started_end && started_slot == 1'(s)) -
          OWED_BITS'(window.retire && !retired_end && retired_slot == 1'(s));
    end
    owed_ends_next = owed_ends + OWED_BITS'(started && started_end) -
        OWED_BITS'(window.retire && retired_end);
    owed_total_next = {1'b0, owed_next[0]} + {1'b0, owed_next[1]} + {1'b0, owed_ends_next};
  end

  // The sample margin covers the one beat that can still be on its way from
  // the decimator after the framer has seen room go low. Both flags are loaded
  // from the next counts, so they never lag the counts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room <= 1'b0;
      start_room <= 1'b1;
      owed[0] <= '0;
      owed[1] <= '0;
      owed_ends <= '0;
    end else begin
      room <= (sample_count <= ROOM_LIMIT) && (owed_total_next < (OWED_BITS + 1)'(HOLD_EVENTS));
      start_room <= owed_next[slot_parity_next] == '0;
      owed[0] <= owed_next[0];
      owed[1] <= owed_next[1];
      owed_ends <= owed_ends_next;
    end
  end

  // address channel
  assign outstanding = issued - answered;
  assign dec_wr.aw_valid = !burst_empty && !burst_head.end_only &&
      outstanding < write_count_t'(MAX_WRITES) && !(burst_head.row_final && event_full);
  assign dec_wr.aw_addr = burst_head.addr;
  assign dec_wr.aw_len = BURST_LEN;
  assign aw_fire = dec_wr.aw_valid && dec_wr.aw_ready;
  assign end_move = !burst_empty && burst_head.end_only && !event_full;
  assign burst_pop = aw_fire || end_move;

  // data channel
  assign dec_wr.w_valid = pending != '0 && !sample_empty;
  assign dec_wr.w_data = sample_head;
  assign dec_wr.w_strb = '1;
  assign dec_wr.w_last = second_beat;
  assign w_fire = dec_wr.w_valid && dec_wr.w_ready;
  assign w_done = w_fire && second_beat;
  assign sample_pop = w_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
      answered <= '0;
      pending <= '0;
      second_beat <= 1'b0;
      write_error <= 1'b0;
    end else begin
      if (aw_fire) begin
        issued <= issued + 1'b1;
      end
      if (dec_wr.b_valid) begin
        answered <= answered + 1'b1;
      end
      if (aw_fire && !w_done) begin
        pending <= pending + 1'b1;
      end else if (w_done && !aw_fire) begin
        pending <= pending - 1'b1;
      end
      if (w_fire) begin
        second_beat <= !second_beat;
      end
      write_error <= dec_wr.b_valid && dec_wr.b_resp != AXI_RESP_OKAY;
    end
  end

  // window rows and frame ends
  assign event_in.marker = end_move ? issued : issued + 1'b1;
  assign event_in.end_only = end_move;
  assign event_in.tag = burst_head.tag;
  assign event_in.row = burst_head.row;
  assign event_in.columns = burst_head.columns;
  assign event_in.last_row = burst_head.last_row;
  assign event_push = (aw_fire && burst_head.row_final) || end_move;
  assign event_pop = !event_empty && (event_head.end_only ? answered == event_head.marker :
      dec_wr.b_valid && answered + 1'b1 == event_head.marker);

  tsh_fifo #(
      .DEPTH(EVENT_DEPTH),
      .WIDTH($bits(row_event_t))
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window.row_ready <= 1'b0;
      window.frame_end <= 1'b0;
      window.tag <= '0;
      window.row <= '0;
      window.columns <= '0;
      window.last_row <= 1'b0;
    end else begin
      window.row_ready <= event_pop && !event_head.end_only;
      window.frame_end <= event_pop && event_head.end_only;
      if (event_pop) begin
        window.tag <= event_head.tag;
        window.row <= event_head.row;
        window.columns <= event_head.columns;
        window.last_row <= event_head.last_row;
      end
    end
  end

endmodule
