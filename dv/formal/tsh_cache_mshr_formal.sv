module tsh_cache_mshr_formal
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING_READS = 8
) (
    input logic clk,
    input logic rst_n,

    input addr_t                       base,
    input logic  [TILE_PITCH_BITS-1:0] pitch_log2,

    input logic       luma_want,
    input logic       chroma_want,
    input logic       luma_alloc,
    input logic       luma_alloc_pair,
    input line_t      luma_alloc_line,
    input set_index_t luma_alloc_set,
    input way_index_t luma_alloc_way,
    input set_index_t luma_partner_set,
    input way_index_t luma_partner_way,
    input logic       chroma_alloc,
    input logic       chroma_alloc_pair,
    input line_t      chroma_alloc_line,
    input set_index_t chroma_alloc_set,
    input way_index_t chroma_alloc_way,
    input set_index_t chroma_partner_set,
    input way_index_t chroma_partner_way,

    input logic            ar_ready,
    input logic            r_valid,
    input axi_data_t       r_data,
    input logic      [1:0] r_resp,
    input logic            r_last,
    input rd_tag_t         r_tag,

    input logic        luma_drain,
    input mshr_index_t luma_drain_mshr,
    input logic        luma_drain_pair,
    input logic        chroma_drain,
    input mshr_index_t chroma_drain_mshr,
    input logic        chroma_drain_pair,

    input logic       watch_chroma_in,
    input set_index_t watch_set_in,
    input way_index_t watch_way_in
);

  localparam int unsigned MSHRS = MAX_OUTSTANDING_READS;
  localparam int unsigned READ_LIMIT = MAX_OUTSTANDING_READS - NONPIXEL_READ_IDS;
  localparam int unsigned LINES = (3 * MSHRS < 64) ? 3 * MSHRS : 64;
  localparam int unsigned LINE_INDEX_BITS = $clog2(LINES);
  localparam int unsigned READ_INDEX_BITS = $clog2(MSHRS);
  localparam int unsigned RUN_BITS = $clog2(REF_READ_LINES + 1);
  localparam int unsigned BEAT_BITS = $clog2(AXI_MAX_READ_BURST + 1);

  typedef logic [LINE_INDEX_BITS-1:0] line_index_t;
  typedef logic [READ_INDEX_BITS-1:0] read_index_t;
  typedef logic [RUN_BITS-1:0] run_t;
  typedef logic [$clog2(REF_READ_LINES)-1:0] slot_t;

  // reset in the first clock
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  tsh_axi_rd_if fill ();

  assign fill.ar_ready = ar_ready;
  assign fill.r_valid  = r_valid;
  assign fill.r_data   = r_data;
  assign fill.r_resp   = r_resp;
  assign fill.r_last   = r_last;
  assign fill.r_tag    = r_tag;

  logic        luma_grant;
  logic        chroma_grant;
  logic        mshr_one;
  logic        mshr_two;
  logic        luma_push;
  logic        chroma_push;
  fill_row_t   push_row;
  completion_t luma_complete;
  completion_t chroma_complete;
  logic        idle;

  tsh_cache_mshr #(
      .MSHRS     (MSHRS),
      .READ_LIMIT(READ_LIMIT)
  ) u_mshr (
      .clk               (clk),
      .rst_n             (rst_n),
      .base              (base),
      .pitch_log2        (pitch_log2),
      .luma_want         (luma_want),
      .chroma_want       (chroma_want),
      .luma_grant        (luma_grant),
      .chroma_grant      (chroma_grant),
      .mshr_one          (mshr_one),
      .mshr_two          (mshr_two),
      .luma_alloc        (luma_alloc),
      .luma_alloc_pair   (luma_alloc_pair),
      .luma_alloc_line   (luma_alloc_line),
      .luma_alloc_set    (luma_alloc_set),
      .luma_alloc_way    (luma_alloc_way),
      .luma_partner_set  (luma_partner_set),
      .luma_partner_way  (luma_partner_way),
      .chroma_alloc      (chroma_alloc),
      .chroma_alloc_pair (chroma_alloc_pair),
      .chroma_alloc_line (chroma_alloc_line),
      .chroma_alloc_set  (chroma_alloc_set),
      .chroma_alloc_way  (chroma_alloc_way),
      .chroma_partner_set(chroma_partner_set),
      .chroma_partner_way(chroma_partner_way),
      .fill              (fill),
      .luma_push         (luma_push),
      .chroma_push       (chroma_push),
      .push_row          (push_row),
      .luma_drain        (luma_drain),
      .luma_drain_mshr   (luma_drain_mshr),
      .luma_drain_pair   (luma_drain_pair),
      .chroma_drain      (chroma_drain),
      .chroma_drain_mshr (chroma_drain_mshr),
      .chroma_drain_pair (chroma_drain_pair),
      .luma_complete     (luma_complete),
      .chroma_complete   (chroma_complete),
      .idle              (idle)
  );

  // named registers of the unit
  logic                         issue_valid;
  logic                         issue_chroma;
  logic                         issue_pair;
  line_index_t                  issue_first;
  line_index_t                  issue_last;
  read_index_t [      1:0]      open_read;
  logic        [MSHRS-1:0]      read_busy;
  logic        [MSHRS-1:0]      read_issued;
  line_index_t [MSHRS-1:0]      read_current;
  logic        [MSHRS-1:0][1:0] read_phase;
  logic        [LINES-1:0]      line_busy;
  line_index_t [LINES-1:0]      line_next;
  logic        [LINES-1:0]      line_chroma;
  set_index_t  [LINES-1:0]      line_set;
  way_index_t  [LINES-1:0]      line_way;

  assign issue_valid  = u_mshr.issue_valid;
  assign issue_chroma = u_mshr.issue_chroma;
  assign issue_pair   = u_mshr.issue_pair;
  assign issue_first  = u_mshr.issue_first;
  assign issue_last   = u_mshr.issue_last;
  assign open_read    = u_mshr.open_read;
  assign read_busy    = u_mshr.read_busy;
  assign read_issued  = u_mshr.read_issued;
  assign read_current = u_mshr.read_current;
  assign read_phase   = u_mshr.read_phase;
  assign line_busy    = u_mshr.line_busy;
  assign line_next    = u_mshr.line_next;
  assign line_chroma  = u_mshr.line_chroma;
  assign line_set     = u_mshr.line_set;
  assign line_way     = u_mshr.line_way;

  // reference bookkeeping
  logic                                   ar_fire;
  logic        [LINES-1:0]                held;
  logic        [LINES-1:0]                issuing;
  logic        [LINES-1:0]                owned;
  read_index_t [LINES-1:0]                owner;
  logic        [LINES-1:0]                received;
  logic        [LINES-1:0]                expected_chroma;
  set_index_t  [LINES-1:0]                expected_set;
  way_index_t  [LINES-1:0]                expected_way;
  line_t       [LINES-1:0]                expected_address;
  logic        [LINES-1:0]                expected_errored;
  logic        [LINES-1:0][          1:0] pushed;
  logic        [LINES-1:0][          1:0] drained;
  slot_t       [LINES-1:0]                position;
  logic        [LINES-1:0]                next_found;
  line_index_t [LINES-1:0]                next_line;
  logic        [MSHRS-1:0]                read_open;
  logic        [MSHRS-1:0]                read_sent;
  logic        [MSHRS-1:0]                read_chroma;
  run_t        [MSHRS-1:0]                read_lines;
  run_t        [MSHRS-1:0]                read_done;
  logic        [MSHRS-1:0][          1:0] expected_phase;
  logic        [MSHRS-1:0][BEAT_BITS-1:0] beats_left;
  logic        [MSHRS-1:0]                head_found;
  line_index_t [MSHRS-1:0]                head_line;
  logic        [MSHRS-1:0]                tail_found;
  line_index_t [MSHRS-1:0]                tail_line;
  logic                                   join_valid;
  logic                                   join_group;
  read_index_t                            join_read;
  logic                                   join_new;
  run_t                                   join_lines;
  logic                                   beat_tag_known;
  read_index_t                            beat_read;
  logic                                   row_valid;
  line_index_t                            row_line;
  logic                                   row_pair;
  logic                                   luma_due;
  line_index_t                            luma_due_line;
  logic                                   chroma_due;
  line_index_t                            chroma_due_line;

  assign ar_fire = fill.ar_valid && fill.ar_ready;

  tsh_cache_mshr_ghost #(
      .MSHRS(MSHRS)
  ) u_ghost (
      .clk               (clk),
      .rst_n             (rst_n),
      .luma_alloc        (luma_alloc),
      .luma_alloc_pair   (luma_alloc_pair),
      .luma_alloc_line   (luma_alloc_line),
      .luma_alloc_set    (luma_alloc_set),
      .luma_alloc_way    (luma_alloc_way),
      .luma_partner_set  (luma_partner_set),
      .luma_partner_way  (luma_partner_way),
      .chroma_alloc      (chroma_alloc),
      .chroma_alloc_pair (chroma_alloc_pair),
      .chroma_alloc_line (chroma_alloc_line),
      .chroma_alloc_set  (chroma_alloc_set),
      .chroma_alloc_way  (chroma_alloc_way),
      .chroma_partner_set(chroma_partner_set),
      .chroma_partner_way(chroma_partner_way),
      .issue_valid       (issue_valid),
      .issue_chroma      (issue_chroma),
      .issue_pair        (issue_pair),
      .issue_first       (issue_first),
      .issue_last        (issue_last),
      .open_read         (open_read),
      .ar_fire           (ar_fire),
      .ar_len            (fill.ar_len),
      .ar_tag            (fill.ar_tag),
      .r_valid           (r_valid),
      .r_tag             (r_tag),
      .r_last            (r_last),
      .r_resp            (r_resp),
      .row_push          (luma_push || chroma_push),
      .row_push_mshr     (push_row.mshr),
      .row_push_pair     (push_row.pair),
      .luma_drain        (luma_drain),
      .luma_drain_mshr   (luma_drain_mshr),
      .luma_drain_pair   (luma_drain_pair),
      .chroma_drain      (chroma_drain),
      .chroma_drain_mshr (chroma_drain_mshr),
      .chroma_drain_pair (chroma_drain_pair),
      .held              (held),
      .issuing           (issuing),
      .owned             (owned),
      .owner             (owner),
      .received          (received),
      .line_chroma       (expected_chroma),
      .line_set          (expected_set),
      .line_way          (expected_way),
      .line_address      (expected_address),
      .line_errored      (expected_errored),
      .pushed            (pushed),
      .drained           (drained),
      .position          (position),
      .next_found        (next_found),
      .next_line         (next_line),
      .read_open         (read_open),
      .read_sent         (read_sent),
      .read_chroma       (read_chroma),
      .read_lines        (read_lines),
      .read_done         (read_done),
      .read_phase        (expected_phase),
      .beats_left        (beats_left),
      .head_found        (head_found),
      .head_line         (head_line),
      .tail_found        (tail_found),
      .tail_line         (tail_line),
      .join_valid        (join_valid),
      .join_group        (join_group),
      .join_read         (join_read),
      .join_new          (join_new),
      .join_lines        (join_lines),
      .beat_tag_known    (beat_tag_known),
      .beat_read         (beat_read),
      .row_valid         (row_valid),
      .row_line          (row_line),
      .row_pair          (row_pair),
      .luma_due          (luma_due),
      .luma_due_line     (luma_due_line),
      .chroma_due        (chroma_due),
      .chroma_due_line   (chroma_due_line)
  );

  // one cache line, chosen freely and then held
  logic       watch_chroma;
  set_index_t watch_set;
  way_index_t watch_way;
  logic       watch_pending;
  logic       watch_taken;
  logic       watch_completed;

  always_ff @(posedge clk) begin
    watch_chroma <= watch_chroma_in;
    watch_set    <= watch_set_in;
    watch_way    <= watch_way_in;
  end

  always_comb begin
    if (!first) begin
      assume (watch_chroma_in == watch_chroma && watch_set_in == watch_set &&
              watch_way_in == watch_way);
    end
  end

  assign watch_taken = (luma_alloc && !watch_chroma_in &&
      ((luma_alloc_set == watch_set_in && luma_alloc_way == watch_way_in) ||
       (luma_alloc_pair && luma_partner_set == watch_set_in &&
        luma_partner_way == watch_way_in))) ||
      (chroma_alloc && watch_chroma_in &&
      ((chroma_alloc_set == watch_set_in && chroma_alloc_way == watch_way_in) ||
       (chroma_alloc_pair && chroma_partner_set == watch_set_in &&
        chroma_partner_way == watch_way_in)));

  assign watch_completed = (luma_complete.valid && !watch_chroma &&
      luma_complete.set == watch_set && luma_complete.way == watch_way) ||
      (chroma_complete.valid && watch_chroma &&
      chroma_complete.set == watch_set && chroma_complete.way == watch_way);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_pending <= 1'b0;
    end else if (watch_taken) begin
      watch_pending <= 1'b1;
    end else if (watch_completed) begin
      watch_pending <= 1'b0;
    end
  end

  logic [LINES-1:0] watch_held;
  logic             watch_shared;

  always_comb begin
    watch_shared = 1'b0;
    for (int line = 0; line < LINES; line++) begin
      watch_held[line] = line_busy[line] && line_chroma[line] == watch_chroma &&
          line_set[line] == watch_set && line_way[line] == watch_way;
    end
    for (int line = 0; line < LINES; line++) begin
      for (int other = line + 1; other < LINES; other++) begin
        if (watch_held[line] && watch_held[other]) watch_shared = 1'b1;
      end
    end
  end

  // lookups allocate only what the MSHRs offer, and only lines not pending
  always_comb begin
    if (rst_n) begin
      assume (!luma_alloc || (luma_want && luma_grant && mshr_one));
      assume (!chroma_alloc || (chroma_want && chroma_grant && mshr_one));
      assume (!luma_alloc_pair || (luma_alloc && mshr_two));
      assume (!chroma_alloc_pair || (chroma_alloc && mshr_two));
      assume (!luma_alloc_pair || luma_alloc_set != luma_partner_set ||
              luma_alloc_way != luma_partner_way);
      assume (!chroma_alloc_pair || chroma_alloc_set != chroma_partner_set ||
              chroma_alloc_way != chroma_partner_way);
      assume (!(watch_taken && watch_pending));
    end
  end

  // beats only for reads in flight, RLAST on the last
  always_comb begin
    if (rst_n && r_valid) begin
      assume (beat_tag_known && beats_left[beat_read] != '0 &&
              r_last == (beats_left[beat_read] == BEAT_BITS'(1)));
    end
  end

  // the fill buffers drain each row they were given, once
  always_comb begin
    if (rst_n && luma_drain) begin
      assume (32'(luma_drain_mshr) < LINES &&
              pushed[line_index_t'(luma_drain_mshr)][luma_drain_pair] &&
              !drained[line_index_t'(luma_drain_mshr)][luma_drain_pair] &&
              !expected_chroma[line_index_t'(luma_drain_mshr)]);
    end
    if (rst_n && chroma_drain) begin
      assume (32'(chroma_drain_mshr) < LINES &&
              pushed[line_index_t'(chroma_drain_mshr)][chroma_drain_pair] &&
              !drained[line_index_t'(chroma_drain_mshr)][chroma_drain_pair] &&
              expected_chroma[line_index_t'(chroma_drain_mshr)]);
    end
  end

  // ownership
  for (genvar line = 0; line < LINES; line++) begin : g_line
    always_comb begin
      if (rst_n) begin
        ownership_1 : assert (line_busy[line] == (held[line] || issuing[line]));
        ownership_2 : assert (!owned[line] || (read_busy[owner[line]] && read_open[owner[line]]));
        ownership_3 :
        assert (!(owned[line] && next_found[line]) || line_next[line] == next_line[line]);
      end
    end
  end

  for (genvar read = 0; read < MSHRS; read++) begin : g_read
    always_comb begin
      if (rst_n) begin
        ownership_4 :
        assert (read_busy[read] == read_open[read] || (join_valid && join_new &&
                join_read == read_index_t'(read)));
        ownership_5 :
        assert (!(read_open[read] && head_found[read]) ||
                (read_current[read] == head_line[read] &&
                 read_phase[read] == expected_phase[read]));
        ownership_6 : assert (!read_sent[read] || head_found[read]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      watch_1 : assert (!watch_shared && |watch_held == watch_pending);
      watch_2 : assert (!watch_completed || watch_pending);
    end
  end

  // reads take a free MSHR or join an open read that has not been sent
  always_comb begin
    if (rst_n && join_valid) begin
      join_1 : assert (read_busy[join_read]);
      if (join_new) begin
        join_2 : assert (!read_open[join_read]);
      end else begin
        join_3 :
        assert (read_open[join_read] && !read_sent[join_read] &&
                read_chroma[join_read] == join_group &&
                read_lines[join_read] + join_lines <= run_t'(REF_READ_LINES));
      end
    end
  end

  // a read request covers exactly the lines of its MSHR
  always_comb begin
    if (rst_n && ar_fire) begin
      request_1 : assert (32'(fill.ar_tag) < MSHRS);
      request_2 :
      assert (read_open[read_index_t'(fill.ar_tag)] && !read_sent[read_index_t'(fill.ar_tag)] &&
              !read_issued[read_index_t'(fill.ar_tag)]);
      request_3 : assert (32'(fill.ar_len) + 1 == 3 * 32'(read_lines[read_index_t'(fill.ar_tag)]));
    end
  end

  // fill placement
  always_comb begin
    if (rst_n && r_valid) begin
      beat_1 : assert (read_busy[beat_read] && read_issued[beat_read]);
      beat_2 :
      assert (head_found[beat_read] && read_current[beat_read] == head_line[beat_read] &&
              read_phase[beat_read] == expected_phase[beat_read]);
      beat_3 :
      assert (!r_last || (expected_phase[beat_read] == 2'd2 &&
                          read_done[beat_read] + 1'b1 == read_lines[beat_read]));
    end
  end

  always_comb begin
    if (rst_n) begin
      row_1 : assert (luma_push == (row_valid && !expected_chroma[row_line]));
      row_2 : assert (chroma_push == (row_valid && expected_chroma[row_line]));
      if (row_valid) begin
        row_3 :
        assert (push_row.mshr == mshr_index_t'(row_line) && push_row.pair == row_pair &&
                push_row.set == expected_set[row_line] && push_row.way == expected_way[row_line] &&
                push_row.hr_odd == expected_address[row_line].hr[0] &&
                push_row.tc_odd == expected_address[row_line].tc[0]);
        row_4 : assert (!pushed[row_line][row_pair]);
      end
    end
  end

  // completions
  always_comb begin
    if (rst_n) begin
      completion_1 : assert (luma_complete.valid == luma_due);
      completion_2 : assert (chroma_complete.valid == chroma_due);
      if (luma_due) begin
        completion_3 :
        assert (luma_complete.set == expected_set[luma_due_line] &&
                luma_complete.way == expected_way[luma_due_line] &&
                luma_complete.line == expected_address[luma_due_line] &&
                luma_complete.errored == expected_errored[luma_due_line]);
      end
      if (chroma_due) begin
        completion_4 :
        assert (chroma_complete.set == expected_set[chroma_due_line] &&
                chroma_complete.way == expected_way[chroma_due_line] &&
                chroma_complete.line == expected_address[chroma_due_line] &&
                chroma_complete.errored == expected_errored[chroma_due_line]);
      end
    end
  end

  // invariants of the unit against the reference
  localparam int unsigned REQUEST_BITS = AXI_ADDR_BITS + AXI_LEN_BITS + RD_TAG_BITS;
  localparam int unsigned QUEUE_COUNT_BITS = $clog2(MSHRS + 1);

  logic        [                 1:0]                   open_valid;
  line_index_t [                 1:0]                   open_last;
  run_t        [                 1:0]                   open_lines;
  logic        [           MSHRS-1:0][REQUEST_BITS-1:0] queue_entry;
  read_index_t                                          queue_read;
  read_index_t                                          queue_write;
  logic        [QUEUE_COUNT_BITS-1:0]                   queue_count;
  logic                                                 queue_empty;
  logic                                                 queue_full;
  logic                                                 stage_valid;
  line_index_t                                          stage_line;
  logic        [                 1:0]                   stage_phase;
  logic        [           LINES-1:0][             1:0] line_written;
  logic        [           LINES-1:0]                   line_errored;
  line_t       [           LINES-1:0]                   line_address;

  assign open_valid   = u_mshr.open_valid;
  assign open_last    = u_mshr.open_last;
  assign open_lines   = u_mshr.open_lines;
  assign queue_entry  = u_mshr.u_requests.storage;
  assign queue_read   = u_mshr.u_requests.read_pointer;
  assign queue_write  = u_mshr.u_requests.write_pointer;
  assign queue_count  = u_mshr.u_requests.count;
  assign queue_empty  = u_mshr.u_requests.empty;
  assign queue_full   = u_mshr.u_requests.full;
  assign stage_valid  = u_mshr.stage_valid;
  assign stage_line   = u_mshr.stage_line;
  assign stage_phase  = u_mshr.stage_phase;
  assign line_written = u_mshr.line_written;
  assign line_errored = u_mshr.line_errored;
  assign line_address = u_mshr.line_address;

  function automatic logic in_queue(int unsigned slot);
    return QUEUE_COUNT_BITS'(read_index_t'(slot - 32'(queue_read))) < queue_count;
  endfunction

  function automatic read_index_t queue_tag(int unsigned slot);
    return read_index_t'(queue_entry[slot][RD_TAG_BITS-1:0]);
  endfunction

  function automatic axi_len_t queue_len(int unsigned slot);
    return queue_entry[slot][RD_TAG_BITS+:AXI_LEN_BITS];
  endfunction

  // Count the queued reads, so that the queue bound needs no pigeonhole
  // argument from the solver.
  logic [MSHRS-1:0] queued;
  logic [QUEUE_COUNT_BITS-1:0] queued_count;

  always_comb begin
    queued = '0;
    queued_count = '0;
    for (int slot = 0; slot < MSHRS; slot++) begin
      if (in_queue(slot)) queued[queue_tag(slot)] = 1'b1;
    end
    for (int read = 0; read < MSHRS; read++) begin
      queued_count = queued_count + QUEUE_COUNT_BITS'(queued[read]);
    end
  end

  // request queue
  always_comb begin
    if (rst_n) begin
      queue_1 : assert (queue_count == queued_count);
      queue_2 : assert (queue_empty == (queue_count == '0));
      queue_3 : assert (queue_full == (queue_count == QUEUE_COUNT_BITS'(MSHRS)));
      queue_4 : assert (queue_count <= QUEUE_COUNT_BITS'(MSHRS));
      queue_5 : assert (queue_write == read_index_t'(queue_read + queue_count));
    end
  end

  for (genvar slot = 0; slot < MSHRS; slot++) begin : g_queue
    always_comb begin
      if (rst_n && in_queue(slot)) begin
        queue_6 : assert (queue_entry[slot][RD_TAG_BITS-1:READ_INDEX_BITS] == '0);
        queue_7 :
        assert (read_open[queue_tag(
            slot
        )] && !read_sent[queue_tag(
            slot
        )] && !read_issued[queue_tag(
            slot
        )] && read_busy[queue_tag(
            slot
        )]);
        queue_8 : assert (32'(queue_len(slot)) + 1 == 3 * 32'(read_lines[queue_tag(slot)]));
        queue_9 :
        assert (!(open_valid[0] && open_read[0] == queue_tag(
            slot
        )) && !(open_valid[1] && open_read[1] == queue_tag(
            slot
        )));
      end
    end

    for (genvar other = slot + 1; other < MSHRS; other++) begin : g_other
      always_comb begin
        if (rst_n && in_queue(slot) && in_queue(other)) begin
          queue_10 : assert (queue_tag(slot) != queue_tag(other));
        end
      end
    end
  end

  // open reads
  for (genvar group = 0; group < 2; group++) begin : g_open
    logic        lag;
    read_index_t read;
    line_index_t last;

    assign lag  = join_valid && join_group == 1'(group);
    assign read = open_read[group];
    assign last = u_ghost.pending_pair ? u_ghost.pending_last : u_ghost.pending_first;

    always_comb begin
      if (rst_n && lag) begin
        open_1 : assert (open_valid[group]);
        if (join_new) begin
          open_2 :
          assert (read_busy[read] && !read_issued[read] && open_lines[group] == join_lines &&
                  open_last[group] == last && read_current[read] == u_ghost.pending_first &&
                  read_phase[read] == 2'd0);
        end else begin
          open_3 :
          assert (read_open[read] && !read_sent[read] && read_chroma[read] == 1'(group) &&
                  tail_found[read] && line_next[tail_line[read]] == u_ghost.pending_first &&
                  open_lines[group] == read_lines[read] + join_lines && open_last[group] == last);
        end
      end
      if (rst_n && !lag && open_valid[group]) begin
        open_4 :
        assert (read_open[read] && !read_sent[read] && read_chroma[read] == 1'(group) &&
                open_lines[group] == read_lines[read] && tail_found[read] &&
                open_last[group] == tail_line[read] && read_done[read] == '0 &&
                expected_phase[read] == 2'd0);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      open_5 : assert (!(open_valid[0] && open_valid[1]) || open_read[0] != open_read[1]);
      open_6 : assert (!issue_valid || !(&read_busy));
    end
  end

  // issue stage and the clock after it
  always_comb begin
    if (rst_n && issue_valid) begin
      issue_1 : assert (32'(issue_first) < LINES && (!issue_pair || 32'(issue_last) < LINES));
      issue_2 : assert (issue_pair || issue_last == issue_first);
      issue_3 :
      assert (!held[issue_first] && line_chroma[issue_first] == issue_chroma &&
              line_set[issue_first] == u_ghost.first_set &&
              line_way[issue_first] == u_ghost.first_way &&
              line_address[issue_first] == u_ghost.first_line && !line_errored[issue_first] &&
              line_written[issue_first] == '0);
      if (issue_pair) begin
        issue_4 :
        assert (issue_first != issue_last && !held[issue_last] &&
                line_chroma[issue_last] == issue_chroma &&
                line_set[issue_last] == u_ghost.second_set &&
                line_way[issue_last] == u_ghost.second_way &&
                line_address[issue_last] == u_ghost.second_line && !line_errored[issue_last] &&
                line_written[issue_last] == '0 && line_next[issue_first] == issue_last);
      end
    end
    if (rst_n && join_valid) begin
      issue_5 :
      assert (32'(u_ghost.pending_first) < LINES &&
              (!u_ghost.pending_pair || 32'(u_ghost.pending_last) < LINES));
      issue_6 : assert (u_ghost.pending_pair || u_ghost.pending_last == u_ghost.pending_first);
      issue_7 :
      assert (held[u_ghost.pending_first] && !owned[u_ghost.pending_first] &&
              !received[u_ghost.pending_first] && pushed[u_ghost.pending_first] == '0 &&
              drained[u_ghost.pending_first] == '0);
      if (u_ghost.pending_pair) begin
        issue_8 :
        assert (u_ghost.pending_first != u_ghost.pending_last && held[u_ghost.pending_last] &&
                !owned[u_ghost.pending_last] && !received[u_ghost.pending_last] &&
                pushed[u_ghost.pending_last] == '0 && drained[u_ghost.pending_last] == '0 &&
                line_next[u_ghost.pending_first] == u_ghost.pending_last);
      end
    end
  end

  // fill lines against the reference
  for (genvar line = 0; line < LINES; line++) begin : g_record
    logic lag;
    logic luma_row;
    logic chroma_row;

    assign lag = join_valid && (u_ghost.pending_first == line_index_t'(line) ||
        (u_ghost.pending_pair && u_ghost.pending_last == line_index_t'(line)));

    always_comb begin
      if (rst_n && held[line]) begin
        record_1 :
        assert (line_chroma[line] == expected_chroma[line] &&
                line_set[line] == expected_set[line] && line_way[line] == expected_way[line] &&
                line_address[line] == expected_address[line] &&
                line_errored[line] == expected_errored[line]);
        record_2 : assert (owned[line] || received[line] || lag);
      end
      if (rst_n) begin
        record_3 : assert (!owned[line] || (held[line] && !received[line]));
        record_4 : assert (!received[line] || held[line]);
        record_5 :
        assert (!owned[line] || (run_t'(position[line]) < read_lines[owner[line]] &&
                                 run_t'(position[line]) >= read_done[owner[line]]));
        record_6 : assert ((drained[line] & ~pushed[line]) == '0);
        record_7 : assert (pushed[line] == '0 || held[line]);
        record_8 : assert (!pushed[line][1] || received[line]);
        record_9 :
        assert (!pushed[line][0] || received[line] ||
                (owned[line] && head_line[owner[line]] == line_index_t'(line) &&
                 expected_phase[owner[line]] == 2'd2));
      end
    end

    for (genvar pair = 0; pair < 2; pair++) begin : g_pair
      always_comb begin
        if (rst_n && held[line]) begin
          record_10 :
          assert (line_written[line][pair] == (drained[line][pair] &&
                  !(u_ghost.luma_written && u_ghost.luma_written_line == line_index_t'(line) &&
                    u_ghost.luma_written_pair == 1'(pair)) &&
                  !(u_ghost.chroma_written && u_ghost.chroma_written_line == line_index_t'(line) &&
                    u_ghost.chroma_written_pair == 1'(pair))));
        end
      end
    end

    for (genvar other = line + 1; other < LINES; other++) begin : g_other
      always_comb begin
        if (rst_n && owned[line] && owned[other]) begin
          record_11 : assert (owner[line] != owner[other] || position[line] != position[other]);
        end
      end
    end
  end

  // every line of a read from its next beat to its last is on the chain
  for (genvar read = 0; read < MSHRS; read++) begin : g_chain
    for (genvar slot = 0; slot < REF_READ_LINES; slot++) begin : g_slot
      logic present;

      always_comb begin
        present = 1'b0;
        for (int line = 0; line < LINES; line++) begin
          if (owned[line] && owner[line] == read_index_t'(read) &&
              position[line] == slot_t'(slot)) begin
            present = 1'b1;
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          chain_1 :
          assert (present == (read_open[read] && run_t'(slot) >= read_done[read] &&
                              run_t'(slot) < read_lines[read]));
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        chain_2 : assert (read_issued[read] == read_sent[read]);
        chain_3 : assert (!read_sent[read] || read_open[read]);
        chain_4 : assert (expected_phase[read] != 2'd3);
        if (read_open[read]) begin
          chain_5 :
          assert (read_lines[read] != '0 && read_lines[read] <= run_t'(REF_READ_LINES) &&
                  read_done[read] < read_lines[read]);
        end else begin
          chain_6 :
          assert (read_lines[read] == '0 && read_done[read] == '0 && expected_phase[read] == 2'd0);
        end
        if (read_sent[read]) begin
          chain_7 :
          assert (32'(beats_left[read]) == 3 * (32'(read_lines[read]) - 32'(read_done[read])) -
                  32'(expected_phase[read]));
        end else begin
          chain_8 :
          assert (beats_left[read] == '0 && read_done[read] == '0 && expected_phase[read] == 2'd0);
        end
      end
    end
  end

  // beat assembly and rows written back
  always_comb begin
    if (rst_n) begin
      stage_1 : assert ((stage_valid && stage_phase != 2'd0) == row_valid);
      stage_2 : assert (!stage_valid || stage_phase != 2'd3);
      if (row_valid) begin
        stage_3 : assert (32'(row_line) < LINES);
        stage_4 :
        assert (stage_line == row_line && (stage_phase == 2'd2) == row_pair && held[row_line]);
        stage_5 :
        assert (row_pair ? received[row_line] :
                (owned[row_line] && head_line[owner[row_line]] == row_line &&
                 expected_phase[owner[row_line]] == 2'd2));
      end
      stage_6 :
      assert (u_mshr.luma_written == u_ghost.luma_written &&
              u_mshr.chroma_written == u_ghost.chroma_written);
      if (u_ghost.luma_written) begin
        stage_7 : assert (32'(u_ghost.luma_written_line) < LINES);
        stage_8 :
        assert (u_mshr.luma_written_line == u_ghost.luma_written_line &&
                u_mshr.luma_written_pair == u_ghost.luma_written_pair &&
                held[u_ghost.luma_written_line] && !expected_chroma[u_ghost.luma_written_line] &&
                drained[u_ghost.luma_written_line][u_ghost.luma_written_pair]);
      end
      if (u_ghost.chroma_written) begin
        stage_9 : assert (32'(u_ghost.chroma_written_line) < LINES);
        stage_10 :
        assert (u_mshr.chroma_written_line == u_ghost.chroma_written_line &&
                u_mshr.chroma_written_pair == u_ghost.chroma_written_pair &&
                held[u_ghost.chroma_written_line] &&
                expected_chroma[u_ghost.chroma_written_line] &&
                drained[u_ghost.chroma_written_line][u_ghost.chroma_written_pair]);
      end
    end
  end

  // covers
  logic        last_beat_valid;
  read_index_t last_beat_read;
  logic        long_chain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_beat_valid <= 1'b0;
    end else if (r_valid) begin
      last_beat_valid <= !r_last;
      last_beat_read  <= beat_read;
    end
  end

  always_comb begin
    long_chain = 1'b0;
    for (int read = 0; read < MSHRS; read++) begin
      if (read_lines[read] == run_t'(REF_READ_LINES)) long_chain = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (&read_busy);
      cover (long_chain);
      cover (r_valid && last_beat_valid && beat_read != last_beat_read &&
             beats_left[last_beat_read] != '0 &&
             (read_done[beat_read] != '0 || expected_phase[beat_read] != 2'd0));
    end
  end

endmodule
