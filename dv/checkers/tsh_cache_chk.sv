module tsh_cache_chk
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter  int unsigned LUMA_SETS         = 32,
    parameter  int unsigned LUMA_WAYS         = 16,
    parameter  int unsigned CHROMA_SETS       = 16,
    parameter  int unsigned CHROMA_WAYS       = 8,
    parameter  int unsigned MSHRS             = 24,
    parameter  int unsigned READ_LIMIT        = 22,
    parameter  int unsigned LUMA_FILL_DEPTH   = 4,
    parameter  int unsigned CHROMA_FILL_DEPTH = 2,
    parameter  int unsigned LUMA_TAG_BITS     = 16,
    parameter  int unsigned CHROMA_TAG_BITS   = 17,
    localparam int unsigned LUMA_SET_BITS     = $clog2(LUMA_SETS),
    localparam int unsigned LUMA_WAY_BITS     = $clog2(LUMA_WAYS),
    localparam int unsigned CHROMA_SET_BITS   = $clog2(CHROMA_SETS),
    localparam int unsigned CHROMA_WAY_BITS   = $clog2(CHROMA_WAYS),
    localparam int unsigned FILL_LINES        = (3 * MSHRS < 64) ? 3 * MSHRS : 64,
    localparam int unsigned COUNT_WIDTH       = $clog2(MSHRS + 1),
    localparam int unsigned LUMA_SLOTS        = 8,
    localparam int unsigned CHROMA_SLOTS      = (CHROMA_SET_BITS >= 4) ? 4 : 2
) (
    input logic clk,
    input logic rst_n,

          tsh_rotate_if.cache     rotate,
          tsh_cache_pin_if.cache  pin_luma,
          tsh_cache_pin_if.cache  pin_chroma,
          tsh_cache_read_if.cache read_match,
          tsh_cache_read_if.cache read_mc,
          tsh_cache_read_if.cache read_chroma,
          tsh_axi_rd_if.client    fill,
    input logic                   ref_read_error,

    // rotation and block numbers
    input logic   [1:0] rotate_state,
    input logic         invalidate,
    input count_t       oldest_count,
    input logic         pass_through,
    input logic         mshr_idle,

    // luma tags
    input line_state_e [    LUMA_SETS-1:0][    LUMA_WAYS-1:0]                    luma_state,
    input logic        [    LUMA_SETS-1:0][    LUMA_WAYS-1:0]                    luma_pinned,
    input pin_t        [    LUMA_SETS-1:0][    LUMA_WAYS-1:0]                    luma_pin,
    input logic        [    LUMA_SETS-1:0][    LUMA_WAYS-1:0][LUMA_TAG_BITS-1:0] luma_tag,
    input logic        [LUMA_SET_BITS-1:0]                                       luma_scrub_set,
    input logic        [    LUMA_SETS-1:0]                                       luma_write_select,
    input logic        [    LUMA_SETS-1:0][LUMA_WAY_BITS-1:0]                    luma_write_way,
    input logic        [   LUMA_SLOTS-1:0]                                       luma_update,
    input logic        [   LUMA_SLOTS-1:0][LUMA_SET_BITS-1:0]                    luma_update_set,
    input logic        [   LUMA_SLOTS-1:0][LUMA_WAY_BITS-1:0]                    luma_update_way,
    input logic                                                                  luma_forced,
    input pin_t                                                                  luma_decide_block,

    // chroma tags
    input line_state_e [CHROMA_SETS-1:0][CHROMA_WAYS-1:0] chroma_state,
    input logic [CHROMA_SETS-1:0][CHROMA_WAYS-1:0] chroma_pinned,
    input pin_t [CHROMA_SETS-1:0][CHROMA_WAYS-1:0] chroma_pin,
    input logic [CHROMA_SETS-1:0][CHROMA_WAYS-1:0][CHROMA_TAG_BITS-1:0] chroma_tag,
    input logic [CHROMA_SET_BITS-1:0] chroma_scrub_set,
    input logic [CHROMA_SETS-1:0] chroma_write_select,
    input logic [CHROMA_SETS-1:0][CHROMA_WAY_BITS-1:0] chroma_write_way,
    input logic [CHROMA_SLOTS-1:0] chroma_update,
    input logic [CHROMA_SLOTS-1:0][CHROMA_SET_BITS-1:0] chroma_update_set,
    input logic [CHROMA_SLOTS-1:0][CHROMA_WAY_BITS-1:0] chroma_update_way,
    input logic chroma_forced,
    input pin_t chroma_decide_block,

    // reads in the bank stage
    input logic                            luma_fire,
    input logic                            luma_clean,
    input pin_t                            luma_block,
    input logic [5:0]                      luma_present,
    input logic [5:0][  LUMA_SET_BITS-1:0] luma_set,
    input logic [5:0][  LUMA_WAY_BITS-1:0] luma_way,
    input logic                            chroma_fire,
    input logic                            chroma_clean,
    input pin_t                            chroma_block,
    input logic [2:0]                      chroma_present,
    input logic [2:0][CHROMA_SET_BITS-1:0] chroma_set,
    input logic [2:0][CHROMA_WAY_BITS-1:0] chroma_way,

    // reads leaving the tag stage with a line of their region not resident
    input logic       luma_probe,
    input logic [5:0] luma_absent,
    input logic       luma_excused,
    input logic       chroma_probe,
    input logic [2:0] chroma_absent,
    input logic       chroma_excused,

    // miss handling
    input logic       [ FILL_LINES-1:0] mshr_busy,
    input logic       [ FILL_LINES-1:0] mshr_chroma,
    input set_index_t [ FILL_LINES-1:0] mshr_set,
    input way_index_t [ FILL_LINES-1:0] mshr_way,
    input logic       [      MSHRS-1:0] read_busy,
    input logic       [      MSHRS-1:0] read_issued,
    input logic       [COUNT_WIDTH-1:0] reads_in_flight,

    // fill buffers and luma banks
    input logic [  LUMA_FILL_DEPTH-1:0] luma_fill_valid,
    input logic                         luma_push,
    input logic                         luma_drain,
    input logic [CHROMA_FILL_DEPTH-1:0] chroma_fill_valid,
    input logic                         chroma_push,
    input logic                         chroma_drain,
    input logic [                 15:0] luma_bank_read,
    input logic [                 15:0] luma_bank_write
);

  localparam int unsigned ID_SPACE = 1 << RD_TAG_BITS;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // $past is taken only once a clock out of reset has been sampled
  logic running;

  always_ff @(posedge clk) running <= rst_n;

  // known outputs and legal state
  known_outputs :
  assert property (!$isunknown(
      {
        pin_luma.ready,
        pin_chroma.ready,
        read_match.req_ready,
        read_mc.req_ready,
        read_chroma.req_ready,
        read_match.rsp_valid,
        read_mc.rsp_valid,
        read_chroma.rsp_valid,
        fill.ar_valid,
        ref_read_error,
        rotate.done,
        rotate.error_table_full
      }
  ))
  else $error("cache: an output is unknown");

  rotate_state_legal :
  assert property (!$isunknown(rotate_state) && rotate_state != 2'd3)
  else $error("cache: rotation state %b is not a state", rotate_state);

  // rotation
  logic luma_any_live;
  logic chroma_any_live;

  always_comb begin
    luma_any_live = 1'b0;
    for (int set = 0; set < LUMA_SETS; set++) begin
      for (int way = 0; way < LUMA_WAYS; way++) begin
        if (luma_state[set][way] != LINE_INVALID || luma_pinned[set][way]) luma_any_live = 1'b1;
      end
    end
    chroma_any_live = 1'b0;
    for (int set = 0; set < CHROMA_SETS; set++) begin
      for (int way = 0; way < CHROMA_WAYS; way++) begin
        if (chroma_state[set][way] != LINE_INVALID || chroma_pinned[set][way]) begin
          chroma_any_live = 1'b1;
        end
      end
    end
  end

  no_line_survives_rotation :
  assert property (rotate.done |-> !luma_any_live && !chroma_any_live)
  else $error("cache: a line or pin survives the rotation");

  done_is_pulse :
  assert property (rotate.done |=> !rotate.done)
  else $error("cache: rotation done held for more than a clock");

  done_answers_request :
  assert property (rotate.done |-> rotate.request)
  else $error("cache: rotation done without a request");

  request_held :
  assert property (rotate.request && !rotate.done |=> rotate.request && $stable(
      rotate.tag
  ) && $stable(
      rotate.first_seq
  ))
  else $error("cache: rotation request dropped or changed before done");

  // every clean read touches valid lines pinned for a block still in flight
  logic luma_read_bad;
  logic chroma_read_bad;

  always_comb begin
    luma_read_bad = 1'b0;
    if (luma_fire && luma_clean) begin
      if ({1'b0, luma_block} < oldest_count) luma_read_bad = 1'b1;
      for (int k = 0; k < 6; k++) begin
        if (luma_present[k] && (luma_state[luma_set[k]][luma_way[k]] != LINE_VALID ||
                                luma_pin[luma_set[k]][luma_way[k]] < luma_block)) begin
          luma_read_bad = 1'b1;
        end
      end
    end
    chroma_read_bad = 1'b0;
    if (chroma_fire && chroma_clean) begin
      if ({1'b0, chroma_block} < oldest_count) chroma_read_bad = 1'b1;
      for (int k = 0; k < 3; k++) begin
        if (chroma_present[k] &&
            (chroma_state[chroma_set[k]][chroma_way[k]] != LINE_VALID ||
             chroma_pin[chroma_set[k]][chroma_way[k]] < chroma_block)) begin
          chroma_read_bad = 1'b1;
        end
      end
    end
  end

  // Only a listed line, pass-through or a fallen-back block may leave a line
  // of a read out of the cache, so any other missing line is a client read
  // ahead of its lookup or a line the port formed outside the region.
  luma_read_resident :
  assert property (luma_probe && !luma_excused |-> luma_absent == '0)
  else $error("cache: luma read touches a line that is not resident");

  chroma_read_resident :
  assert property (chroma_probe && !chroma_excused |-> chroma_absent == '0)
  else $error("cache: chroma read touches a line that is not resident");

  luma_read_pinned :
  assert property (!luma_read_bad)
  else
    $error("cache: luma read of block %0d touches a line not valid and pinned for it", luma_block);

  chroma_read_pinned :
  assert property (!chroma_read_bad)
  else
    $error(
        "cache: chroma read of block %0d touches a line not valid and pinned for it", chroma_block
    );

  // the sweep releases every lapsed pin of the set it visits
  logic   [  LUMA_SET_BITS-1:0] luma_swept;
  count_t                       luma_swept_oldest;
  logic   [      LUMA_WAYS-1:0] luma_swept_written;
  logic   [CHROMA_SET_BITS-1:0] chroma_swept;
  count_t                       chroma_swept_oldest;
  logic   [    CHROMA_WAYS-1:0] chroma_swept_written;
  logic                         luma_pin_outlives;
  logic                         chroma_pin_outlives;

  always_ff @(posedge clk) begin
    luma_swept          <= luma_scrub_set;
    luma_swept_oldest   <= oldest_count;
    chroma_swept        <= chroma_scrub_set;
    chroma_swept_oldest <= oldest_count;
    for (int way = 0; way < LUMA_WAYS; way++) begin
      luma_swept_written[way] <= luma_write_select[luma_scrub_set] &&
          luma_write_way[luma_scrub_set] == LUMA_WAY_BITS'(way);
    end
    for (int way = 0; way < CHROMA_WAYS; way++) begin
      chroma_swept_written[way] <= chroma_write_select[chroma_scrub_set] &&
          chroma_write_way[chroma_scrub_set] == CHROMA_WAY_BITS'(way);
    end
  end

  always_comb begin
    luma_pin_outlives = 1'b0;
    for (int way = 0; way < LUMA_WAYS; way++) begin
      if (luma_pinned[luma_swept][way] && !luma_swept_written[way] &&
          {1'b0, luma_pin[luma_swept][way]} < luma_swept_oldest) begin
        luma_pin_outlives = 1'b1;
      end
    end
    chroma_pin_outlives = 1'b0;
    for (int way = 0; way < CHROMA_WAYS; way++) begin
      if (chroma_pinned[chroma_swept][way] && !chroma_swept_written[way] &&
          {1'b0, chroma_pin[chroma_swept][way]} < chroma_swept_oldest) begin
        chroma_pin_outlives = 1'b1;
      end
    end
  end

  luma_pin_released :
  assert property (running && !$past(invalidate) |-> !luma_pin_outlives)
  else $error("cache: luma set %0d keeps a pin of a retired block after its sweep", luma_swept);

  chroma_pin_released :
  assert property (running && !$past(invalidate) |-> !chroma_pin_outlives)
  else $error("cache: chroma set %0d keeps a pin of a retired block after its sweep", chroma_swept);

  // an address has at most one line in its set
  logic luma_duplicate;
  logic chroma_duplicate;

  always_comb begin
    luma_duplicate = 1'b0;
    for (int set = 0; set < LUMA_SETS; set++) begin
      for (int first = 0; first < LUMA_WAYS; first++) begin
        for (int second = first + 1; second < LUMA_WAYS; second++) begin
          if (luma_state[set][first] != LINE_INVALID && luma_state[set][second] != LINE_INVALID &&
              luma_tag[set][first] == luma_tag[set][second]) begin
            luma_duplicate = 1'b1;
          end
        end
      end
    end
    chroma_duplicate = 1'b0;
    for (int set = 0; set < CHROMA_SETS; set++) begin
      for (int first = 0; first < CHROMA_WAYS; first++) begin
        for (int second = first + 1; second < CHROMA_WAYS; second++) begin
          if (chroma_state[set][first] != LINE_INVALID &&
              chroma_state[set][second] != LINE_INVALID &&
              chroma_tag[set][first] == chroma_tag[set][second]) begin
            chroma_duplicate = 1'b1;
          end
        end
      end
    end
  end

  one_line_per_address :
  assert property (!luma_duplicate && !chroma_duplicate)
  else $error("cache: an address holds two lines of one set");

  // every pending line has exactly one entry, and every entry a pending line
  int unsigned pending_lines;
  logic        entry_without_line;

  always_comb begin
    pending_lines = 0;
    for (int set = 0; set < LUMA_SETS; set++) begin
      for (int way = 0; way < LUMA_WAYS; way++) begin
        if (luma_state[set][way] == LINE_PENDING) pending_lines++;
      end
    end
    for (int set = 0; set < CHROMA_SETS; set++) begin
      for (int way = 0; way < CHROMA_WAYS; way++) begin
        if (chroma_state[set][way] == LINE_PENDING) pending_lines++;
      end
    end
    entry_without_line = 1'b0;
    for (int entry = 0; entry < FILL_LINES; entry++) begin
      if (mshr_busy[entry]) begin
        if (mshr_chroma[entry]) begin
          if (chroma_state[mshr_set[entry][CHROMA_SET_BITS-1:0]]
                          [mshr_way[entry][CHROMA_WAY_BITS-1:0]] != LINE_PENDING) begin
            entry_without_line = 1'b1;
          end
        end else if (luma_state[mshr_set[entry][LUMA_SET_BITS-1:0]]
                               [mshr_way[entry][LUMA_WAY_BITS-1:0]] != LINE_PENDING) begin
          entry_without_line = 1'b1;
        end
      end
    end
  end

  // an entry is allocated a clock before its line is written pending
  pending_has_entry :
  assert property (running |-> pending_lines <= $countones(
      mshr_busy
  ) && pending_lines + 2 >= $countones(
      mshr_busy
  ))
  else
    $error(
        "cache: %0d pending lines against %0d busy entries", pending_lines, $countones(mshr_busy)
    );

  entry_has_line :
  assert property (running && $past(mshr_busy) == mshr_busy |-> !entry_without_line)
  else $error("cache: a busy entry points at a line that is not pending");

  // reads on the fill port, tracked independently of the entries
  logic        [ID_SPACE-1:0]                   outstanding;
  logic        [ID_SPACE-1:0][AXI_LEN_BITS-1:0] expected_last;
  logic        [ID_SPACE-1:0][AXI_LEN_BITS-1:0] beats_seen;
  int unsigned                                  outstanding_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (fill.ar_valid && fill.ar_ready) begin
        outstanding[fill.ar_tag]   <= 1'b1;
        expected_last[fill.ar_tag] <= fill.ar_len;
        beats_seen[fill.ar_tag]    <= '0;
      end
      if (fill.r_valid) begin
        beats_seen[fill.r_tag] <= beats_seen[fill.r_tag] + 1'b1;
        if (fill.r_last) begin
          outstanding[fill.r_tag] <= 1'b0;
        end
      end
    end
  end

  assign outstanding_count = $countones(outstanding);

  // the fill reads and pending lines are counted here, not taken from the mshr
  rotation_waits_for_fills :
  assert property (invalidate |-> outstanding == '0 && pending_lines == 0 &&
      rotate.oldest == rotate.first_seq && rotate.request)
  else $error("cache: invalidated with fills in flight or blocks of the old frame");

  ar_held :
  assert property (fill.ar_valid && !fill.ar_ready |=> fill.ar_valid && $stable(
      fill.ar_addr
  ) && $stable(
      fill.ar_len
  ) && $stable(
      fill.ar_tag
  ))
  else $error("cache: read request dropped or changed before it was taken");

  ar_legal :
  assert property (fill.ar_valid |-> (32'(fill.ar_len) + 1) % HALF_TILE_BEATS == 0 &&
      32'(fill.ar_len) < AXI_MAX_READ_BURST && fill.ar_addr[4:0] == '0 &&
      32'(fill.ar_addr[11:0]) + 32 * (32'(fill.ar_len) + 1) <= 4096)
  else
    $error("cache: read request at %h length %0d is not a run of lines", fill.ar_addr, fill.ar_len);

  // the tag names the read's own MSHR
  logic [$clog2(MSHRS)-1:0] ar_entry;

  assign ar_entry = fill.ar_tag[$clog2(MSHRS)-1:0];

  ar_tag_free :
  assert property (fill.ar_valid && fill.ar_ready |-> !outstanding[fill.ar_tag] &&
      32'(fill.ar_tag) < MSHRS && read_busy[ar_entry] && !read_issued[ar_entry])
  else $error("cache: read tag %0d issued while in use or without its entry", fill.ar_tag);

  reads_within_limit :
  assert property (outstanding_count <= READ_LIMIT && 32'(reads_in_flight) == outstanding_count)
  else $error("cache: %0d reads in flight against a limit of %0d", outstanding_count, READ_LIMIT);

  r_for_outstanding :
  assert property (fill.r_valid |-> outstanding[fill.r_tag])
  else $error("cache: read beat for tag %0d with no read outstanding", fill.r_tag);

  r_last_exact :
  assert property (fill.r_valid && outstanding[fill.r_tag] |->
      fill.r_last == (beats_seen[fill.r_tag] == expected_last[fill.r_tag]))
  else $error("cache: last beat of tag %0d out of place", fill.r_tag);

  // fill buffers and banks
  luma_fill_no_overflow :
  assert property (luma_push |-> !(&luma_fill_valid) || luma_drain)
  else $error("cache: luma fill buffer overflows");

  chroma_fill_no_overflow :
  assert property (chroma_push |-> !(&chroma_fill_valid) || chroma_drain)
  else $error("cache: chroma fill buffer overflows");

  luma_bank_one_access :
  assert property ((luma_bank_read & luma_bank_write) == '0)
  else $error("cache: a single-port luma bank is read and written in one clock");

  // oldest block counted from the rotation interface
  count_t     frame_oldest;
  block_seq_t frame_oldest_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_oldest     <= '0;
      frame_oldest_seq <= '0;
    end else if (rotate.done) begin
      frame_oldest     <= '0;
      frame_oldest_seq <= rotate.first_seq;
    end else begin
      frame_oldest     <= frame_oldest + count_t'(block_seq_t'(rotate.oldest - frame_oldest_seq));
      frame_oldest_seq <= rotate.oldest;
    end
  end

  oldest_count_follows_retirement :
  assert property (running && !rotate.done |-> oldest_count == frame_oldest)
  else $error("cache: oldest count %0d against %0d retired", oldest_count, frame_oldest);

  // a fallback completes only a lookup of the oldest block
  luma_forced_only_oldest :
  assert property (luma_forced |-> {1'b0, luma_decide_block} == frame_oldest)
  else $error("cache: a luma lookup fell back while older blocks were in flight");

  chroma_forced_only_oldest :
  assert property (chroma_forced |-> {1'b0, chroma_decide_block} == frame_oldest)
  else $error("cache: a chroma lookup fell back while older blocks were in flight");

  // client handshakes
  pin_luma_held :
  assert property (pin_luma.valid && !pin_luma.ready |=> pin_luma.valid && $stable(
      pin_luma.seq
  ) && $stable(
      pin_luma.x
  ) && $stable(
      pin_luma.y
  ) && $stable(
      pin_luma.width
  ) && $stable(
      pin_luma.height
  ))
  else $error("cache: luma lookup dropped or changed before ready");

  pin_chroma_held :
  assert property (pin_chroma.valid && !pin_chroma.ready |=> pin_chroma.valid && $stable(
      pin_chroma.seq
  ) && $stable(
      pin_chroma.x
  ) && $stable(
      pin_chroma.y
  ) && $stable(
      pin_chroma.width
  ) && $stable(
      pin_chroma.height
  ))
  else $error("cache: chroma lookup dropped or changed before ready");

  read_match_held :
  assert property (read_match.req_valid && !read_match.req_ready |=> read_match.req_valid &&
      $stable(
      read_match.req_seq
  ) && $stable(
      read_match.req_x
  ) && $stable(
      read_match.req_y
  ))
  else $error("cache: search read dropped or changed before it was taken");

  read_mc_held :
  assert property (read_mc.req_valid && !read_mc.req_ready |=> read_mc.req_valid && $stable(
      read_mc.req_seq
  ) && $stable(
      read_mc.req_x
  ) && $stable(
      read_mc.req_y
  ))
  else $error("cache: MC luma read dropped or changed before it was taken");

  read_chroma_held :
  assert property (read_chroma.req_valid && !read_chroma.req_ready |=> read_chroma.req_valid &&
      $stable(
      read_chroma.req_seq
  ) && $stable(
      read_chroma.req_x
  ) && $stable(
      read_chroma.req_y
  ))
  else $error("cache: chroma read dropped or changed before it was taken");

  // responses follow their requests
  int unsigned match_open;
  int unsigned mc_open;
  int unsigned chroma_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_open  <= 0;
      mc_open     <= 0;
      chroma_open <= 0;
    end else begin
      match_open <= match_open + 32'(read_match.req_valid && read_match.req_ready) -
          32'(read_match.rsp_valid);
      mc_open <= mc_open + 32'(read_mc.req_valid && read_mc.req_ready) - 32'(read_mc.rsp_valid);
      chroma_open <= chroma_open + 32'(read_chroma.req_valid && read_chroma.req_ready) -
          32'(read_chroma.rsp_valid);
    end
  end

  match_response_follows_request :
  assert property (read_match.rsp_valid |-> match_open != 0)
  else $error("cache: search read response without an open request");

  mc_response_follows_request :
  assert property (read_mc.rsp_valid |-> mc_open != 0)
  else $error("cache: MC luma read response without an open request");

  chroma_response_follows_request :
  assert property (read_chroma.rsp_valid |-> chroma_open != 0)
  else $error("cache: chroma read response without an open request");

  // covers
  logic luma_set_pinned;
  logic chroma_set_pinned;
  logic merge_pending;

  always_comb begin
    luma_set_pinned = 1'b0;
    for (int set = 0; set < LUMA_SETS; set++) begin
      if (&luma_pinned[set]) luma_set_pinned = 1'b1;
    end
    chroma_set_pinned = 1'b0;
    for (int set = 0; set < CHROMA_SETS; set++) begin
      if (&chroma_pinned[set]) chroma_set_pinned = 1'b1;
    end
    merge_pending = 1'b0;
    for (int k = 0; k < LUMA_SLOTS; k++) begin
      if (luma_update[k] && luma_state[luma_update_set[k]][luma_update_way[k]] == LINE_PENDING) begin
        merge_pending = 1'b1;
      end
    end
    for (int k = 0; k < CHROMA_SLOTS; k++) begin
      if (chroma_update[k] &&
          chroma_state[chroma_update_set[k]][chroma_update_way[k]] == LINE_PENDING) begin
        merge_pending = 1'b1;
      end
    end
  end

  cover_luma_set_pinned :
  cover property (luma_set_pinned);

  cover_chroma_set_pinned :
  cover property (chroma_set_pinned);

  cover_all_mshrs_busy :
  cover property (&mshr_busy);

  cover_six_beat_read :
  cover property (fill.ar_valid && fill.ar_ready && fill.ar_len == axi_len_t'(TILE_BEATS - 1));
  cover_longest_read :
  cover property (fill.ar_valid && fill.ar_ready && 32'(fill.ar_len) == AXI_MAX_READ_BURST - 1);

  cover_merge_pending :
  cover property (merge_pending);

  cover_error_table_full :
  cover property (pass_through);

  cover_rotation_with_fills :
  cover property (rotate.request && !mshr_idle);

  cover_fallback :
  cover property (luma_forced || chroma_forced);

  cover_luma_fill_full :
  cover property (&luma_fill_valid);

endmodule
