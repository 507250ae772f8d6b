module tsh_ingress_framer
  import tsh_pkg::*;
#(
    parameter  int unsigned MAX_LINE_WIDTH  = 1920,
    localparam int unsigned BEAT_INDEX_BITS = $clog2(MAX_LINE_WIDTH / BEAT_PIXELS)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        head_valid,
    output logic                                        head_ready,
    input  logic                [        BEAT_BITS-1:0] head_data,
    input  logic                                        head_user,
    input  logic                                        head_last,
           tsh_ctx_if.ingress                           ctx,
           tsh_lb_wr_if.ingress                         lb,
    input  logic                                        dec_ready,
    input  logic                                        start_room,
    output logic                                        beat_valid,
    output logic                                        beat_first,
    output logic                [        BEAT_BITS-1:0] beat_data,
    output logic                [  BEAT_INDEX_BITS-1:0] beat_index,
    output dim_t                                        beat_y,
    output logic                                        frame_en,
    output ctx_tag_t                                    frame_tag,
    output logic                [WINDOW_COUNT_BITS-1:0] frame_columns,
    output logic                [WINDOW_COUNT_BITS-1:0] frame_rows,
    output addr_t                                       frame_dec_base,
    output logic                                        frame_end,
    output ctx_tag_t                                    frame_end_tag,
    output events_t                                     events,
    output logic                                        input_active
);

  localparam int unsigned WORD_BEATS = LB_WORD_PIXELS / BEAT_PIXELS;
  localparam int unsigned SLOT_BITS = $clog2(WORD_BEATS);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_PIXELS);
  localparam int unsigned WINDOW_SHIFT = $clog2(WINDOW_PIXELS);
  localparam logic [SLOT_BITS-1:0] LAST_SLOT = SLOT_BITS'(WORD_BEATS - 1);

  typedef logic [BEAT_INDEX_BITS-1:0] beat_index_t;

  typedef enum logic [2:0] {
    FRAMER_IDLE,
    FRAMER_LINE,
    FRAMER_PAD,
    FRAMER_TAIL,
    FRAMER_DROP
  } framer_state_e;

  framer_state_e                 state;
  framer_state_e                 state_next;
  beat_index_t                   beat;
  beat_index_t                   beat_next;
  beat_index_t                   last_beat;
  dim_t                          y;
  dim_t                          y_next;
  dim_t                          last_y;
  logic                          frame_complete;
  logic                          complete_next;
  logic                          frame_error;
  logic                          long_reported;
  logic                          eof_pending;

  logic                          can_emit;
  logic                          head_sof;
  logic                          head_pixel;
  logic                          at_boundary;
  logic                          at_last;
  logic                          start_allowed;
  logic                          start_ready;
  logic                          take_ready;
  logic                          drop_ready;
  logic                          start;
  logic                          end_early;
  logic                          take;
  logic                          pad;
  logic                          drop;
  logic                          emit;
  logic                          line_done;
  logic                          short_line;
  logic                          long_line;
  logic                          short_frame;
  logic                          long_frame;

  logic          [BEAT_BITS-1:0] word_slot      [WORD_BEATS];
  logic          [BEAT_BITS-1:0] pad_data;
  logic          [SLOT_BITS-1:0] pad_slot;
  logic                          word_valid;
  lb_col_t                       word_col;
  logic                          word_last;
  line_meta_t                    word_meta;
  line_meta_t                    beat_meta;

  // beat selection
  assign can_emit = (!word_valid || lb.ready) && dec_ready;
  assign head_sof = head_valid && head_user;
  assign head_pixel = head_valid && !head_user;
  assign at_boundary = beat == '0;
  assign at_last = beat == last_beat;

  assign start_allowed = state == FRAMER_IDLE || state == FRAMER_DROP || state == FRAMER_TAIL ||
      (state == FRAMER_LINE && at_boundary);
  assign start_ready = start_allowed && !ctx.full && can_emit && start_room;
  assign take_ready = state == FRAMER_LINE && can_emit;
  assign drop_ready = state == FRAMER_IDLE || state == FRAMER_TAIL || state == FRAMER_DROP;
  assign start = head_sof && start_ready;
  assign end_early = head_sof &&
      ((state == FRAMER_LINE && at_boundary) || (state == FRAMER_TAIL && !frame_complete));
  assign take = head_pixel && take_ready;
  assign pad = state == FRAMER_PAD && can_emit;
  assign drop = head_pixel && drop_ready;
  assign emit = start || take || pad;

  // Ready does not wait for valid, so it shows whether the beat on the port
  // would be taken. It still depends on tuser, because a start can wait.
  assign head_ready = head_user ? start_ready : take_ready || drop_ready;

  // The beat counter is zero at every line boundary and outside a frame, so
  // only the line number needs a bypass for the start beat.
  assign pad_slot = beat[SLOT_BITS-1:0] - 1'b1;
  assign pad_data = word_slot[pad_slot];
  assign beat_valid = emit;
  assign beat_first = start;
  assign beat_data = (state == FRAMER_PAD) ? pad_data : head_data;
  assign beat_index = beat;
  assign beat_y = start ? '0 : y;

  assign beat_meta.tag = start ? ctx.start_tag : frame_tag;
  assign beat_meta.y = beat_y;
  assign beat_meta.eof = !start && y == last_y;

  // frame start
  // A start taken in LINE, or in TAIL before the last line is complete, ends
  // the frame early, so it counts as a short frame here.
  assign ctx.start = start;
  assign ctx.input_error = frame_error || state == FRAMER_LINE ||
      (state == FRAMER_TAIL && !frame_complete);

  // length checks
  always_comb begin
    state_next = state;
    beat_next = beat;
    y_next = y;
    complete_next = frame_complete;
    line_done = 1'b0;
    short_line = 1'b0;
    long_line = 1'b0;
    short_frame = 1'b0;
    long_frame = 1'b0;

    unique case (state)
      FRAMER_LINE: begin
        if (take) begin
          if (at_last) begin
            line_done = 1'b1;
            long_line = !head_last;
          end else begin
            beat_next = beat + 1'b1;
            if (head_last) begin
              short_line = 1'b1;
              state_next = FRAMER_PAD;
            end
          end
        end else if (head_sof && !at_boundary) begin
          short_line = 1'b1;
          state_next = FRAMER_PAD;
        end
      end
      FRAMER_PAD: begin
        if (pad) begin
          if (at_last) begin
            line_done = 1'b1;
          end else begin
            beat_next = beat + 1'b1;
          end
        end
      end
      FRAMER_TAIL: begin
        if (drop && head_last) begin
          state_next = frame_complete ? FRAMER_DROP : FRAMER_LINE;
        end
      end
      FRAMER_DROP: begin
        long_frame = drop && !long_reported;
      end
      default: begin
      end
    endcase

    if (line_done) begin
      beat_next = '0;
      if (y == last_y) begin
        complete_next = 1'b1;
        state_next = long_line ? FRAMER_TAIL : FRAMER_DROP;
      end else begin
        y_next = y + 1'b1;
        state_next = long_line ? FRAMER_TAIL : FRAMER_LINE;
      end
    end

    if (end_early) begin
      short_frame = 1'b1;
      state_next  = FRAMER_IDLE;
    end

    if (start) begin
      short_line = head_last;
      beat_next = beat_index_t'(1);
      y_next = '0;
      complete_next = 1'b0;
      state_next = head_last ? FRAMER_PAD : FRAMER_LINE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FRAMER_IDLE;
      beat <= '0;
      y <= '0;
      frame_complete <= 1'b0;
      frame_error <= 1'b0;
      long_reported <= 1'b0;
      eof_pending <= 1'b0;
      frame_end <= 1'b0;
      frame_end_tag <= '0;
      events <= '0;
    end else begin
      state <= state_next;
      beat <= beat_next;
      y <= y_next;
      frame_complete <= complete_next;

      if (start) begin
        frame_error <= head_last;
      end else if (short_line || long_line || short_frame || long_frame) begin
        frame_error <= 1'b1;
      end

      if (start) begin
        long_reported <= 1'b0;
      end else if (long_frame) begin
        long_reported <= 1'b1;
      end

      frame_end <= end_early && frame_en;
      if (end_early) begin
        frame_end_tag <= frame_tag;
      end

      if (end_early) begin
        eof_pending <= 1'b1;
      end else if (lb.mark_eof) begin
        eof_pending <= 1'b0;
      end

      events <= '0;
      events.short_line <= short_line;
      events.long_line <= long_line;
      events.short_frame <= short_frame;
      events.long_frame <= long_frame;
    end
  end

  // frame context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_en <= 1'b0;
      frame_tag <= '0;
      frame_columns <= '0;
      frame_rows <= '0;
      frame_dec_base <= '0;
      last_beat <= '0;
      last_y <= '0;
    end else if (start) begin
      frame_en <= ctx.next.en;
      frame_tag <= ctx.start_tag;
      frame_columns <= ctx.next.width[DIM_BITS-1:WINDOW_SHIFT];
      frame_rows <= ctx.next.height[DIM_BITS-1:WINDOW_SHIFT];
      frame_dec_base <= ctx.next.dec_wr_base;
      last_beat <= beat_index_t'((ctx.next.width >> BEAT_SHIFT) - 1'b1);
      last_y <= ctx.next.height - 1'b1;
    end
  end

  // word assembly
  always_ff @(posedge clk) begin
    if (emit) begin
      word_slot[beat[SLOT_BITS-1:0]] <= beat_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
      word_col   <= '0;
      word_last  <= 1'b0;
      word_meta  <= '0;
    end else begin
      word_valid <= (emit && beat[SLOT_BITS-1:0] == LAST_SLOT) || (word_valid && !lb.ready);
      if (emit) begin
        word_col  <= lb_col_t'(beat >> SLOT_BITS);
        word_last <= !start && at_last;
        word_meta <= beat_meta;
      end
    end
  end

  // line buffer write
  assign lb.valid = word_valid;
  assign lb.col = word_col;
  assign lb.last = word_last;
  assign lb.meta = word_meta;
  assign lb.mark_eof = eof_pending && !(word_valid && word_last);

  always_comb begin
    for (int unsigned slot = 0; slot < WORD_BEATS; slot++) begin
      lb.data[slot*BEAT_BITS+:BEAT_BITS] = word_slot[slot];
    end
  end

  assign input_active = state == FRAMER_LINE || state == FRAMER_PAD ||
      (state == FRAMER_TAIL && !frame_complete);

endmodule
