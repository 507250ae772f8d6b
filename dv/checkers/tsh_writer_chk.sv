module tsh_writer_chk
  import tsh_pkg::*;
  import tsh_writer_pkg::*;
#(
    parameter  int unsigned MAX_LINE_WIDTH  = 1920,
    localparam int unsigned COL_BITS        = $clog2(MAX_LINE_WIDTH / BLOCK_WIDTH),
    localparam int unsigned RECORD_LANES    = AXI_DATA_BITS / $bits(vec_record_t),
    localparam int unsigned LANE_BITS       = $clog2(RECORD_LANES),
    localparam int unsigned BEAT_INDEX_BITS = COL_BITS > LANE_BITS ? COL_BITS - LANE_BITS : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                 m_axis_tvalid,
    input logic                 m_axis_tready,
    input logic [BEAT_BITS-1:0] m_axis_tdata,
    input logic                 m_axis_tuser,
    input logic                 m_axis_tlast,

    tsh_ctx_if.writer       ctx,
    tsh_lb_status_if.writer lb_status,
    tsh_lb_port_if.client   raster,
    tsh_lb_port_if.client   tile,
    tsh_record_if.sink      records,
    tsh_axi_wr_if.client    tile_wr,
    tsh_axi_wr_if.client    vec_wr,

    input events_t events,
    input logic    output_active,

    // raster internals
    input line_seq_t raster_fetch_seq,
    input logic      raster_next_valid,
    input logic      raster_words_full,
    input logic      raster_words_empty,
    input logic      raster_word_pop,

    // scanner internals
    input line_seq_t  scan_seq,
    input logic       scan_push,
    input logic       scan_ring_full,
    input logic       scan_take_line,
    input logic       scan_frame_active,
    input block_row_t scan_row_index,
    input row_lines_t scan_row_lines,
    input logic       scan_row_open,
    input logic       scan_late_close,
    input logic       scan_drop_row,

    // frame scanner internals
    input line_seq_t frames_seq,
    input logic      frames_take,
    input logic      frames_first_line,
    input logic      frames_active,

    // retire internals
    input logic [CTX_TAG_BITS:0] retire_open_ptr,
    input logic [CTX_TAG_BITS:0] retire_oldest_ptr,
    input logic                  retire_frame_open,

    // tile writer internals
    input logic      tile_row_start,
    input ctx_tag_t  tile_row_start_tag,
    input line_seq_t tile_start_seq,
    input lb_slot_t  tile_start_slot,
    input logic      tile_aw_create,
    input logic      tile_rows_full,
    input line_seq_t tile_free,

    // vector writer internals
    input logic                            vec_row_start,
    input ctx_tag_t                        vec_row_start_tag,
    input logic                            vec_aw_create,
    input logic                            vec_beat_push,
    input logic                            vec_beats_full,
    input axi_strb_t                       vec_push_strb,
    input logic      [       COL_BITS-1:0] vec_last_col,
    input logic      [BEAT_INDEX_BITS-1:0] vec_beat_index
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic seq_below(input line_seq_t seq, input line_seq_t limit);
    line_seq_t gap;
    gap = limit - seq;
    return gap != '0 && !gap[LINE_SEQ_BITS-1];
  endfunction

  function automatic lb_slot_t slot_step(input lb_slot_t slot, input line_seq_t lines);
    return lb_slot_t'((32'(slot) + 32'(lines)) % LB_LINES);
  endfunction

  // the line counts wrap at 2^16, which is not a multiple of 20, so each
  // slot is followed from the steps of its count rather than taken from it
  line_seq_t out_lines;
  line_seq_t out_lines_q;
  lb_slot_t  out_slot_q;
  lb_slot_t  out_slot;
  line_seq_t fetch_seq_q;
  lb_slot_t  fetch_slot_q;
  lb_slot_t  fetch_slot;
  line_seq_t scan_seq_q;
  lb_slot_t  scan_slot_q;
  lb_slot_t  scan_slot;
  line_seq_t tile_seq_q;
  lb_slot_t  tile_slot_q;
  lb_slot_t  tile_slot;

  assign out_slot   = slot_step(out_slot_q, out_lines - out_lines_q);
  assign fetch_slot = slot_step(fetch_slot_q, raster_fetch_seq - fetch_seq_q);
  assign scan_slot  = slot_step(scan_slot_q, scan_seq - scan_seq_q);
  assign tile_slot  = slot_step(tile_slot_q, tile_start_seq - tile_seq_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_lines_q  <= '0;
      out_slot_q   <= '0;
      fetch_seq_q  <= '0;
      fetch_slot_q <= '0;
      scan_seq_q   <= '0;
      scan_slot_q  <= '0;
      tile_seq_q   <= '0;
      tile_slot_q  <= '0;
    end else begin
      out_lines_q  <= out_lines;
      out_slot_q   <= out_slot;
      fetch_seq_q  <= raster_fetch_seq;
      fetch_slot_q <= fetch_slot;
      scan_seq_q   <= scan_seq;
      scan_slot_q  <= scan_slot;
      tile_seq_q   <= tile_start_seq;
      tile_slot_q  <= tile_slot;
    end
  end

  // reset state
  property p_quiet_after_reset(signal);
    !rst_n |=> !signal;
  endproperty

  a_axis_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(m_axis_tvalid));
  a_tile_aw_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(tile_wr.aw_valid));
  a_tile_w_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(tile_wr.w_valid));
  a_vec_aw_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(vec_wr.aw_valid));
  a_retire_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(ctx.retire));

  // output stream
  logic axis_take;
  assign axis_take = m_axis_tvalid && m_axis_tready;

  a_axis_hold :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  int unsigned out_beat;
  ctx_tag_t out_tag;
  dim_t out_y;
  int unsigned out_line_beats;

  assign out_tag = lb_status.meta[out_slot].tag;
  assign out_y = lb_status.meta[out_slot].y;
  assign out_line_beats = 32'(ctx.ctx[out_tag].width) / BEAT_PIXELS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_lines <= '0;
      out_beat  <= 0;
    end else if (axis_take) begin
      out_beat <= m_axis_tlast ? 0 : out_beat + 1;
      if (m_axis_tlast) begin
        out_lines <= out_lines + 1'b1;
      end
    end
  end

  a_axis_line_length :
  assert property (axis_take |-> m_axis_tlast == (out_beat == out_line_beats - 1));
  a_axis_tuser :
  assert property (axis_take |-> m_axis_tuser == (out_beat == 0 && out_y == '0));
  a_axis_line_written :
  assert property (axis_take |-> seq_below(out_lines, lb_status.processed));

  // every output beat is the next beat of the next word read, and the words
  // are read line after line from column 0
  typedef struct packed {
    lb_slot_t slot;
    lb_col_t  col;
    lb_word_t data;
  } raster_word_t;

  localparam int unsigned WORD_BEATS = LB_WORD_PIXELS / BEAT_PIXELS;

  raster_word_t raster_words      [              $];
  raster_word_t raster_head;
  lb_slot_t     raster_slot_pipe  [LB_READ_LATENCY];
  lb_col_t      raster_col_pipe   [LB_READ_LATENCY];
  logic         raster_word_known;
  int unsigned  out_word_beat;

  assign raster_word_known = raster_words.size() != 0;
  assign raster_head = raster_word_known ? raster_words[0] : '0;
  assign out_word_beat = out_beat % WORD_BEATS;

  always_ff @(posedge clk) begin
    raster_slot_pipe[0] <= raster.req_slot;
    raster_col_pipe[0]  <= raster.req_col;
    for (int stage = 1; stage < LB_READ_LATENCY; stage++) begin
      raster_slot_pipe[stage] <= raster_slot_pipe[stage-1];
      raster_col_pipe[stage]  <= raster_col_pipe[stage-1];
    end
    if (!rst_n) begin
      raster_words.delete();
    end else begin
      if (axis_take && out_word_beat == WORD_BEATS - 1 && raster_word_known) begin
        void'(raster_words.pop_front());
      end
      if (raster.rsp_valid) begin
        raster_words.push_back('{slot: raster_slot_pipe[LB_READ_LATENCY-1],
                               col: raster_col_pipe[LB_READ_LATENCY-1], data: raster.rsp_data});
      end
    end
  end

  a_axis_raster_order :
  assert property (axis_take |-> raster_word_known && raster_head.slot == out_slot
      && 32'(raster_head.col) == out_beat / WORD_BEATS
      && m_axis_tdata == raster_head.data[out_word_beat*BEAT_BITS+:BEAT_BITS])
  else
    $error(
        "output beat %0d of line %0d is not beat %0d of word %0d read from slot %0d",
        out_beat,
        out_lines,
        out_word_beat,
        raster_head.col,
        raster_head.slot
    );

  // raster reads
  line_seq_t raster_seq;
  logic raster_take;
  logic [LB_READ_LATENCY-1:0] raster_pending;

  assign raster_seq  = raster_fetch_seq - 1'b1 - line_seq_t'(raster_next_valid);
  assign raster_take = raster.req_valid && raster.req_ready;

  a_raster_processed :
  assert property (raster.req_valid |-> seq_below(raster_seq, lb_status.processed));
  a_raster_slot :
  assert property (raster.req_valid |-> raster.req_slot == slot_step(
      fetch_slot, line_seq_t'(LB_LINES - 1) - line_seq_t'(raster_next_valid)
  ));
  a_raster_column :
  assert property (raster.req_valid |->
      32'(raster.req_col) < 32'(ctx.ctx[lb_status.meta[raster.req_slot].tag].width) /
      LB_WORD_PIXELS);
  a_raster_read_only :
  assert property (raster.req_valid |-> !raster.req_write);
  a_raster_not_released :
  assert property (raster.req_valid |-> !seq_below(raster_seq, lb_status.released));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raster_pending <= '0;
    end else begin
      raster_pending <= {raster_pending[LB_READ_LATENCY-2:0], raster_take};
    end
  end

  a_raster_response :
  assert property (raster.rsp_valid == raster_pending[LB_READ_LATENCY-1]);
  a_raster_fifo_push :
  assert property (raster.rsp_valid |-> !raster_words_full);
  a_raster_fifo_pop :
  assert property (raster_word_pop |-> !raster_words_empty);

  // block row scan
  a_scan_ring :
  assert property (scan_push |-> !scan_ring_full);

  dim_t scan_y;
  dim_t scan_next_y;

  assign scan_y = lb_status.meta[scan_slot].y;
  assign scan_next_y = scan_row_open ? DIM_BITS'({scan_row_index, 3'b000}) + DIM_BITS'(scan_row_lines) :
      DIM_BITS'({scan_row_index + 1'b1, 3'b000});

  // lines of one frame arrive in order from line 0
  a_scan_line_order :
  assert property (scan_take_line && scan_frame_active |-> scan_y == scan_next_y);
  a_scan_frame_start :
  assert property (scan_take_line && !scan_frame_active |-> scan_y == '0);

  // an eof mark that comes after the scan closes the open row
  logic scan_newest_eof;

  assign scan_newest_eof = lb_status.meta[slot_step(scan_slot, line_seq_t'(LB_LINES-1))].eof;

  a_scan_late_eof_closes_row :
  assert property (scan_row_open && scan_newest_eof && !scan_ring_full |=> !scan_row_open);

  // frame scanner keeps up with the writes
  line_seq_t frames_behind;

  assign frames_behind = lb_status.written - frames_seq;

  a_frames_keep_up :
  assert property (frames_behind <= line_seq_t'(1));
  a_frames_open_at_line_0 :
  assert property (frames_take && !frames_active |-> frames_first_line);

  // tile reads
  line_seq_t tile_lines_ready;

  assign tile_lines_ready = lb_status.processed - tile_start_seq;

  // a tile column of the row being filtered needs its block retired
  a_tile_processed :
  assert property (tile.req_valid |->
      (!tile_lines_ready[LINE_SEQ_BITS-1] && tile_lines_ready >= line_seq_t'(BLOCK_HEIGHT)) ||
      (tile_lines_ready == '0 && 32'(tile.req_col) < 32'(lb_status.processed_cols)));
  a_tile_not_released :
  assert property (tile.req_valid |-> !seq_below(tile_start_seq, lb_status.released));
  a_tile_start_slot :
  assert property (tile.req_valid |-> tile_start_slot == tile_slot);
  a_tile_read_only :
  assert property (tile.req_valid |-> !tile.req_write);
  a_tile_fifo_push :
  assert property (tile.rsp_valid |-> !tile_rows_full);

  // line release
  line_seq_t release_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_count <= '0;
    end else if (lb_status.release_line) begin
      release_count <= release_count + 1'b1;
    end
  end

  a_release_emitted :
  assert property (lb_status.release_line |-> seq_below(release_count, out_lines));
  a_release_tiled :
  assert property (lb_status.release_line |-> seq_below(release_count, tile_free));
  a_release_count :
  assert property (lb_status.released == release_count);

  // write channel handshakes
  a_tile_aw_hold :
  assert property (tile_wr.aw_valid && !tile_wr.aw_ready |=> tile_wr.aw_valid && $stable(
      tile_wr.aw_addr
  ) && $stable(
      tile_wr.aw_len
  ));
  a_tile_w_hold :
  assert property (tile_wr.w_valid && !tile_wr.w_ready |=> tile_wr.w_valid && $stable(
      tile_wr.w_data
  ) && $stable(
      tile_wr.w_strb
  ) && $stable(
      tile_wr.w_last
  ));
  a_vec_aw_hold :
  assert property (vec_wr.aw_valid && !vec_wr.aw_ready |=> vec_wr.aw_valid && $stable(
      vec_wr.aw_addr
  ) && $stable(
      vec_wr.aw_len
  ));
  a_vec_w_hold :
  assert property (vec_wr.w_valid && !vec_wr.w_ready |=> vec_wr.w_valid && $stable(
      vec_wr.w_data
  ) && $stable(
      vec_wr.w_strb
  ) && $stable(
      vec_wr.w_last
  ));

  // tile bursts
  ctx_tag_t tile_row_tag;
  ctx_tag_t tile_aw_tag;
  int unsigned tile_beats;

  always_ff @(posedge clk) begin
    if (tile_row_start) begin
      tile_row_tag <= tile_row_start_tag;
    end
    if (tile_aw_create) begin
      tile_aw_tag <= tile_row_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_beats <= 0;
    end else if (tile_wr.w_valid && tile_wr.w_ready) begin
      tile_beats <= tile_wr.w_last ? 0 : tile_beats + 1;
    end
  end

  a_tile_len :
  assert property (tile_wr.aw_valid |-> tile_wr.aw_len == axi_len_t'(TILE_BEATS - 1));
  a_tile_wlast :
  assert property (tile_wr.w_valid |-> tile_wr.w_last == (tile_beats == TILE_BEATS - 1));
  a_tile_strobe :
  assert property (tile_wr.w_valid |-> tile_wr.w_strb == '1);

  function automatic logic tile_addr_ok(input addr_t addr, input addr_t base,
                                        input logic [TILE_PITCH_BITS-1:0] pitch_log2,
                                        input dim_t width, input dim_t height);
    addr_t offset;
    addr_t pitch;
    addr_t row;
    addr_t col;
    addr_t in_plane;
    offset = addr - base;
    pitch = addr_t'(TILE_BYTES) << pitch_log2;
    row = offset >> ($clog2(TILE_BYTES) + 32'(pitch_log2));
    in_plane = (offset & (pitch - 1'b1)) % addr_t'(TILE_CHROMA_OFFSET);
    col = ((offset & (pitch - 1'b1)) / addr_t'(TILE_PAGE_BYTES)) * addr_t'(TILE_PAGE_TILES) +
        in_plane / addr_t'(TILE_PLANE_BYTES);
    return addr >= base && in_plane % addr_t'(TILE_PLANE_BYTES) == '0 &&
        in_plane < addr_t'(TILE_PAGE_TILES * TILE_PLANE_BYTES) &&
        row < (addr_t'(height) >> 3) && col < (addr_t'(width) >> 4);
  endfunction

  a_tile_addr :
  assert property (tile_wr.aw_valid |-> tile_addr_ok(
      tile_wr.aw_addr,
      ctx.ctx[tile_aw_tag].ref_wr_base,
      ctx.ctx[tile_aw_tag].tile_pitch_log2,
      ctx.ctx[tile_aw_tag].width,
      ctx.ctx[tile_aw_tag].height
  ) && ctx.live[tile_aw_tag]);

  // vector bursts
  ctx_tag_t vec_row_tag;
  ctx_tag_t vec_aw_tag;
  axi_len_t vec_aw_lens[$];
  int unsigned vec_w_counts[$];
  int unsigned vec_beats;

  always_ff @(posedge clk) begin
    if (vec_row_start) begin
      vec_row_tag <= vec_row_start_tag;
    end
    if (vec_aw_create) begin
      vec_aw_tag <= vec_row_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vec_beats <= 0;
      vec_aw_lens.delete();
      vec_w_counts.delete();
    end else begin
      if (vec_wr.aw_valid && vec_wr.aw_ready) begin
        vec_aw_lens.push_back(vec_wr.aw_len);
      end
      if (vec_wr.w_valid && vec_wr.w_ready) begin
        vec_beats <= vec_wr.w_last ? 0 : vec_beats + 1;
        if (vec_wr.w_last) begin
          vec_w_counts.push_back(vec_beats + 1);
        end
      end
      if (vec_aw_lens.size() > 0 && vec_w_counts.size() > 0) begin
        a_vec_burst_length : assert (32'(vec_aw_lens[0]) + 1 == vec_w_counts[0]);
        void'(vec_aw_lens.pop_front());
        void'(vec_w_counts.pop_front());
      end
    end
  end

  a_vec_max_burst :
  assert property (vec_wr.w_valid && !vec_wr.w_last |-> vec_beats < AXI_MAX_BURST - 1);
  a_vec_len :
  assert property (vec_wr.aw_valid |-> 32'(vec_wr.aw_len) < AXI_MAX_BURST);

  function automatic logic vec_addr_ok(input addr_t addr, input axi_len_t len, input addr_t base,
                                       input dim_t width, input dim_t height);
    addr_t offset;
    addr_t row;
    addr_t row_offset;
    addr_t row_beats;
    offset = addr - base;
    row = offset >> $clog2(VEC_ROW_BYTES);
    row_offset = offset & (addr_t'(VEC_ROW_BYTES) - 1'b1);
    row_beats = ((addr_t'(width) >> 4) + (addr_t'(RECORD_LANES) - 1'b1)) >> LANE_BITS;
    return addr >= base && addr[$clog2(
        AXI_BEAT_BYTES
    )-1:0] == '0 && row < (addr_t'(height) >> 3) && (row_offset >> $clog2(
        AXI_BEAT_BYTES
    )) + addr_t'(len) < row_beats;
  endfunction

  a_vec_addr :
  assert property (vec_wr.aw_valid |-> vec_addr_ok(
      vec_wr.aw_addr,
      vec_wr.aw_len,
      ctx.ctx[vec_aw_tag].vec_wr_base,
      ctx.ctx[vec_aw_tag].width,
      ctx.ctx[vec_aw_tag].height
  ) && ctx.live[vec_aw_tag]);

  function automatic axi_strb_t vec_strobes(input int unsigned records_left);
    axi_strb_t strb;
    for (int unsigned lane = 0; lane < RECORD_LANES; lane++) begin
      strb[lane*VEC_RECORD_BYTES+:VEC_RECORD_BYTES] = {VEC_RECORD_BYTES{lane < records_left}};
    end
    return strb;
  endfunction

  a_vec_strobes :
  assert property (vec_beat_push |-> vec_push_strb == vec_strobes(
      32'(vec_last_col) + 1 - 32'(vec_beat_index) * RECORD_LANES
  ));
  a_vec_fifo_push :
  assert property (vec_beat_push |-> !vec_beats_full);

  // one record per block of every row of a frame with EN set
  int unsigned records_needed;
  int unsigned records_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records_needed <= 0;
      records_taken  <= 0;
    end else begin
      if (vec_row_start) begin
        records_needed <= records_needed + 32'(ctx.ctx[vec_row_start_tag].width) / BLOCK_WIDTH;
      end
      if (records.valid && records.ready) begin
        records_taken <= records_taken + 1;
      end
    end
  end

  a_records_needed :
  assert property (records.valid && records.ready |-> records_taken < records_needed);

  // responses and retire
  int unsigned tile_issued;
  int unsigned tile_answered;
  int unsigned vec_issued;
  int unsigned vec_answered;
  ctx_tag_t tile_burst_tags[$];
  ctx_tag_t vec_burst_tags[$];
  int unsigned tile_open[CTX_DEPTH];
  int unsigned vec_open[CTX_DEPTH];
  logic [CTX_DEPTH-1:0] retired;
  logic [CTX_DEPTH-1:0] live_before;
  int unsigned frames_done;
  int unsigned frames_retired;

  a_tile_b_count :
  assert property (tile_wr.b_valid |-> tile_answered < tile_issued);
  a_vec_b_count :
  assert property (vec_wr.b_valid |-> vec_answered < vec_issued);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_issued   <= 0;
      tile_answered <= 0;
      vec_issued    <= 0;
      vec_answered  <= 0;
      tile_burst_tags.delete();
      vec_burst_tags.delete();
      for (int unsigned tag = 0; tag < CTX_DEPTH; tag++) begin
        tile_open[tag] <= 0;
        vec_open[tag]  <= 0;
      end
    end else begin
      if (tile_wr.aw_valid && tile_wr.aw_ready) begin
        tile_issued <= tile_issued + 1;
        tile_burst_tags.push_back(tile_aw_tag);
      end
      if (vec_wr.aw_valid && vec_wr.aw_ready) begin
        vec_issued <= vec_issued + 1;
        vec_burst_tags.push_back(vec_aw_tag);
      end
      for (int unsigned tag = 0; tag < CTX_DEPTH; tag++) begin
        tile_open[tag] <= tile_open[tag] +
            ((tile_wr.aw_valid && tile_wr.aw_ready && tile_aw_tag == ctx_tag_t'(tag)) ? 1 : 0) -
            ((tile_wr.b_valid && tile_burst_tags.size() > 0 &&
              tile_burst_tags[0] == ctx_tag_t'(tag)) ? 1 : 0);
        vec_open[tag] <= vec_open[tag] +
            ((vec_wr.aw_valid && vec_wr.aw_ready && vec_aw_tag == ctx_tag_t'(tag)) ? 1 : 0) -
            ((vec_wr.b_valid && vec_burst_tags.size() > 0 &&
              vec_burst_tags[0] == ctx_tag_t'(tag)) ? 1 : 0);
      end
      if (tile_wr.b_valid) begin
        tile_answered <= tile_answered + 1;
        if (tile_burst_tags.size() > 0) begin
          void'(tile_burst_tags.pop_front());
        end
      end
      if (vec_wr.b_valid) begin
        vec_answered <= vec_answered + 1;
        if (vec_burst_tags.size() > 0) begin
          void'(vec_burst_tags.pop_front());
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retired        <= '0;
      live_before    <= '0;
      frames_done    <= 0;
      frames_retired <= 0;
    end else begin
      live_before <= ctx.live;
      for (int unsigned tag = 0; tag < CTX_DEPTH; tag++) begin
        if (ctx.live[tag] && !live_before[tag]) begin
          retired[tag] <= 1'b0;
        end
      end
      if (ctx.retire) begin
        retired[ctx.retire_tag] <= 1'b1;
        frames_retired          <= frames_retired + 1;
      end
      if (events.frame_done) begin
        frames_done <= frames_done + 1;
      end
    end
  end

  a_frames_in_flight :
  assert property (retire_frame_open |->
      (retire_open_ptr - retire_oldest_ptr) < (CTX_TAG_BITS + 1)'(CTX_DEPTH));

  // Frame ends as the written lines give them: a line with eof, or line 0 while a frame is
  // open. A frame is due once its end is known and its last line has left m_axis.
  line_seq_t written_q;
  lb_slot_t written_slot_q;
  lb_slot_t written_slot;
  line_meta_t newest_line;
  logic newest_written;
  logic write_frame_open;
  line_seq_t frame_ends[$];
  logic frame_due;
  int unsigned due_age;

  assign written_slot = slot_step(written_slot_q, lb_status.written - written_q);
  assign newest_written = lb_status.written != written_q;
  assign newest_line = lb_status.meta[written_slot_q];
  assign frame_due = frame_ends.size() != 0 && seq_below(frame_ends[0], out_lines);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q        <= '0;
      written_slot_q   <= '0;
      write_frame_open <= 1'b0;
      due_age          <= 0;
      frame_ends.delete();
    end else begin
      written_q      <= lb_status.written;
      written_slot_q <= written_slot;
      if (events.frame_done && frame_ends.size() != 0) begin
        void'(frame_ends.pop_front());
      end
      if (newest_written) begin
        if (newest_line.y == '0 && write_frame_open) begin
          frame_ends.push_back(written_q - 1'b1);
        end
        if (newest_line.eof) begin
          frame_ends.push_back(written_q);
        end
        write_frame_open <= !newest_line.eof;
      end
      due_age <= (frame_due && !events.frame_done) ? due_age + 1 : 0;
    end
  end

  a_written_one_line :
  assert property (lb_status.written - written_q <= line_seq_t'(1));
  a_frame_done_due :
  assert property (events.frame_done |-> frame_due);
  a_frame_done_prompt :
  assert property (frame_due |-> due_age < 2)
  else $error("frame_done %0d clocks after the frame's last line left m_axis", due_age);

  a_retire_once :
  assert property (ctx.retire |-> ctx.live[ctx.retire_tag] && !retired[ctx.retire_tag]);
  a_retire_after_done :
  assert property (ctx.retire |-> frames_retired < frames_done);
  a_retire_tiles_answered :
  assert property (ctx.retire |-> tile_open[ctx.retire_tag] == 0);
  a_retire_vectors_answered :
  assert property (ctx.retire |-> vec_open[ctx.retire_tag] == 0);

  // events
  events_t writer_events;
  assign writer_events = '{frame_done: 1'b1, write_error: 1'b1, default: 1'b0};

  a_events_owned :
  assert property ((events & ~writer_events) == '0);
  a_write_error :
  assert property ($past(
      rst_n
  ) |-> events.write_error == $past(
      (tile_wr.b_valid && tile_wr.b_resp != AXI_RESP_OKAY) ||
            (vec_wr.b_valid && vec_wr.b_resp != AXI_RESP_OKAY)
  ));
  a_output_active :
  assert property (axis_take && m_axis_tuser |=> output_active);

  // cases worth reaching
  c_axis_backpressure :
  cover property (m_axis_tvalid && !m_axis_tready);
  c_frame_closed_late :
  cover property (scan_late_close);
  c_row_closed_by_mark :
  cover property (scan_row_open && scan_newest_eof);
  c_tile_waits :
  cover property (tile_row_start ##1 !tile.req_valid [* 8]);
  c_incomplete_row :
  cover property (scan_drop_row);
  c_write_error :
  cover property (events.write_error);
  c_retire_waits_for_response :
  cover property (events.frame_done ##1 !ctx.retire [* 4]);

endmodule
