module tsh_cache_mshr_chk
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter  int unsigned MSHRS           = 24,
    localparam int unsigned LINES           = (3 * MSHRS < 64) ? 3 * MSHRS : 64,
    localparam int unsigned LINE_INDEX_BITS = $clog2(LINES),
    localparam int unsigned READ_INDEX_BITS = $clog2(MSHRS),
    localparam int unsigned RUN_BITS        = $clog2(REF_READ_LINES + 1)
) (
    input logic clk,
    input logic rst_n,

    // allocations
    input logic       luma_want,
    input logic       chroma_want,
    input logic       luma_grant,
    input logic       chroma_grant,
    input logic       mshr_one,
    input logic       mshr_two,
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

    tsh_axi_rd_if.client fill,

    // rows, written rows and completions
    input logic        luma_push,
    input logic        chroma_push,
    input fill_row_t   push_row,
    input logic        luma_drain,
    input mshr_index_t luma_drain_mshr,
    input logic        luma_drain_pair,
    input logic        chroma_drain,
    input mshr_index_t chroma_drain_mshr,
    input logic        chroma_drain_pair,
    input completion_t luma_complete,
    input completion_t chroma_complete,

    // registers of the unit
    input logic                                                  issue_valid,
    input logic                                                  issue_chroma,
    input logic                                                  issue_pair,
    input logic       [LINE_INDEX_BITS-1:0]                      issue_first,
    input logic       [LINE_INDEX_BITS-1:0]                      issue_last,
    input logic       [                1:0][READ_INDEX_BITS-1:0] open_read,
    input logic       [          MSHRS-1:0]                      read_busy,
    input logic       [          MSHRS-1:0]                      read_issued,
    input logic       [          MSHRS-1:0][LINE_INDEX_BITS-1:0] read_current,
    input logic       [          MSHRS-1:0][                1:0] read_phase,
    input logic       [          LINES-1:0]                      line_busy,
    input logic       [          LINES-1:0][LINE_INDEX_BITS-1:0] line_next,
    input logic       [          LINES-1:0]                      line_chroma,
    input set_index_t [          LINES-1:0]                      line_set,
    input way_index_t [          LINES-1:0]                      line_way
);

  localparam int unsigned BEAT_BITS = $clog2(AXI_MAX_READ_BURST + 1);
  localparam int unsigned SLOT_BITS = $clog2(REF_READ_LINES);

  typedef logic [LINE_INDEX_BITS-1:0] line_index_t;
  typedef logic [READ_INDEX_BITS-1:0] read_index_t;
  typedef logic [RUN_BITS-1:0] run_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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
  logic        [LINES-1:0][SLOT_BITS-1:0] position;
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
      .r_valid           (fill.r_valid),
      .r_tag             (fill.r_tag),
      .r_last            (fill.r_last),
      .r_resp            (fill.r_resp),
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

  // the rules of the neighbours
  logic       take;
  logic       take_chroma;
  set_index_t take_set;
  way_index_t take_way;
  logic       take_pair;
  set_index_t take_partner_set;
  way_index_t take_partner_way;
  logic       take_held;
  logic       shared_line;

  assign take = luma_alloc || chroma_alloc;
  assign take_chroma = chroma_alloc;
  assign take_set = chroma_alloc ? chroma_alloc_set : luma_alloc_set;
  assign take_way = chroma_alloc ? chroma_alloc_way : luma_alloc_way;
  assign take_pair = chroma_alloc ? chroma_alloc_pair : luma_alloc_pair;
  assign take_partner_set = chroma_alloc ? chroma_partner_set : luma_partner_set;
  assign take_partner_way = chroma_alloc ? chroma_partner_way : luma_partner_way;

  always_comb begin
    take_held   = 1'b0;
    shared_line = 1'b0;
    for (int line = 0; line < LINES; line++) begin
      if (line_busy[line] && line_chroma[line] == take_chroma &&
          ((line_set[line] == take_set && line_way[line] == take_way) ||
           (take_pair && line_set[line] == take_partner_set &&
            line_way[line] == take_partner_way))) begin
        take_held = 1'b1;
      end
      if (line_busy[line]) begin
        /* verilator unroll_disable */
        for (int other = line + 1; other < LINES; other++) begin
          if (line_busy[other] && line_chroma[line] == line_chroma[other] &&
              line_set[line] == line_set[other] && line_way[line] == line_way[other]) begin
            shared_line = 1'b1;
          end
        end
      end
    end
  end

  luma_alloc_offered :
  assert property (luma_alloc |-> luma_want && luma_grant && mshr_one)
  else $error("mshr: luma allocation without a grant and a free entry");

  chroma_alloc_offered :
  assert property (chroma_alloc |-> chroma_want && chroma_grant && mshr_one)
  else $error("mshr: chroma allocation without a grant and a free entry");

  luma_pair_offered :
  assert property (luma_alloc_pair |-> luma_alloc && mshr_two)
  else $error("mshr: luma tile allocated without two free entries");

  chroma_pair_offered :
  assert property (chroma_alloc_pair |-> chroma_alloc && mshr_two)
  else $error("mshr: chroma tile allocated without two free entries");

  tile_lines_distinct :
  assert property (take && take_pair |->
      take_set != take_partner_set || take_way != take_partner_way)
  else $error("mshr: both lines of a tile allocation name one way");

  alloc_not_pending :
  assert property (take |-> !take_held)
  else $error("mshr: allocation of a line that a fill line still holds");

  beat_in_flight :
  assert property (fill.r_valid |-> beat_tag_known && beats_left[beat_read] != '0)
  else $error("mshr: beat of tag %0d with no read in flight", fill.r_tag);

  last_beat_exact :
  assert property (fill.r_valid |-> fill.r_last == (beats_left[beat_read] == BEAT_BITS'(1)))
  else $error("mshr: RLAST of tag %0d off the last beat", fill.r_tag);

  luma_drain_pushed :
  assert property (luma_drain |-> 32'(luma_drain_mshr) < LINES &&
      pushed[line_index_t'(luma_drain_mshr)][luma_drain_pair] &&
      !drained[line_index_t'(luma_drain_mshr)][luma_drain_pair] &&
      !expected_chroma[line_index_t'(luma_drain_mshr)])
  else $error("mshr: luma drain of fill line %0d without its row", luma_drain_mshr);

  chroma_drain_pushed :
  assert property (chroma_drain |-> 32'(chroma_drain_mshr) < LINES &&
      pushed[line_index_t'(chroma_drain_mshr)][chroma_drain_pair] &&
      !drained[line_index_t'(chroma_drain_mshr)][chroma_drain_pair] &&
      expected_chroma[line_index_t'(chroma_drain_mshr)])
  else $error("mshr: chroma drain of fill line %0d without its row", chroma_drain_mshr);

  // ownership
  for (genvar line = 0; line < LINES; line++) begin : g_line
    busy_lines_match :
    assert property (line_busy[line] == (held[line] || issuing[line]))
    else $error("mshr: fill line %0d busy %b against the allocations", line, line_busy[line]);

    owned_by_busy_read :
    assert property (owned[line] |-> read_busy[owner[line]] && read_open[owner[line]])
    else $error("mshr: fill line %0d waits on free MSHR %0d", line, owner[line]);

    chain_link :
    assert property (owned[line] && next_found[line] |-> line_next[line] == next_line[line])
    else
      $error("mshr: fill line %0d links to %0d, not %0d", line, line_next[line], next_line[line]);
  end

  for (genvar read = 0; read < MSHRS; read++) begin : g_read
    read_busy_match :
    assert property (read_busy[read] == read_open[read] ||
        (join_valid && join_new && join_read == read_index_t'(read)))
    else $error("mshr: MSHR %0d busy %b against its read", read, read_busy[read]);

    current_is_next_line :
    assert property (read_open[read] && head_found[read] |->
        read_current[read] == head_line[read] && read_phase[read] == expected_phase[read])
    else
      $error(
          "mshr: MSHR %0d current fill line %0d, not %0d", read, read_current[read], head_line[read]
      );

    sent_has_line :
    assert property (read_sent[read] |-> head_found[read])
    else $error("mshr: read %0d in flight with no fill line left", read);

    issued_match :
    assert property (read_issued[read] == read_sent[read])
    else $error("mshr: MSHR %0d issued %b against the read channel", read, read_issued[read]);
  end

  one_fill_line_per_line :
  assert property (!shared_line)
  else $error("mshr: two busy fill lines hold one cache line");

  join_free_read :
  assert property (join_valid && join_new |-> read_busy[join_read])
  else $error("mshr: new read on MSHR %0d not taken", join_read);

  join_open_read :
  assert property (join_valid && !join_new |-> read_busy[join_read] && !read_sent[join_read] &&
      read_chroma[join_read] == join_group &&
      read_lines[join_read] + join_lines <= run_t'(REF_READ_LINES))
  else
    $error("mshr: allocation joins MSHR %0d, which is sent, of the other group or full", join_read);

  ar_covers_lines :
  assert property (ar_fire |-> 32'(fill.ar_tag) < MSHRS &&
      read_open[read_index_t'(fill.ar_tag)] && !read_sent[read_index_t'(fill.ar_tag)] &&
      32'(fill.ar_len) + 1 == 3 * 32'(read_lines[read_index_t'(fill.ar_tag)]))
  else
    $error(
        "mshr: read of tag %0d, len %0d, does not cover the lines of its MSHR",
        fill.ar_tag,
        fill.ar_len
    );

  // fill placement
  beat_accepted :
  assert property (fill.r_valid |-> read_busy[beat_read] && read_issued[beat_read])
  else $error("mshr: beat of tag %0d dropped", fill.r_tag);

  beat_to_current :
  assert property (fill.r_valid |-> head_found[beat_read] &&
      read_current[beat_read] == head_line[beat_read] &&
      read_phase[beat_read] == expected_phase[beat_read])
  else
    $error(
        "mshr: beat of tag %0d steered to fill line %0d, not %0d",
        fill.r_tag,
        read_current[beat_read],
        head_line[beat_read]
    );

  last_beat_of_read :
  assert property (fill.r_valid && fill.r_last |-> expected_phase[beat_read] == 2'd2 &&
      read_done[beat_read] + 1'b1 == read_lines[beat_read])
  else $error("mshr: RLAST of tag %0d before its last line", fill.r_tag);

  luma_row_expected :
  assert property (luma_push == (row_valid && !expected_chroma[row_line]))
  else $error("mshr: luma row push %b against the beats", luma_push);

  chroma_row_expected :
  assert property (chroma_push == (row_valid && expected_chroma[row_line]))
  else $error("mshr: chroma row push %b against the beats", chroma_push);

  row_of_line :
  assert property (row_valid |-> push_row.mshr == mshr_index_t'(row_line) &&
      push_row.pair == row_pair && push_row.set == expected_set[row_line] &&
      push_row.way == expected_way[row_line] &&
      push_row.hr_odd == expected_address[row_line].hr[0] &&
      push_row.tc_odd == expected_address[row_line].tc[0])
  else $error("mshr: row of fill line %0d carries the wrong line", row_line);

  row_once :
  assert property (row_valid |-> !pushed[row_line][row_pair])
  else $error("mshr: row pair %0d of fill line %0d pushed twice", row_pair, row_line);

  // completions
  luma_complete_expected :
  assert property (luma_complete.valid == luma_due)
  else $error("mshr: luma completion %b against the written rows", luma_complete.valid);

  chroma_complete_expected :
  assert property (chroma_complete.valid == chroma_due)
  else $error("mshr: chroma completion %b against the written rows", chroma_complete.valid);

  luma_complete_line :
  assert property (luma_due |-> luma_complete.set == expected_set[luma_due_line] &&
      luma_complete.way == expected_way[luma_due_line] &&
      luma_complete.line == expected_address[luma_due_line] &&
      luma_complete.errored == expected_errored[luma_due_line])
  else $error("mshr: luma completion of fill line %0d names the wrong line", luma_due_line);

  chroma_complete_line :
  assert property (chroma_due |-> chroma_complete.set == expected_set[chroma_due_line] &&
      chroma_complete.way == expected_way[chroma_due_line] &&
      chroma_complete.line == expected_address[chroma_due_line] &&
      chroma_complete.errored == expected_errored[chroma_due_line])
  else $error("mshr: chroma completion of fill line %0d names the wrong line", chroma_due_line);

endmodule
