module tsh_perf_mon
  import tsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic s_valid,
    input logic s_ready,
    input logic m_valid,
    input logic m_ready,
    input logic m_last,

    input logic       wr_valid,
    input logic       wr_ready,
    input logic       wr_last,
    input line_meta_t wr_meta,
    input lb_layout_e lb_layout,
    input line_seq_t  processed,
    input line_seq_t  released,

    input logic          match_valid,
    input logic          match_ready,
    input block_record_t match_record,
    input logic          match_row_end,
    input logic          match_frame_end,
    input logic          mc_valid,
    input logic          mc_ready,
    input block_record_t mc_record,
    input logic          mc_frame_end,
    input logic          filter_valid,
    input logic          filter_ready,
    input block_record_t filter_record,
    input block_mode_e   filter_mode,
    input logic          filter_frame_end,

    input logic     lb_filter_grant,
    input logic     lb_filter_write,
    input lb_slot_t lb_filter_slot,
    input logic     lb_tile_grant,
    input lb_slot_t lb_tile_slot,

    input logic pin_luma_valid,
    input logic pin_luma_ready,
    input logic pin_chroma_valid,
    input logic pin_chroma_ready,
    input logic search_valid,
    input logic search_ready,
    input logic pred_valid,
    input logic pred_ready,
    input logic record_valid,
    input logic record_ready,
    input logic rotate_request,
    input logic rotate_done,

    input logic arvalid,
    input logic arready,
    input logic rvalid,
    input logic rready,
    input logic rlast,
    input logic awvalid,
    input logic awready,
    input logic wvalid,
    input logic wready,

    input logic [2:0] prefetch_state,
    input logic       prefetch_queued,
    input logic [2:0] issue_state,
    input logic       decide_full,
    input logic       search_rsp_valid,
    input logic       search_rsp_ready,
    input logic [1:0] tags_stall,
    input logic [1:0] tags_no_victim,
    input logic [1:0] tags_want,
    input logic [1:0] tags_grant,
    input logic       mshr_one,
    input logic       fill_line_free,
    input logic       reads_queued,
    input logic       luma_port_waits,
    input logic       luma_port_mc,
    input logic       chroma_port_waits,
    input logic       cache_ar_valid,
    input logic       cache_ar_ready,
    input axi_len_t   cache_ar_len,
    input logic       cache_r_valid,
    input logic       cache_r_last,

    input logic       dec_room,
    input logic [3:0] client_aw_valid,
    input logic [3:0] client_aw_ready,
    input logic [3:0] client_w_valid,
    input logic [3:0] client_w_ready
);

  localparam int unsigned FRAMES = 8;
  localparam int unsigned ROWS = 272;
  localparam int unsigned LINES = 65536;
  int line_capacity[LINES];
  localparam int unsigned STAGES = 3;
  localparam int unsigned MATCH = 0;
  localparam int unsigned MC = 1;
  localparam int unsigned FILTER = 2;
  localparam longint NONE = -1;

  localparam int unsigned WRITES = 0;
  localparam int unsigned TILES = 1;

  bit enabled;
  longint now;

  // clocks of the matcher by cause
  typedef enum int {
    CAUSE_INPUT,
    CAUSE_ROTATION,
    CAUSE_LUMA_LOOKUP,
    CAUSE_LUMA_FULL_SET,
    CAUSE_CHROMA_LOOKUP,
    CAUSE_CHROMA_FULL_SET,
    CAUSE_GRANT,
    CAUSE_FILL_LINES,
    CAUSE_MSHRS,
    CAUSE_LUMA_FILL,
    CAUSE_LUMA_FILL_QUEUED,
    CAUSE_CHROMA_FILL,
    CAUSE_CHROMA_FILL_QUEUED,
    CAUSE_BLOCK_LINES,
    CAUSE_SEARCH,
    CAUSE_DECISION,
    CAUSE_MC_FETCH,
    CAUSE_FILTER,
    CAUSES
  } cause_e;

  localparam string CAUSE_NAMES[CAUSES] = '{
      "input",
      "rotation",
      "luma lookup",
      "luma full set",
      "chroma lookup",
      "chroma full set",
      "other group allocating",
      "no fill line",
      "no mshr",
      "luma fill",
      "luma fill behind the read limit",
      "chroma fill",
      "chroma fill behind the read limit",
      "block lines",
      "search",
      "decision",
      "mc fetch",
      "filter"
  };

  localparam int unsigned LUMA_GROUP = 0;
  localparam int unsigned CHROMA_GROUP = 1;

  // states of tsh_matcher_prefetch and tsh_matcher_issue
  localparam logic [2:0] PREFETCH_IDLE = 3'd0;
  localparam logic [2:0] PREFETCH_REFERENCE = 3'd1;
  localparam logic [2:0] PREFETCH_ROTATE = 3'd2;
  localparam logic [2:0] ISSUE_IDLE = 3'd0;

  longint cause_clocks[FRAMES][CAUSES];
  longint frame_blocks[FRAMES];
  longint cache_reads;
  longint cache_beats;
  longint cache_reads_sum;
  longint cache_clocks;
  int cache_reads_max;
  int cache_in_flight;

  // per line, indexed by the line count
  longint line_request[LINES];
  longint line_done[LINES];
  longint line_processed[LINES];
  longint line_released[LINES];
  longint line_first_beat[LINES];
  longint line_last_beat[LINES];
  int line_frame[LINES];
  int line_row[LINES];
  int line_stall[LINES];

  // per block row
  int row_first_line[FRAMES][ROWS];
  int row_count[FRAMES];
  longint job_first[STAGES][FRAMES][ROWS];
  longint job_last[STAGES][FRAMES][ROWS];
  int job_count[STAGES][FRAMES][ROWS];
  int job_filtered[FRAMES][ROWS];
  int job_blocked[STAGES][FRAMES][ROWS];
  int pin_stall[FRAMES][ROWS];
  longint port_first[2][FRAMES][ROWS];
  longint port_last[2][FRAMES][ROWS];

  // per frame
  int frame_held_max[FRAMES];
  longint frame_reads_sum[FRAMES];
  longint frame_reads_clocks[FRAMES];
  int frame_reads_max[FRAMES];
  int frame_stall[FRAMES];
  longint frame_first_input[FRAMES];
  longint frame_rotate_wait[FRAMES];
  longint frame_search_wait[FRAMES];
  longint frame_pred_wait[FRAMES];
  longint frame_record_wait[FRAMES];
  longint frame_write_bursts[FRAMES];
  longint frame_room_low[FRAMES];
  longint frame_port_busy[FRAMES];
  longint client_aw_wait[FRAMES][4];
  longint client_w_wait[FRAMES][4];
  longint client_beats[FRAMES][4];
  int episodes;
  bit stalled;
  longint stall_start;

  initial begin
    enabled = $test$plusargs("PERF");
    now = 0;
    cache_reads = 0;
    cache_beats = 0;
    cache_reads_sum = 0;
    cache_clocks = 0;
    cache_reads_max = 0;
    cache_in_flight = 0;
    foreach (cause_clocks[frame, cause]) cause_clocks[frame][cause] = 0;
    foreach (frame_blocks[frame]) frame_blocks[frame] = 0;
    episodes = 0;
    stalled = 1'b0;
    stall_start = 0;
    for (int line = 0; line < LINES; line++) begin
      line_request[line] = NONE;
      line_done[line] = NONE;
      line_processed[line] = NONE;
      line_released[line] = NONE;
      line_first_beat[line] = NONE;
      line_last_beat[line] = NONE;
      line_frame[line] = -1;
      line_row[line] = -1;
      line_stall[line] = 0;
    end
    for (int frame = 0; frame < FRAMES; frame++) begin
      row_count[frame] = 0;
      frame_held_max[frame] = 0;
      frame_reads_sum[frame] = 0;
      frame_reads_clocks[frame] = 0;
      frame_reads_max[frame] = 0;
      frame_stall[frame] = 0;
      frame_first_input[frame] = NONE;
      frame_rotate_wait[frame] = 0;
      frame_search_wait[frame] = 0;
      frame_pred_wait[frame] = 0;
      frame_record_wait[frame] = 0;
      frame_write_bursts[frame] = 0;
      frame_room_low[frame] = 0;
      frame_port_busy[frame] = 0;
      for (int client = 0; client < 4; client++) begin
        client_aw_wait[frame][client] = 0;
        client_w_wait[frame][client] = 0;
        client_beats[frame][client] = 0;
      end
      for (int row = 0; row < ROWS; row++) begin
        row_first_line[frame][row] = -1;
        job_filtered[frame][row] = 0;
        pin_stall[frame][row] = 0;
        for (int port = 0; port < 2; port++) begin
          port_first[port][frame][row] = NONE;
          port_last[port][frame][row] = NONE;
        end
        for (int stage = 0; stage < STAGES; stage++) begin
          job_first[stage][frame][row] = NONE;
          job_last[stage][frame][row] = NONE;
          job_count[stage][frame][row] = 0;
          job_blocked[stage][frame][row] = 0;
        end
      end
    end
  end

  function automatic int wrap_line(input line_seq_t seq);
    return int'(seq);
  endfunction

  // the line held in a slot, found from the oldest held line
  function automatic int slot_line(input lb_slot_t slot);
    int offset;
    offset = (int'(slot) - int'(released) % LB_LINES + LB_LINES) % LB_LINES;
    return (int'(released) + offset) % LINES;
  endfunction

  function automatic void mark_row(input int port, input int line);
    int frame;
    int row;
    frame = line_frame[line];
    row = line_row[line];
    if (frame < 0 || frame >= FRAMES || row < 0 || row >= ROWS) return;
    if (port_first[port][frame][row] == NONE) port_first[port][frame][row] = now;
    port_last[port][frame][row] = now;
  endfunction

  function automatic cause_e lookup_cause(input int unsigned group);
    if (tags_stall[group] && tags_no_victim[group]) begin
      return group == LUMA_GROUP ? CAUSE_LUMA_FULL_SET : CAUSE_CHROMA_FULL_SET;
    end
    if (tags_stall[group] && tags_want[group] && !tags_grant[group]) return CAUSE_GRANT;
    if (tags_stall[group] && tags_want[group] && !mshr_one) begin
      return fill_line_free ? CAUSE_MSHRS : CAUSE_FILL_LINES;
    end
    return group == LUMA_GROUP ? CAUSE_LUMA_LOOKUP : CAUSE_CHROMA_LOOKUP;
  endfunction

  function automatic cause_e luma_fill_cause();
    return reads_queued ? CAUSE_LUMA_FILL_QUEUED : CAUSE_LUMA_FILL;
  endfunction

  // the decision held by the chroma lookups or the jobs behind it
  function automatic cause_e decision_cause();
    if (pin_chroma_valid) return lookup_cause(CHROMA_GROUP);
    if (match_valid && !match_ready) begin
      if (chroma_port_waits) return reads_queued ? CAUSE_CHROMA_FILL_QUEUED : CAUSE_CHROMA_FILL;
      if (luma_port_waits && luma_port_mc) return luma_fill_cause();
      if ((filter_valid && !filter_ready) || (pred_valid && !pred_ready)) return CAUSE_FILTER;
      return CAUSE_MC_FETCH;
    end
    return CAUSE_DECISION;
  endfunction

  // Each clock is charged to the search engine while it has no free slot, and otherwise to what
  // the issue stage in front of it waits for, followed upstream through the prefetch queue or
  // downstream through the decision.
  function automatic cause_e matcher_cause();
    if (!search_ready) begin
      if (search_rsp_valid && !search_rsp_ready) return decision_cause();
      if (luma_port_waits) return luma_fill_cause();
      return CAUSE_SEARCH;
    end
    if (issue_state != ISSUE_IDLE) return CAUSE_BLOCK_LINES;
    if (prefetch_queued) return decide_full ? decision_cause() : CAUSE_BLOCK_LINES;
    if (pin_luma_valid) return lookup_cause(LUMA_GROUP);
    if (prefetch_state == PREFETCH_REFERENCE || prefetch_state == PREFETCH_ROTATE) begin
      return CAUSE_ROTATION;
    end
    if (prefetch_state != PREFETCH_IDLE) return CAUSE_LUMA_LOOKUP;
    return CAUSE_INPUT;
  endfunction

  // the reference reads of the cache, for every test
  always @(posedge clk) begin
    if (rst_n) begin
      if (cache_ar_valid && cache_ar_ready) begin
        cache_reads++;
        cache_beats += longint'(cache_ar_len) + 1;
      end
      cache_reads_sum += longint'(cache_in_flight);
      cache_clocks++;
      if (cache_in_flight > cache_reads_max) cache_reads_max = cache_in_flight;
      cache_in_flight += int'(cache_ar_valid && cache_ar_ready) - int'(cache_r_valid && cache_r_last);
    end
  end

  // ingress side
  int in_frame;
  int in_line;
  bit in_started;

  // stage sides
  int stage_frame[STAGES];
  int stage_row[STAGES];

  int out_line;
  line_seq_t processed_seen;
  line_seq_t released_seen;
  int reads_in_flight;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= -1;
      in_line <= 0;
      in_started <= 1'b0;
      out_line <= 0;
      processed_seen <= '0;
      released_seen <= '0;
      reads_in_flight <= 0;
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_frame[stage] <= 0;
        stage_row[stage] <= 0;
      end
    end else if (enabled) begin
      int frame;
      int reads;
      now = now + 1;

      // input beats held off
      if (s_valid && !s_ready && in_frame >= 0 && in_frame < FRAMES) begin
        frame_stall[in_frame]++;
        line_stall[in_line]++;
      end

      // the first stall episodes, with the state of the queues in front of the input
      if (s_valid && !s_ready && !stalled) begin
        stalled = 1'b1;
        stall_start = now;
        if (episodes < 40) begin
          $display(
              "perf stall at %0d: line %0d, %0d lines held, dec room %0b, aw valid %b ready %b, w valid %b ready %b (tile vec dec spec)",
              now, in_line, int'(line_seq_t'(in_line - wrap_line(released))), dec_room,
              client_aw_valid, client_aw_ready, client_w_valid, client_w_ready);
        end
      end else if (stalled && !(s_valid && !s_ready)) begin
        stalled = 1'b0;
        if (episodes < 40) $display("perf stall at %0d: %0d clocks", stall_start, now - stall_start);
        episodes++;
      end

      // line writes
      if (wr_valid && !in_started) begin
        in_started <= 1'b1;
        line_request[in_line] = now;
      end
      if (wr_valid && wr_ready && wr_last) begin
        in_started <= 1'b0;
        frame = in_frame;
        if (wr_meta.y == '0) begin
          frame = in_frame + 1;
          in_frame <= frame;
          if (frame < FRAMES) frame_first_input[frame] = line_request[in_line];
        end
        line_done[in_line] = now;
        line_capacity[in_line] = LB_BANKS *
            ((lb_layout == LB_LAYOUT_QUARTER) ? 4 : (lb_layout == LB_LAYOUT_HALF) ? 2 : 1);
        line_frame[in_line] = frame;
        line_row[in_line] = int'(wr_meta.y) / BLOCK_HEIGHT;
        if (frame >= 0 && frame < FRAMES && int'(wr_meta.y) % BLOCK_HEIGHT == 0) begin
          row_first_line[frame][line_row[in_line]] = in_line;
          row_count[frame] = line_row[in_line] + 1;
        end
        in_line <= (in_line + 1) % LINES;
      end

      // occupancy and reads in flight
      reads = reads_in_flight + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      reads_in_flight <= reads;
      if (in_frame >= 0 && in_frame < FRAMES) begin
        int held;
        held = int'(line_seq_t'(in_line - wrap_line(released)));
        if (held > frame_held_max[in_frame]) frame_held_max[in_frame] = held;
        frame_reads_sum[in_frame] += longint'(reads_in_flight);
        frame_reads_clocks[in_frame]++;
        if (reads_in_flight > frame_reads_max[in_frame]) frame_reads_max[in_frame] = reads_in_flight;
        if (rotate_request && !rotate_done) frame_rotate_wait[in_frame]++;
        if (search_valid && !search_ready) frame_search_wait[in_frame]++;
        if (pred_valid && !pred_ready) frame_pred_wait[in_frame]++;
        if (record_valid && !record_ready) frame_record_wait[in_frame]++;
        if (awvalid && awready) frame_write_bursts[in_frame]++;
        if (!dec_room) frame_room_low[in_frame]++;
        if (wvalid && wready) frame_port_busy[in_frame]++;
        for (int client = 0; client < 4; client++) begin
          if (client_aw_valid[client] && !client_aw_ready[client]) client_aw_wait[in_frame][client]++;
          if (client_w_valid[client] && !client_w_ready[client]) client_w_wait[in_frame][client]++;
          if (client_w_valid[client] && client_w_ready[client]) client_beats[in_frame][client]++;
        end
      end

      // processed and released lines
      for (line_seq_t seq = processed_seen; seq != processed; seq++) begin
        line_processed[wrap_line(seq)] = now;
      end
      processed_seen <= processed;
      for (line_seq_t seq = released_seen; seq != released; seq++) begin
        line_released[wrap_line(seq)] = now;
      end
      released_seen <= released;

      // filter write-back and tile reads
      if (lb_filter_grant && lb_filter_write) begin
        mark_row(WRITES, slot_line(lb_filter_slot));
      end
      if (lb_tile_grant) begin
        mark_row(TILES, slot_line(lb_tile_slot));
      end

      // jobs at the three stage boundaries
      if (match_valid && match_ready) begin
        int row;
        row = int'(match_record.row);
        frame = stage_frame[MATCH];
        if (frame < FRAMES) begin
          if (job_first[MATCH][frame][row] == NONE) job_first[MATCH][frame][row] = now;
          job_last[MATCH][frame][row] = now;
          job_count[MATCH][frame][row]++;
        end
        stage_row[MATCH] <= match_row_end ? row + 1 : row;
        if (match_frame_end) begin
          stage_frame[MATCH] <= frame + 1;
          stage_row[MATCH] <= 0;
        end
      end else if (match_valid && stage_frame[MATCH] < FRAMES) begin
        job_blocked[MATCH][stage_frame[MATCH]][int'(match_record.row)]++;
      end

      if (mc_valid && mc_ready) begin
        int row;
        row = int'(mc_record.row);
        frame = stage_frame[MC];
        if (frame < FRAMES) begin
          if (job_first[MC][frame][row] == NONE) job_first[MC][frame][row] = now;
          job_last[MC][frame][row] = now;
          job_count[MC][frame][row]++;
        end
        if (mc_frame_end) stage_frame[MC] <= frame + 1;
      end else if (mc_valid && stage_frame[MC] < FRAMES) begin
        job_blocked[MC][stage_frame[MC]][int'(mc_record.row)]++;
      end

      if (filter_valid && filter_ready) begin
        int row;
        row = int'(filter_record.row);
        frame = stage_frame[FILTER];
        if (frame < FRAMES) begin
          if (job_first[FILTER][frame][row] == NONE) job_first[FILTER][frame][row] = now;
          job_last[FILTER][frame][row] = now;
          job_count[FILTER][frame][row]++;
          if (filter_mode != MODE_PASS) job_filtered[frame][row]++;
        end
        if (filter_frame_end) stage_frame[FILTER] <= frame + 1;
      end else if (filter_valid && stage_frame[FILTER] < FRAMES) begin
        job_blocked[FILTER][stage_frame[FILTER]][int'(filter_record.row)]++;
      end

      if (stage_frame[MATCH] < FRAMES) begin
        cause_clocks[stage_frame[MATCH]][matcher_cause()]++;
        if (match_valid && match_ready) frame_blocks[stage_frame[MATCH]]++;
      end

      // cache lookups held off, charged to the row the matcher is on
      if ((pin_luma_valid && !pin_luma_ready) || (pin_chroma_valid && !pin_chroma_ready)) begin
        if (stage_frame[MATCH] < FRAMES && stage_row[MATCH] < ROWS) begin
          pin_stall[stage_frame[MATCH]][stage_row[MATCH]]++;
        end
      end

      // output lines
      if (m_valid && m_ready) begin
        if (line_first_beat[out_line] == NONE) line_first_beat[out_line] = now;
        if (m_last) begin
          line_last_beat[out_line] = now;
          out_line <= (out_line + 1) % LINES;
        end
      end
    end
  end

  function automatic longint since(input longint time_value, input longint origin);
    return (time_value == NONE || origin == NONE) ? NONE : time_value - origin;
  endfunction

  function automatic real per_block(input longint first, input longint last, input int count);
    return (count < 2 || first == NONE) ? 0.0 : real'(last - first) / real'(count - 1);
  endfunction

  final begin
    $display(
        "measure reference reads: %0d reads, %.2f beats per read, %.2f in flight on average, %0d at most",
        cache_reads, cache_reads == 0 ? 0.0 : real'(cache_beats) / real'(cache_reads),
        cache_clocks == 0 ? 0.0 : real'(cache_reads_sum) / real'(cache_clocks), cache_reads_max);
    if (enabled) begin
      for (int frame = 0; frame < FRAMES; frame++) begin
        string text;
        longint total;
        if (frame_blocks[frame] == 0) continue;
        text  = "";
        total = 0;
        for (int cause = 0; cause < CAUSES; cause++) begin
          total += cause_clocks[frame][cause];
          if (cause_clocks[frame][cause] == 0) continue;
          if (text.len() != 0) text = {text, ", "};
          text = {
            text,
            $sformatf(
                "%s %.1f",
                CAUSE_NAMES[cause],
                real'(cause_clocks[frame][cause]) / real'(frame_blocks[frame])
            )
          };
        end
        $display("measure perf frame %0d: %0d blocks, clocks per block by cause: %s, total %.1f",
                 frame, frame_blocks[frame], text, real'(total) / real'(frame_blocks[frame]));
      end
    end
    if (enabled) begin
      $display("perf columns: clocks from the row's line 8m+7 (E), m0/m1 matcher jobs out, c0/c1");
      $display("perf columns: mc fetch jobs in, f0/f1 filter jobs in, w0/w1 filter write-back,");
      $display("perf columns: p processed, t0/t1 tile reads, o0/o1 output beats, r line 8m released,");
      $display("perf columns: slack from that release to line 8m+C asking for its slot (C lines held),");
      $display("perf columns: m/c/f clocks per block, b blocked clocks per stage, pin cache stalls");
      for (int frame = 0; frame < FRAMES; frame++) begin
        real stage_sum[STAGES];
        int stage_rows;
        longint worst_slack;
        int worst_row;
        if (row_count[frame] == 0) continue;
        stage_rows = 0;
        worst_slack = 1 << 30;
        worst_row = -1;
        for (int stage = 0; stage < STAGES; stage++) stage_sum[stage] = 0.0;
        for (int row = 0; row < row_count[frame] && row < ROWS; row++) begin
          int first;
          int last;
          int next;
          longint eligible;
          longint slack;
          first = row_first_line[frame][row];
          if (first < 0) continue;
          last = (first + BLOCK_HEIGHT - 1) % LINES;
          next = (first + line_capacity[first]) % LINES;
          eligible = line_done[last];
          slack = (line_request[next] == NONE || line_released[first] == NONE) ? NONE :
              line_request[next] - line_released[first];
          if (slack != NONE && slack < worst_slack) begin
            worst_slack = slack;
            worst_row = row;
          end
          if (job_count[MATCH][frame][row] > 1) begin
            stage_rows++;
            stage_sum[MATCH] += per_block(job_first[MATCH][frame][row], job_last[MATCH][frame][row],
                                          job_count[MATCH][frame][row]);
            stage_sum[MC] += per_block(job_first[MC][frame][row], job_last[MC][frame][row],
                                       job_count[MC][frame][row]);
            stage_sum[FILTER] += per_block(job_first[FILTER][frame][row],
                                           job_last[FILTER][frame][row],
                                           job_count[FILTER][frame][row]);
          end
          $display(
              "perf %0d %3d E %8d m %5d %5d c %5d %5d f %5d %5d w %5d %5d p %5d t %5d %5d o %5d %5d r %5d slack %6d | %5.1f %5.1f %5.1f b %5d %5d %5d pin %5d n %3d/%3d stall %0d",
              frame, row, eligible, since(job_first[MATCH][frame][row], eligible),
              since(job_last[MATCH][frame][row], eligible),
              since(job_first[MC][frame][row], eligible), since(job_last[MC][frame][row], eligible),
              since(job_first[FILTER][frame][row], eligible),
              since(job_last[FILTER][frame][row], eligible),
              since(port_first[WRITES][frame][row], eligible),
              since(port_last[WRITES][frame][row], eligible),
              since(line_processed[last], eligible), since(port_first[TILES][frame][row], eligible),
              since(port_last[TILES][frame][row], eligible), since(line_first_beat[first], eligible),
              since(line_last_beat[last], eligible), since(line_released[first], eligible), slack,
              per_block(job_first[MATCH][frame][row], job_last[MATCH][frame][row],
                        job_count[MATCH][frame][row]),
              per_block(job_first[MC][frame][row], job_last[MC][frame][row],
                        job_count[MC][frame][row]),
              per_block(job_first[FILTER][frame][row], job_last[FILTER][frame][row],
                        job_count[FILTER][frame][row]), job_blocked[MATCH][frame][row],
              job_blocked[MC][frame][row], job_blocked[FILTER][frame][row],
              pin_stall[frame][row], job_filtered[frame][row], job_count[FILTER][frame][row],
              line_stall[first] + line_stall[(first + 1) % LINES] + line_stall[(first + 2) % LINES]
              + line_stall[(first + 3) % LINES] + line_stall[(first + 4) % LINES]
              + line_stall[(first + 5) % LINES] + line_stall[(first + 6) % LINES]
              + line_stall[(first + 7) % LINES]);
        end
        $display(
            "perf frame %0d: %0d rows, held off %0d clocks, at most %0d lines held, first input to first output %0d clocks, worst slack %0d clocks at row %0d",
            frame, row_count[frame], frame_stall[frame], frame_held_max[frame],
            since(line_first_beat[row_first_line[frame][0]], frame_first_input[frame]), worst_slack,
            worst_row);
        $display(
            "perf frame %0d: clocks per block %0.1f matcher, %0.1f mc fetch, %0.1f filter, reads in flight %0.2f mean %0d max, rotation wait %0d clocks",
            frame, stage_rows == 0 ? 0.0 : stage_sum[MATCH] / real'(stage_rows),
            stage_rows == 0 ? 0.0 : stage_sum[MC] / real'(stage_rows),
            stage_rows == 0 ? 0.0 : stage_sum[FILTER] / real'(stage_rows),
            frame_reads_clocks[frame] == 0 ? 0.0 :
            real'(frame_reads_sum[frame]) / real'(frame_reads_clocks[frame]),
            frame_reads_max[frame], frame_rotate_wait[frame]);
        $display(
            "perf frame %0d: clocks held off at the search engine %0d, prediction %0d, records %0d, %0d write bursts",
            frame, frame_search_wait[frame], frame_pred_wait[frame], frame_record_wait[frame],
            frame_write_bursts[frame]);
        $display(
            "perf frame %0d: %0d write beats, dec room low %0d clocks, per client (tile vec dec spec) beats %0d %0d %0d %0d, aw waits %0d %0d %0d %0d, w waits %0d %0d %0d %0d",
            frame, frame_port_busy[frame], frame_room_low[frame], client_beats[frame][0],
            client_beats[frame][1], client_beats[frame][2], client_beats[frame][3],
            client_aw_wait[frame][0], client_aw_wait[frame][1], client_aw_wait[frame][2],
            client_aw_wait[frame][3], client_w_wait[frame][0], client_w_wait[frame][1],
            client_w_wait[frame][2], client_w_wait[frame][3]);
      end
    end
  end

endmodule

bind tsh_top tsh_perf_mon u_perf_mon (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_valid         (s_axis_tvalid),
    .s_ready         (s_axis_tready),
    .m_valid         (m_axis_tvalid),
    .m_ready         (m_axis_tready),
    .m_last          (m_axis_tlast),
    .wr_valid        (lb_wr.valid),
    .wr_ready        (lb_wr.ready),
    .wr_last         (lb_wr.last),
    .wr_meta         (lb_wr.meta),
    .lb_layout       (u_linebuf.layout),
    .processed       (lb_status.processed),
    .released        (lb_status.released),
    .match_valid     (jobs_match.valid),
    .match_ready     (jobs_match.ready),
    .match_record    (jobs_match.record),
    .match_row_end   (jobs_match.row_end),
    .match_frame_end (jobs_match.frame_end),
    .mc_valid        (jobs_mc.valid),
    .mc_ready        (jobs_mc.ready),
    .mc_record       (jobs_mc.record),
    .mc_frame_end    (jobs_mc.frame_end),
    .filter_valid    (jobs_filter.valid),
    .filter_ready    (jobs_filter.ready),
    .filter_record   (jobs_filter.record),
    .filter_mode     (jobs_filter.mode),
    .filter_frame_end(jobs_filter.frame_end),
    .lb_filter_grant (lb_filter.req_valid && lb_filter.req_ready),
    .lb_filter_write (lb_filter.req_write),
    .lb_filter_slot  (lb_filter.req_slot),
    .lb_tile_grant   (lb_tile.req_valid && lb_tile.req_ready),
    .lb_tile_slot    (lb_tile.req_slot),
    .pin_luma_valid  (pin_luma.valid),
    .pin_luma_ready  (pin_luma.ready),
    .pin_chroma_valid(pin_chroma.valid),
    .pin_chroma_ready(pin_chroma.ready),
    .search_valid    (search.req_valid),
    .search_ready    (search.req_ready),
    .pred_valid      (pred.valid),
    .pred_ready      (pred.ready),
    .record_valid    (records.valid),
    .record_ready    (records.ready),
    .rotate_request  (rotate.request),
    .rotate_done     (rotate.done),
    .arvalid         (m_axi_arvalid),
    .arready         (m_axi_arready),
    .rvalid          (m_axi_rvalid),
    .rready          (m_axi_rready),
    .rlast           (m_axi_rlast),
    .awvalid         (m_axi_awvalid),
    .awready         (m_axi_awready),
    .wvalid          (m_axi_wvalid),
    .wready          (m_axi_wready),
    .prefetch_state  (u_matcher.u_prefetch.state),
    .prefetch_queued (u_matcher.prefetch_valid),
    .issue_state     (u_matcher.u_issue.state),
    .decide_full     (u_matcher.decide_full),
    .search_rsp_valid(search.rsp_valid),
    .search_rsp_ready(search.rsp_ready),
    .tags_stall      ({u_cache.u_chroma_tags.decide_stall, u_cache.u_luma_tags.decide_stall}),
    .tags_no_victim  ({u_cache.u_chroma_tags.no_victim, u_cache.u_luma_tags.no_victim}),
    .tags_want       ({u_cache.u_chroma_tags.want, u_cache.u_luma_tags.want}),
    .tags_grant      ({u_cache.u_chroma_tags.grant, u_cache.u_luma_tags.grant}),
    .mshr_one        (u_cache.u_mshr.mshr_one),
    .fill_line_free  (|u_cache.u_mshr.line_free),
    .reads_queued    (!u_cache.u_mshr.fifo_empty && !u_cache.u_mshr.fill.ar_valid),
    .luma_port_waits (u_cache.u_luma_port.bank_valid && u_cache.u_luma_port.pending && !u_cache.u_luma_port.bank_short),
    .luma_port_mc    (u_cache.u_luma_port.bank_mc),
    .chroma_port_waits(u_cache.u_chroma_port.bank_valid && u_cache.u_chroma_port.pending && !u_cache.u_chroma_port.bank_short),
    .cache_ar_valid  (rd_cache.ar_valid),
    .cache_ar_ready  (rd_cache.ar_ready),
    .cache_ar_len    (rd_cache.ar_len),
    .cache_r_valid   (rd_cache.r_valid),
    .cache_r_last    (rd_cache.r_last),
    .dec_room        (u_ingress.dec_ready),
    .client_aw_valid ({wr_spec.aw_valid, wr_dec.aw_valid, wr_vec.aw_valid, wr_tile.aw_valid}),
    .client_aw_ready ({wr_spec.aw_ready, wr_dec.aw_ready, wr_vec.aw_ready, wr_tile.aw_ready}),
    .client_w_valid  ({wr_spec.w_valid, wr_dec.w_valid, wr_vec.w_valid, wr_tile.w_valid}),
    .client_w_ready  ({wr_spec.w_ready, wr_dec.w_ready, wr_vec.w_ready, wr_tile.w_ready})
);
