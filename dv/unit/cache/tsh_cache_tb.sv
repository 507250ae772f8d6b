module tsh_cache_tb
  import tsh_pkg::*;
  import tsh_cache_tb_pkg::*;
#(
    parameter int unsigned CACHE_KB = 64,
    parameter int unsigned MAX_OUTSTANDING_READS = 24
);

  localparam int READ_LIMIT = MAX_OUTSTANDING_READS - NONPIXEL_READ_IDS;
  localparam int STALL_LIMIT = 20000;
  localparam int MAX_ERRORS_SHOWN = 20;

  logic   clk = 1'b0;
  logic   rst_n;
  logic   ref_read_error;
  longint cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle++;

  tsh_ctx_if ctx ();
  tsh_rotate_if rotate ();
  tsh_cache_pin_if pin_luma ();
  tsh_cache_pin_if pin_chroma ();
  tsh_cache_read_if read_match ();
  tsh_cache_read_if read_mc ();
  tsh_cache_read_if read_chroma ();
  tsh_axi_rd_if fill ();

  tsh_cache #(
      .CACHE_KB(CACHE_KB),
      .MAX_OUTSTANDING_READS(MAX_OUTSTANDING_READS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx           (ctx),
      .rotate        (rotate),
      .pin_luma      (pin_luma),
      .pin_chroma    (pin_chroma),
      .read_match    (read_match),
      .read_mc       (read_mc),
      .read_chroma   (read_chroma),
      .fill          (fill),
      .ref_read_error(ref_read_error)
  );

  tsh_cache_fill_responder #(
      .MAX_OUTSTANDING_READS(MAX_OUTSTANDING_READS)
  ) responder (
      .clk  (clk),
      .rst_n(rst_n),
      .fill (fill)
  );

  // result

  string test_name;
  int errors = 0;
  string first_error = "";

  function automatic void fail(input string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= MAX_ERRORS_SHOWN) $display("error at clock %0d: %s", cycle, message);
  endfunction

  function automatic void testbench_fault(input string message);
    $display("FAIL %s: testbench fault: %s", test_name, message);
    $fatal(1, "testbench fault");
  endfunction

  // +TRACE_LINE=key prints every fill, lookup and read that touches one line
  int trace_key = -1;

  // frames and block numbers

  frame_t frames[$];
  error_range_t frame_errors[int][$];
  int current_frame = -1;
  int next_id = 0;
  int oldest_id = 0;
  bit abort = 1'b0;

  function automatic int add_frame(input longint base, input int width, input int height,
                                   input int unsigned key);
    frame_t frame;
    frame.base = base;
    frame.width = width;
    frame.height = height;
    frame.pitch_log2 = pitch_log2_of(width);
    frame.key = key;
    frames.push_back(frame);
    return frames.size() - 1;
  endfunction

  function automatic frame_t frame_now();
    return frames[current_frame];
  endfunction

  // per-frame state, cleared at rotation
  bit looked_up[int];
  bit delivered[int];
  bit errored[int];
  int fetches[int];
  int newest[int];
  int required[2][int];
  bit block_lines[int][int];
  int errored_count = 0;
  longint overflow_from = -1;
  longint ar_frozen_from = -1;

  // whole-run counters
  longint errored_lines_total = 0;
  longint errored_lines_seen = 0;
  longint errored_reads_total = 0;
  longint read_error_pulses = 0;
  longint fills_total = 0;
  longint six_beat_fills = 0;
  longint whole_tile_fills = 0;
  longint multi_tile_fills = 0;
  longint split_tile_fills = 0;
  longint fill_lines = 0;
  longint fill_beats = 0;
  longint reads_checked = 0;
  longint reads_errored = 0;
  longint data_compared = 0;
  longint lookups_done = 0;
  longint rotations = 0;
  longint last_progress = 0;
  longint last_fill_cycle = 0;
  int reads_in_flight_max = 0;
  int lines_in_flight_max = 0;

  function automatic void clear_frame_state();
    looked_up.delete();
    delivered.delete();
    errored.delete();
    fetches.delete();
    newest.delete();
    required[LUMA].delete();
    required[CHROMA].delete();
    block_lines.delete();
    errored_count  = 0;
    overflow_from  = -1;
    ar_frozen_from = -1;
  endfunction

  function automatic void progress();
    last_progress = cycle;
  endfunction

  // idle levels

  initial begin
    rst_n = 1'b0;
    ctx.start = 1'b0;
    ctx.input_error = 1'b0;
    ctx.full = 1'b0;
    ctx.start_tag = '0;
    ctx.next = '0;
    ctx.retire = 1'b0;
    ctx.retire_tag = '0;
    ctx.live = '1;
    for (int tag = 0; tag < CTX_DEPTH; tag++) ctx.ctx[tag] = '0;
    rotate.request = 1'b0;
    rotate.tag = '0;
    rotate.first_seq = '0;
    rotate.oldest = '0;
    pin_luma.valid = 1'b0;
    pin_luma.seq = '0;
    pin_luma.x = '0;
    pin_luma.y = '0;
    pin_luma.width = '0;
    pin_luma.height = '0;
    pin_chroma.valid = 1'b0;
    pin_chroma.seq = '0;
    pin_chroma.x = '0;
    pin_chroma.y = '0;
    pin_chroma.width = '0;
    pin_chroma.height = '0;
    read_match.req_valid = 1'b0;
    read_match.req_seq = '0;
    read_match.req_x = '0;
    read_match.req_y = '0;
    read_mc.req_valid = 1'b0;
    read_mc.req_seq = '0;
    read_mc.req_x = '0;
    read_mc.req_y = '0;
    read_chroma.req_valid = 1'b0;
    read_chroma.req_seq = '0;
    read_chroma.req_x = '0;
    read_chroma.req_y = '0;
  end

  // rotation

  int rotation_first = -1;
  bit rotation_waiting = 1'b0;
  bit done_seen_last = 1'b0;
  int fills_at_request = 0;

  task automatic rotate_to(input int frame_index);
    ctx_tag_t   tag;
    frame_ctx_t context_value;
    tag = ctx_tag_t'(frame_index % CTX_DEPTH);
    context_value = '0;
    context_value.number = 16'(frame_index);
    context_value.en = 1'b1;
    context_value.width = dim_t'(frames[frame_index].width);
    context_value.height = dim_t'(frames[frame_index].height);
    context_value.tile_pitch_log2 = 4'(frames[frame_index].pitch_log2);
    context_value.ref_rd_base = addr_t'(frames[frame_index].base);
    context_value.ref_rd_index = 2'(frame_index % REF_BUFFERS);
    ctx.ctx[tag] <= context_value;
    @(posedge clk);
    rotate.request <= 1'b1;
    rotate.tag <= tag;
    rotate.first_seq <= block_seq_t'(next_id);
    rotation_first   = next_id;
    rotation_waiting = 1'b1;
    fills_at_request = responder.outstanding() + int'(fill.ar_valid);
    do begin
      @(posedge clk);
      if (abort) return;
    end while (!rotate.done);
    rotate.request <= 1'b0;
    rotation_waiting = 1'b0;
    if (oldest_id != rotation_first) begin
      fail(
          $sformatf(
          "rotation done while block %0d was the oldest, first block %0d", oldest_id, rotation_first
          ));
    end
    if (responder.outstanding() != 0 || fill.ar_valid) begin
      fail($sformatf(
           "rotation done with %0d fills outstanding", responder.outstanding() + int'(fill.ar_valid)
           ));
    end
    current_frame = frame_index;
    clear_frame_state();
    responder.errors.delete();
    if (frame_errors.exists(frame_index)) responder.errors = frame_errors[frame_index];
    rotations++;
    progress();
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (rotate.done && !rotate.request) fail("rotation done without a request");
      if (rotate.done && done_seen_last) fail("rotation done held for two clocks");
      done_seen_last <= rotate.done;
    end else begin
      done_seen_last <= 1'b0;
    end
  end

  // error table level and error pulses
  always @(posedge clk) begin
    if (rst_n && current_frame >= 0) begin
      if (rotate.error_table_full && errored_count < 16 && !rotation_waiting) begin
        fail($sformatf("error_table_full with %0d errored lines in the frame", errored_count));
      end
      if (!rotate.error_table_full && overflow_from >= 0 && cycle > overflow_from + 2) begin
        fail("error_table_full low after the error table overflowed");
      end
      if (ref_read_error) begin
        read_error_pulses++;
        if (read_error_pulses > errored_lines_seen) begin
          fail($sformatf(
               "ref_read_error pulse %0d with %0d errored lines seen",
               read_error_pulses,
               errored_lines_seen
               ));
        end
      end
    end
  end

  // fill monitor

  typedef struct {
    int key;
    int lines;
    int len;
    int beats;
    bit errors[MAX_READ_LINES];
  } fill_t;

  fill_t tags_busy[int];
  bit in_flight[int];
  logic ar_waiting = 1'b0;
  addr_t ar_addr_held;
  axi_len_t ar_len_held;
  rd_tag_t ar_tag_held;

  function automatic void accept_fill();
    frame_t frame;
    fill_t entry;
    int group;
    int tx;
    int ty;
    int beat;
    int len;
    if (current_frame < 0) begin
      fail($sformatf("fill at 0x%0h before the first rotation", fill.ar_addr));
      return;
    end
    frame = frame_now();
    len   = int'(fill.ar_len);
    if (!decode_address(
            frame, longint'(fill.ar_addr), group, tx, ty, beat
        ) || beat % LINE_BEATS != 0 || beat >= TILE_BEATS || (len + 1) % LINE_BEATS != 0 ||
            (len + 1) / LINE_BEATS > MAX_READ_LINES || 2 * (tx % TILE_PAGE_TILES) +
            beat / LINE_BEATS + (len + 1) / LINE_BEATS > 2 * TILE_PAGE_TILES) begin
      fail($sformatf(
           "fill at 0x%0h with ar_len %0d is not a line of the frame at 0x%0h",
           fill.ar_addr,
           len,
           frame.base
           ));
      return;
    end
    if (ar_frozen_from >= 0 && cycle > ar_frozen_from) begin
      fail($sformatf("fill at 0x%0h after the error table overflowed", fill.ar_addr));
    end
    entry.key   = line_key(group, 2 * ty + beat / LINE_BEATS, tx);
    entry.lines = (len + 1) / LINE_BEATS;
    entry.len   = len;
    entry.beats = 0;
    foreach (entry.errors[index]) entry.errors[index] = 1'b0;
    if (tags_busy.exists(int'(fill.ar_tag))) begin
      fail($sformatf("ar_tag %0d reused while its read is outstanding", fill.ar_tag));
    end
    for (int index = 0; index < entry.lines; index++) begin
      int key;
      key = run_key(entry.key, index);
      if (!looked_up.exists(key))
        fail($sformatf("fill of %s, which no lookup named", key_name(key)));
      if (in_flight.exists(key))
        fail($sformatf("second fill of %s while one is outstanding", key_name(key)));
      in_flight[key] = 1'b1;
      fetches[key]   = fetches.exists(key) ? fetches[key] + 1 : 1;
    end
    tags_busy[int'(fill.ar_tag)] = entry;
    last_fill_cycle = cycle;
    for (int index = 0; index < entry.lines; index++) begin
      if (trace_key == run_key(entry.key, index)) begin
        $display("trace %0d: fill tag %0d addr 0x%0h len %0d, %s", cycle, fill.ar_tag,
                 fill.ar_addr, len, key_name(entry.key));
      end
    end
    fills_total++;
    fill_lines += entry.lines;
    if (len == 5) six_beat_fills++;
    if (entry.lines > 2) multi_tile_fills++;
    if (entry.lines >= 2 && (entry.lines > 2 || beat == 0)) whole_tile_fills++;
    if (beat != 0 || entry.lines % 2 != 0) split_tile_fills++;
  endfunction

  function automatic void accept_beat();
    fill_t entry;
    int index;
    if (!tags_busy.exists(int'(fill.r_tag))) begin
      fail($sformatf("R beat for tag %0d with no read outstanding", fill.r_tag));
      return;
    end
    entry = tags_busy[int'(fill.r_tag)];
    index = entry.beats / LINE_BEATS;
    if (index >= entry.lines) begin
      fail($sformatf(
           "R beat %0d of tag %0d past its %0d lines", entry.beats, fill.r_tag, entry.lines));
      return;
    end
    if (fill.r_resp != AXI_RESP_OKAY) begin
      if (!entry.errors[index]) errored_lines_seen++;
      entry.errors[index] = 1'b1;
    end
    entry.beats++;
    fill_beats++;
    tags_busy[int'(fill.r_tag)] = entry;

    // a line is complete with its own third beat, which for the upper half is before RLAST
    if (entry.beats % LINE_BEATS == 0) begin
      int key;
      bit line_error;
      key = run_key(entry.key, entry.beats / LINE_BEATS - 1);
      line_error = entry.errors[entry.beats/LINE_BEATS-1];
      delivered[key] = 1'b1;
      in_flight.delete(key);
      if (key == trace_key) $display("trace %0d: last beat, error %0d", cycle, line_error);
      if (line_error) begin
        errored_lines_total++;
        if (!errored.exists(key)) errored_count++;
        errored[key] = 1'b1;
      end
    end
    if (!fill.r_last) return;
    if (entry.beats != entry.len + 1) testbench_fault("responder burst length");
    if (entry.errors.or() != 0) errored_reads_total++;
    tags_busy.delete(int'(fill.r_tag));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      tags_busy.delete();
      in_flight.delete();
    end else begin
      int lines;
      if (ar_waiting && !(fill.ar_valid && fill.ar_addr == ar_addr_held &&
                          fill.ar_len == ar_len_held && fill.ar_tag == ar_tag_held)) begin
        fail("fill request changed or dropped before ar_ready");
      end
      if (fill.ar_valid && fill.ar_ready) begin
        accept_fill();
        progress();
      end
      if (fill.r_valid) begin
        accept_beat();
        progress();
      end
      ar_waiting   <= fill.ar_valid && !fill.ar_ready;
      ar_addr_held <= fill.ar_addr;
      ar_len_held  <= fill.ar_len;
      ar_tag_held  <= fill.ar_tag;
      if (tags_busy.size() > reads_in_flight_max) reads_in_flight_max = tags_busy.size();
      lines = 0;
      foreach (tags_busy[tag]) lines += tags_busy[tag].lines;
      if (fill.ar_valid && !fill.ar_ready) lines += (int'(fill.ar_len) + 1) / LINE_BEATS;
      if (lines > lines_in_flight_max) lines_in_flight_max = lines;
    end
  end

  // lookups

  longint lookup_stall_clocks[2] = '{0, 0};
  longint lookup_busy_clocks [2] = '{0, 0};

  function automatic void mark_required(input int group, input int id, input int key);
    int set;
    set = key_set(key, CACHE_KB);
    if (errored.exists(key)) return;
    if (!newest.exists(key) || newest[key] < oldest_id) begin
      required[group][set] = required[group].exists(set) ? required[group][set] + 1 : 1;
      if (required[group][set] > group_ways(group, CACHE_KB) && errored_count <= 16) begin
        fail($sformatf(
             "lookup of block %0d completed with %0d pinned lines in %s set %0d of %0d ways",
             id,
             required[group][set],
             group == LUMA ? "luma" : "chroma",
             set,
             group_ways(
                 group, CACHE_KB
             )
             ));
      end
    end
    if (!newest.exists(key) || newest[key] < id) newest[key] = id;
  endfunction

  function automatic void release_block(input int id);
    if (!block_lines.exists(id)) return;
    foreach (block_lines[id][key]) begin
      if (newest.exists(key) && newest[key] == id) begin
        int group;
        int set;
        group = key_group(key);
        set   = key_set(key, CACHE_KB);
        if (required[group].exists(set)) required[group][set]--;
      end
    end
  endfunction

  // One driver per pin interface takes lookups from its queue, so that queued lookups go out
  // on consecutive clocks.
  typedef struct {
    int id;
    region_t region;
  } lookup_request_t;

  lookup_request_t lookup_queue[2][$];
  longint lookups_posted[2] = '{0, 0};
  longint lookups_completed[2] = '{0, 0};

  function automatic longint lookup_post(input int group, input int id, input region_t region);
    lookup_request_t request;
    if (region.width < 1 || region.width > 127 || region.height < 1 || region.height > 31) begin
      testbench_fault($sformatf("lookup %0d x %0d", region.width, region.height));
    end
    if (id < oldest_id || id - oldest_id >= 128)
      testbench_fault($sformatf("lookup of block %0d", id));
    request.id = id;
    request.region = region;
    lookup_queue[group].push_back(request);
    lookups_posted[group]++;
    return lookups_posted[group];
  endfunction

  task automatic lookup_wait(input int group, input longint ticket);
    while (!abort && lookups_completed[group] < ticket) @(posedge clk);
  endtask

  task automatic lookup(input int group, input int id, input region_t region);
    lookup_wait(group, lookup_post(group, id, region));
  endtask

  function automatic void lookup_done(input int group, input lookup_request_t request);
    int lines[$];
    region_lines(group, frame_now(), request.region, lines);
    foreach (lines[k]) begin
      if (lines[k] == trace_key) $display("trace %0d: lookup of block %0d done", cycle, request.id);
      mark_required(group, request.id, lines[k]);
      block_lines[request.id][lines[k]] = 1'b1;
    end
    lookups_completed[group]++;
    lookups_done++;
    progress();
  endfunction

  function automatic void lookup_present(input int group, input lookup_request_t request);
    int lines[$];
    region_lines(group, frame_now(), request.region, lines);
    foreach (lines[k]) begin
      looked_up[lines[k]] = 1'b1;
      if (lines[k] == trace_key) begin
        $display("trace %0d: lookup of block %0d at (%0d, %0d) %0d x %0d", cycle, request.id,
                 request.region.x, request.region.y, request.region.width, request.region.height);
      end
    end
  endfunction

  lookup_request_t lookup_active[2];
  bit lookup_busy[2] = '{1'b0, 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_busy[LUMA] = 1'b0;
      pin_luma.valid <= 1'b0;
    end else begin
      if (lookup_busy[LUMA]) begin
        lookup_busy_clocks[LUMA]++;
        if (pin_luma.ready) begin
          lookup_done(LUMA, lookup_active[LUMA]);
          lookup_busy[LUMA] = 1'b0;
        end else begin
          lookup_stall_clocks[LUMA]++;
        end
      end
      if (!lookup_busy[LUMA] && lookup_queue[LUMA].size() != 0) begin
        lookup_active[LUMA] = lookup_queue[LUMA].pop_front();
        lookup_present(LUMA, lookup_active[LUMA]);
        lookup_busy[LUMA] = 1'b1;
        pin_luma.valid <= 1'b1;
        pin_luma.seq <= block_seq_t'(lookup_active[LUMA].id);
        pin_luma.x <= coord_t'(lookup_active[LUMA].region.x);
        pin_luma.y <= coord_t'(lookup_active[LUMA].region.y);
        pin_luma.width <= 7'(lookup_active[LUMA].region.width);
        pin_luma.height <= 5'(lookup_active[LUMA].region.height);
      end else if (!lookup_busy[LUMA]) begin
        pin_luma.valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_busy[CHROMA] = 1'b0;
      pin_chroma.valid <= 1'b0;
    end else begin
      if (lookup_busy[CHROMA]) begin
        lookup_busy_clocks[CHROMA]++;
        if (pin_chroma.ready) begin
          lookup_done(CHROMA, lookup_active[CHROMA]);
          lookup_busy[CHROMA] = 1'b0;
        end else begin
          lookup_stall_clocks[CHROMA]++;
        end
      end
      if (!lookup_busy[CHROMA] && lookup_queue[CHROMA].size() != 0) begin
        lookup_active[CHROMA] = lookup_queue[CHROMA].pop_front();
        lookup_present(CHROMA, lookup_active[CHROMA]);
        lookup_busy[CHROMA] = 1'b1;
        pin_chroma.valid <= 1'b1;
        pin_chroma.seq <= block_seq_t'(lookup_active[CHROMA].id);
        pin_chroma.x <= coord_t'(lookup_active[CHROMA].region.x);
        pin_chroma.y <= coord_t'(lookup_active[CHROMA].region.y);
        pin_chroma.width <= 7'(lookup_active[CHROMA].region.width);
        pin_chroma.height <= 5'(lookup_active[CHROMA].region.height);
      end else if (!lookup_busy[CHROMA]) begin
        pin_chroma.valid <= 1'b0;
      end
    end
  end

  // reads

  typedef struct {
    int id;
    int port;
    int x;
    int y;
    int frame;
    longint accept_cycle;
  } pending_t;

  pending_t pending[PORTS][$];
  int reads_open[int];
  int reads_issued[int];
  longint port_reads[PORTS] = '{0, 0, 0};
  longint port_stalls[PORTS] = '{0, 0, 0};

  function automatic bit port_ready(input int port);
    case (port)
      PORT_MATCH: return read_match.req_ready;
      PORT_MC: return read_mc.req_ready;
      default: return read_chroma.req_ready;
    endcase
  endfunction

  function automatic bit covered(input int group, input int id, input int x, input int y);
    int lines[$];
    read_lines(group, frame_now(), x, y, lines);
    foreach (lines[k])
    if (!block_lines.exists(id) || !block_lines[id].exists(lines[k])) return 1'b0;
    return 1'b1;
  endfunction

  // Reads are queued two deep per port, so a caller that keeps the queue filled gets a read
  // on every clock.
  typedef struct {
    int id;
    int x;
    int y;
  } read_request_t;

  read_request_t read_queue[PORTS][$];
  read_request_t read_active[PORTS];
  bit read_busy[PORTS] = '{1'b0, 1'b0, 1'b0};
  longint reads_posted = 0;
  longint responses_taken = 0;

  function automatic void read_post(input int port, input int id, input int x, input int y);
    read_request_t request;
    if (!covered(port_group(port), id, x, y)) begin
      testbench_fault($sformatf("read of block %0d at (%0d, %0d) outside its lookups", id, x, y));
    end
    if (id < oldest_id) testbench_fault($sformatf("read of retired block %0d", id));
    request.id = id;
    request.x  = x;
    request.y  = y;
    read_queue[port].push_back(request);
    reads_open[id] = reads_open.exists(id) ? reads_open[id] + 1 : 1;
    reads_posted++;
  endfunction

  task automatic read(input int port, input int id, input int x, input int y);
    while (!abort && read_queue[port].size() >= 2) @(posedge clk);
    if (!abort) read_post(port, id, x, y);
  endtask

  function automatic void read_accepted(input int port);
    pending_t entry;
    entry.id = read_active[port].id;
    entry.port = port;
    entry.x = read_active[port].x;
    entry.y = read_active[port].y;
    entry.frame = current_frame;
    entry.accept_cycle = cycle;
    pending[port].push_back(entry);
    reads_issued[entry.id] = reads_issued.exists(entry.id) ? reads_issued[entry.id] + 1 : 1;
    port_reads[port]++;
    progress();
  endfunction

  // drives one read port from its queue, for the next clock
  function automatic void read_step(input int port);
    if (read_busy[port]) begin
      if (port_ready(port)) begin
        read_accepted(port);
        read_busy[port] = 1'b0;
      end else begin
        port_stalls[port]++;
      end
    end
    if (!read_busy[port] && read_queue[port].size() != 0) begin
      read_active[port] = read_queue[port].pop_front();
      read_busy[port]   = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy = '{1'b0, 1'b0, 1'b0};
      read_match.req_valid <= 1'b0;
      read_mc.req_valid <= 1'b0;
      read_chroma.req_valid <= 1'b0;
    end else begin
      for (int port = 0; port < PORTS; port++) read_step(port);
      read_match.req_valid <= read_busy[PORT_MATCH];
      read_match.req_seq <= block_seq_t'(read_active[PORT_MATCH].id);
      read_match.req_x <= coord_t'(read_active[PORT_MATCH].x);
      read_match.req_y <= coord_t'(read_active[PORT_MATCH].y);
      read_mc.req_valid <= read_busy[PORT_MC];
      read_mc.req_seq <= block_seq_t'(read_active[PORT_MC].id);
      read_mc.req_x <= coord_t'(read_active[PORT_MC].x);
      read_mc.req_y <= coord_t'(read_active[PORT_MC].y);
      read_chroma.req_valid <= read_busy[PORT_CHROMA];
      read_chroma.req_seq <= block_seq_t'(read_active[PORT_CHROMA].id);
      read_chroma.req_x <= coord_t'(read_active[PORT_CHROMA].x);
      read_chroma.req_y <= coord_t'(read_active[PORT_CHROMA].y);
    end
  end

  function automatic void check_response(input pending_t entry, input logic [REGION_BITS-1:0] data,
                                         input logic error);
    int group;
    int lines[$];
    bit expect_error;
    bit unfetched;
    string where;
    logic [REGION_BITS-1:0] expected;
    group = port_group(entry.port);
    where = $sformatf(
        "%s read of block %0d at (%0d, %0d)",
        entry.port == PORT_MATCH ? "match" : entry.port == PORT_MC ? "mc" : "chroma",
        entry.id,
        entry.x,
        entry.y
    );
    read_lines(group, frames[entry.frame], entry.x, entry.y, lines);
    foreach (lines[k])
    if (lines[k] == trace_key) $display("trace %0d: %s, error %0d", cycle, where, error);
    expect_error = 1'b0;
    unfetched = 1'b0;
    foreach (lines[k]) begin
      if (errored.exists(lines[k])) expect_error = 1'b1;
      if (!delivered.exists(lines[k])) unfetched = 1'b1;
    end
    if (overflow_from >= 0 && entry.accept_cycle > overflow_from) expect_error = 1'b1;
    reads_checked++;
    if (error) reads_errored++;
    if (error != expect_error) begin
      if (!(error && errored_count > 16)) begin
        fail($sformatf("%s has rsp_error %0d, expected %0d", where, error, expect_error));
      end
      return;
    end
    if (error) return;
    if (unfetched) begin
      foreach (lines[k]) begin
        if (!delivered.exists(lines[k])) begin
          fail($sformatf(
               "%s returned clean data of %s, which was not filled in this frame",
               where,
               key_name(
                   lines[k]
               )
               ));
          break;
        end
      end
    end
    expected = expected_read(frames[entry.frame], group, entry.x, entry.y);
    data_compared++;
    if (data !== expected) begin
      int wrong;
      int column_lo;
      int column_hi;
      int row_lo;
      int row_hi;
      int first;
      wrong = 0;
      first = -1;
      column_lo = REGION_WIDTH;
      column_hi = -1;
      row_lo = REGION_HEIGHT;
      row_hi = -1;
      for (int index = 0; index < REGION_WIDTH * REGION_HEIGHT; index++) begin
        if (data[SAMPLE_BITS*index+:SAMPLE_BITS] !== expected[SAMPLE_BITS*index+:SAMPLE_BITS]) begin
          wrong++;
          if (first < 0) first = index;
          if (index % REGION_WIDTH < column_lo) column_lo = index % REGION_WIDTH;
          if (index % REGION_WIDTH > column_hi) column_hi = index % REGION_WIDTH;
          if (index / REGION_WIDTH < row_lo) row_lo = index / REGION_WIDTH;
          if (index / REGION_WIDTH > row_hi) row_hi = index / REGION_WIDTH;
        end
      end
      fail($sformatf(
           "%s: %0d samples wrong in columns %0d to %0d, rows %0d to %0d, first (%0d, %0d) is 0x%03h, expected 0x%03h",
           where,
           wrong,
           column_lo,
           column_hi,
           row_lo,
           row_hi,
           first % REGION_WIDTH,
           first / REGION_WIDTH,
           data[SAMPLE_BITS*first+:SAMPLE_BITS],
           expected[SAMPLE_BITS*first+:SAMPLE_BITS]
           ));
    end
  endfunction

  function automatic void take_response(input int port, input logic [REGION_BITS-1:0] data,
                                        input logic error);
    pending_t entry;
    if (pending[port].size() == 0) begin
      fail($sformatf("response on read port %0d without a request", port));
      return;
    end
    entry = pending[port].pop_front();
    if (entry.accept_cycle >= cycle) fail("read response in the clock of its request");
    check_response(entry, data, error);
    reads_open[entry.id]--;
    responses_taken++;
    progress();
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (read_match.rsp_valid)
        take_response(PORT_MATCH, read_match.rsp_data, read_match.rsp_error);
      if (read_mc.rsp_valid) take_response(PORT_MC, read_mc.rsp_data, read_mc.rsp_error);
      if (read_chroma.rsp_valid) begin
        take_response(PORT_CHROMA, read_chroma.rsp_data, read_chroma.rsp_error);
      end
    end
  end

  // retirement

  task automatic retire_to(input int id);
    while (oldest_id < id) begin
      int step;
      step = (id - oldest_id > 4) ? 4 : id - oldest_id;
      for (int k = oldest_id; k < oldest_id + step; k++) begin
        if (reads_open.exists(k) && reads_open[k] != 0) begin
          testbench_fault($sformatf("retiring block %0d with reads open", k));
        end
        release_block(k);
        block_lines.delete(k);
        reads_open.delete(k);
        reads_issued.delete(k);
      end
      oldest_id += step;
      rotate.oldest <= block_seq_t'(oldest_id);
      progress();
      @(posedge clk);
    end
  endtask

  function automatic bit reads_answered(input int first, input int last);
    for (int id = first; id <= last; id++)
    if (reads_open.exists(id) && reads_open[id] != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_reads();
    while (!abort && responses_taken != reads_posted) @(posedge clk);
  endtask

  // A read can stay open in the cache for up to 32 clocks before it is requested.
  task automatic wait_fills();
    wait_clocks(OPEN_READ_CLOCKS + 4);
    while (responder.outstanding() != 0 || fill.ar_valid || tags_busy.size() != 0) @(posedge clk);
  endtask

  task automatic wait_clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_cache(input int first_id);
    rst_n <= 1'b0;
    rotate.request <= 1'b0;
    repeat (8) @(posedge clk);
    next_id   = first_id;
    oldest_id = first_id;
    rotate.oldest <= block_seq_t'(first_id);
    current_frame = -1;
    clear_frame_state();
    for (int port = 0; port < PORTS; port++) begin
      pending[port].delete();
      read_queue[port].delete();
    end
    lookup_queue[LUMA].delete();
    lookup_queue[CHROMA].delete();
    lookups_completed = lookups_posted;
    responses_taken   = reads_posted;
    reads_open.delete();
    reads_issued.delete();
    tags_busy.delete();
    in_flight.delete();
    rotation_waiting = 1'b0;
    errored_lines_total = 0;
    errored_lines_seen = 0;
    errored_reads_total = 0;
    read_error_pulses = 0;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  `include "tsh_cache_engine.svh"

  // watchdog

  longint timeout_cycles = 3_000_000;

  // position of the blocks in flight
  function automatic void dump_blocks();
    foreach (plan[k]) begin
      if (plan[k].id >= oldest_id && plan[k].id < oldest_id + 4) begin
        $display("block %0d at (%0d, %0d) in frame %0d: luma %0d, chroma %0d, %0d reads",
                 plan[k].id, plan[k].x0, plan[k].y0, plan[k].frame, plan[k].luma_done,
                 plan[k].chroma_done, plan[k].reads.size());
      end
    end
  endfunction

  // what a stalled lookup waits for, as far as the testbench can tell
  function automatic void dump_lookup(input int group);
    int lines[$];
    lookup_request_t request;
    if (!lookup_busy[group]) return;
    request = lookup_active[group];
    region_lines(group, frame_now(), request.region, lines);
    $display(
        "%s lookup of block %0d at (%0d, %0d) %0d x %0d waits, oldest block %0d, last fill request at clock %0d:",
        group == LUMA ? "luma" : "chroma", request.id, request.region.x, request.region.y,
        request.region.width, request.region.height, oldest_id, last_fill_cycle);
    foreach (lines[k]) begin
      int set;
      set = key_set(lines[k], CACHE_KB);
      $display("  %s in set %0d: %0d of %0d ways pinned, line %s", key_name(lines[k]), set,
               required[group].exists(set) ? required[group][set] : 0, group_ways(group, CACHE_KB),
               delivered.exists(lines[k]) ? "filled before" : "never filled");
    end
  endfunction

  always @(posedge clk) begin
    if (cycle > timeout_cycles) begin
      $display("FAIL %s: time-out after %0d clocks", test_name, cycle);
      $fatal(1, "time-out");
    end
    if (rst_n && cycle - last_progress > STALL_LIMIT) begin
      $display(
          "FAIL %s: no progress for %0d clocks (oldest block %0d, reads pending %0d %0d %0d, %0d fills outstanding, lookups valid %0d %0d)",
          test_name, STALL_LIMIT, oldest_id, pending[PORT_MATCH].size(), pending[PORT_MC].size(),
          pending[PORT_CHROMA].size(), responder.outstanding(), pin_luma.valid, pin_chroma.valid);
      dump_lookup(LUMA);
      dump_lookup(CHROMA);
      dump_blocks();
      $fatal(1, "hang");
    end
  end

  `include "tsh_cache_tests.svh"

  initial begin
    longint seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("TIMEOUT_CYCLES=%d", timeout_cycles));
    void'($value$plusargs("TRACE_LINE=%d", trace_key));
    seed_random(seed);
    $display("cache test %s, CACHE_KB %0d, MAX_OUTSTANDING_READS %0d, seed %0d", test_name,
             CACHE_KB, MAX_OUTSTANDING_READS, seed);
    reset_cache(random_range(0, 255));
    $display("first block %0d", next_id);
    run_test(test_name);
    wait_reads();
    wait_fills();
    wait_clocks(16);
    finish_test();
  end

endmodule
