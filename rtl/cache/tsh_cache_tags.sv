module tsh_cache_tags
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter bit          CHROMA = 1'b0,
    parameter int unsigned SETS   = 32,
    parameter int unsigned WAYS   = 16
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       invalidate,
    input  count_t                                     oldest_count,
    input  logic                                       skip_all,
    input  logic                                       forced_valid,
    input  pin_t                                       forced_block,
    input  reach_t                                     reach,
    // windows of the lookup being walked
    input  logic                                       chunk_valid,
    input  window_t                                    chunk,
    input  pin_t                                       chunk_block,
    input  logic                                       chunk_empty,
    input  logic                                       chunk_last,
    output logic                                       chunk_take,
    output logic                                       done,
    output logic                                       abort,
    output logic                                       forced,
    output pin_t                                       forced_seen,
    output logic                                       busy,
    // errored lines of the frame
    input  error_entry_t [ERROR_ENTRIES-1:0]           error_entries,
    // misses
    output logic                                       want,
    input  logic                                       grant,
    input  logic                                       mshr_one,
    input  logic                                       mshr_two,
    output logic                                       alloc,
    output logic                                       alloc_pair,
    output line_t                                      alloc_line,
    output set_index_t                                 alloc_set,
    output way_index_t                                 alloc_way,
    output set_index_t                                 alloc_partner_set,
    output way_index_t                                 alloc_partner_way,
    // fills that have landed, indices at the width of the largest group
    input  logic                                       complete,
    // verilator lint_off UNUSEDSIGNAL
    input  set_index_t                                 complete_set,
    input  way_index_t                                 complete_way,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                       complete_errored,
    // read port probe
    input  window_t                                    probe_window,
    output logic         [         SETS-1:0]           probe_hit,
    output way_index_t   [         SETS-1:0]           probe_way,
    // line state for the read ports and the checker
    output line_state_e  [         SETS-1:0][WAYS-1:0] line_state,
    output logic         [         SETS-1:0][WAYS-1:0] line_errored
);

  localparam int unsigned CLASS_BITS = CHROMA ? 1 : 2;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned QB = SET_BITS - CLASS_BITS;
  localparam int unsigned WAY_BITS = $clog2(WAYS);
  localparam int unsigned TAG_HR_BITS = CHROMA ? HR_BITS : HR_BITS - 1;
  localparam int unsigned TAG_TC_BITS = TC_BITS - 1;
  localparam int unsigned TAG_BITS = TAG_HR_BITS + TAG_TC_BITS;
  localparam bit PAIRS = !CHROMA || window_row_bits(QB) > 0;
  localparam int unsigned STREAK_LIMIT = 3;

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;
  typedef logic [TAG_BITS-1:0] tag_t;

  function automatic tag_t stored_tag(line_t line);
    line_t tag;
    tag = tag_of(line, CHROMA);
    return {tag.hr[TAG_HR_BITS-1:0], tag.tc[TAG_TC_BITS-1:0]};
  endfunction

  function automatic line_t unpacked_tag(tag_t tag);
    line_t line;
    line.hr = hr_t'(tag[TAG_BITS-1:TAG_TC_BITS]);
    line.tc = tc_t'(tag[TAG_TC_BITS-1:0]);
    return line;
  endfunction

  function automatic way_t first_way(logic [WAYS-1:0] mask);
    way_t way;
    way = '0;
    for (int index = WAYS - 1; index >= 0; index--) begin
      if (mask[index]) way = way_t'(index);
    end
    return way;
  endfunction

  function automatic set_t first_set(logic [SETS-1:0] mask);
    set_t set;
    set = '0;
    for (int index = SETS - 1; index >= 0; index--) begin
      if (mask[index]) set = set_t'(index);
    end
    return set;
  endfunction

  // the evictable way of the highest rank, the lowest way between equals
  typedef struct packed {
    logic                 found;
    logic [RANK_BITS-1:0] rank;
    way_t                 way;
  } choice_t;

  typedef struct packed {
    logic found;
    way_t way;
  } victim_t;

  function automatic choice_t better(choice_t low, choice_t high);
    if (high.found && (!low.found || high.rank > low.rank)) begin
      return high;
    end
    return low;
  endfunction

  function automatic victim_t victim_of(logic [WAYS-1:0] evictable,
                                        logic [WAYS-1:0][RANK_BITS-1:0] level);
    choice_t [WAYS-1:0] node;
    for (int way = 0; way < WAYS; way++) begin
      node[way] = '{found: evictable[way], rank: level[way], way: way_t'(way)};
    end
    for (int span = WAYS / 2; span >= 1; span = span / 2) begin
      for (int k = 0; k < span; k++) begin
        node[k] = better(node[2*k], node[2*k+1]);
      end
    end
    return '{found: node[0].found, way: node[0].way};
  endfunction

  // tile partner in the other half-tile row, for a window aligned to an even row
  function automatic set_t partner_set(set_t set, logic odd_row);
    set_t index_mask;
    set_t index;
    index_mask = set_t'((1 << QB) - 1);
    if (!CHROMA) begin
      return set ^ set_t'(1 << (QB + 1));
    end
    index = odd_row ? set - set_t'(4) : set + set_t'(4);
    return (set & ~index_mask) | (index & index_mask);
  endfunction

  // storage
  line_state_e [SETS-1:0][WAYS-1:0]                state;
  logic        [SETS-1:0][WAYS-1:0]                errored;
  logic        [SETS-1:0][WAYS-1:0]                pinned;
  logic        [SETS-1:0][WAYS-1:0][RANK_BITS-1:0] rank;
  pin_t        [SETS-1:0][WAYS-1:0]                pin;
  tag_t        [SETS-1:0][WAYS-1:0]                tag;

  // tag write stage
  logic        [SETS-1:0]                          write_select;
  logic        [SETS-1:0]                          write_alloc;
  way_t        [SETS-1:0]                          write_way;
  pin_t                                            write_block;
  logic                                            write_first_valid;
  line_t                                           write_first_line;
  set_t                                            write_first_set;
  logic                                            write_second_valid;
  line_t                                           write_second_line;
  set_t                                            write_second_set;

  // decide stage
  logic                                            decide_valid;
  logic                                            decide_stall;
  window_t                                         decide_window;
  pin_t                                            decide_block;
  logic                                            decide_last;
  logic        [SETS-1:0]                          decide_present;
  logic        [SETS-1:0]                          decide_hit;
  way_t        [SETS-1:0]                          decide_way;
  logic        [SETS-1:0]                          decide_table;
  logic        [SETS-1:0]                          decide_odd;

  // tag read stage
  window_t                                         read_window;
  logic                                            read_empty;
  wide_line_t  [SETS-1:0]                          read_line;
  logic        [SETS-1:0]                          read_present;
  logic        [SETS-1:0]                          read_hit;
  way_t        [SETS-1:0]                          read_way;
  logic        [SETS-1:0]                          read_table;
  logic        [SETS-1:0]                          read_odd;

  assign read_window = chunk;
  assign read_empty  = chunk_empty;
  assign chunk_take  = !decide_stall;

  // an allocation being written, seen from a window
  function automatic logic [SETS-1:0] written_line(window_t window);
    logic [SETS-1:0] seen;
    seen = '0;
    if (write_first_valid && in_window(write_first_line, window, CHROMA, QB)) begin
      seen[write_first_set] = 1'b1;
    end
    if (write_second_valid && in_window(write_second_line, window, CHROMA, QB)) begin
      seen[write_second_set] = 1'b1;
    end
    return seen;
  endfunction

  logic [SETS-1:0] read_forward;
  logic [ERROR_ENTRIES-1:0] read_listed;

  assign read_forward = written_line(read_window);

  always_comb begin
    for (int entry = 0; entry < ERROR_ENTRIES; entry++) begin
      read_listed[entry] = error_entries[entry].valid && error_entries[entry].chroma == CHROMA &&
          in_window(error_entries[entry].line, read_window, CHROMA, QB);
    end
  end

  for (genvar set = 0; set < SETS; set++) begin : g_read
    logic [WAYS-1:0] match;
    logic [ERROR_ENTRIES-1:0] listed;

    assign read_line[set] = line_of_set(read_window.base, set_index_t'(set), CHROMA, QB);
    assign read_present[set] = !read_empty && in_box(read_line[set], read_window.box);
    assign read_odd[set] = read_line[set].hr[0];

    for (genvar way = 0; way < WAYS; way++) begin : g_way
      assign match[way] = state[set][way] != LINE_INVALID && tag[set][way] == stored_tag(
          narrow(read_line[set])
      ) && !(write_alloc[set] && write_way[set] == way_t'(way));
    end

    for (genvar entry = 0; entry < ERROR_ENTRIES; entry++) begin : g_entry
      assign listed[entry] = read_listed[entry] &&
          error_entries[entry].set[SET_BITS-1:0] == set_t'(set);
    end

    assign read_hit[set]   = read_present[set] && (|match || read_forward[set]);
    assign read_way[set]   = read_forward[set] ? write_way[set] : first_way(match);
    assign read_table[set] = read_present[set] && |listed;
  end

  // hit, merge or miss
  logic [SETS-1:0] decide_forward;
  logic [SETS-1:0] hit;
  way_t [SETS-1:0] way_of;
  logic            skip;
  logic [SETS-1:0] miss;
  logic [SETS-1:0] update;

  assign decide_forward = written_line(decide_window);
  assign skip = skip_all || (forced_valid && forced_block == decide_block);

  for (genvar set = 0; set < SETS; set++) begin : g_decide
    assign hit[set] = (decide_hit[set] && !(write_alloc[set] && write_way[set] == decide_way[set])) ||
        (decide_present[set] && decide_forward[set]);
    assign way_of[set] = decide_forward[set] ? write_way[set] : decide_way[set];
    assign miss[set] = decide_valid && decide_present[set] && !decide_table[set] && !skip && !hit[set];
    assign update[set] = decide_valid && decide_present[set] && !decide_table[set] && !skip &&
        hit[set];
  end

  // victim of every set, from the live state with this clock's tag write
  logic [SETS-1:0] victim_found;
  way_t [SETS-1:0] victim_way;
  logic [SETS-1:0] all_pinned;

  for (genvar set = 0; set < SETS; set++) begin : g_victim
    logic    [WAYS-1:0]                evictable;
    logic    [WAYS-1:0]                held;
    logic    [WAYS-1:0][RANK_BITS-1:0] level;
    victim_t                           best;

    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic written;
      assign written = write_select[set] && write_way[set] == way_t'(way);
      assign evictable[way] = state[set][way] != LINE_PENDING && !pinned[set][way] && !written;
      assign held[way] = pinned[set][way] || written;
      assign level[way] = state[set][way] == LINE_INVALID ? RANK_INVALID : rank[set][way];
    end

    assign best              = victim_of(evictable, level);
    assign victim_found[set] = best.found;
    assign victim_way[set]   = best.way;
    assign all_pinned[set]   = &held;
  end

  // allocation, one line or a whole tile per clock
  logic                  any_miss;
  set_t                  first;
  set_t                  partner;
  wide_line_t            first_wide;
  line_t                 first_line;
  line_t                 partner_line;
  logic       [SETS-1:0] pair_ok;
  logic       [SETS-1:0] allocated;
  logic                  remaining;
  logic                  no_victim;
  logic                  oldest_block;
  logic       [     1:0] streak;
  set_t                  streak_set;
  logic                  forced_now;

  for (genvar set = 0; set < SETS; set++) begin : g_pair
    if (PAIRS) begin : g_on
      set_t other;
      assign other = partner_set(set_t'(set), decide_odd[set]);
      assign pair_ok[set] = miss[other] && victim_found[other];
    end else begin : g_off
      assign pair_ok[set] = 1'b0;
    end
  end

  assign any_miss     = |miss;
  assign first        = first_set(miss);
  assign partner      = partner_set(first, decide_odd[first]);
  assign first_wide   = line_of_set(decide_window.base, set_index_t'(first), CHROMA, QB);
  assign first_line   = narrow(first_wide);
  assign partner_line = '{hr: first_line.hr ^ hr_t'(1), tc: first_line.tc};

  assign want         = any_miss && victim_found[first];
  assign alloc        = want && grant && mshr_one;
  assign alloc_pair   = alloc && pair_ok[first] && mshr_two;

  always_comb begin
    allocated = '0;
    if (alloc) begin
      allocated[first] = 1'b1;
    end
    if (alloc_pair) begin
      allocated[partner] = 1'b1;
    end
  end

  assign remaining = |(miss & ~allocated);

  assign alloc_line = first_line;
  assign alloc_set = set_index_t'(first);
  assign alloc_way = way_index_t'(victim_way[first]);
  assign alloc_partner_set = set_index_t'(partner);
  assign alloc_partner_way = way_index_t'(victim_way[partner]);

  // a set whose every way is pinned while its block is the oldest in flight
  // holds only that block's own lines. The lookup then completes and the
  // block's reads return the error mark, so the block passes through. The
  // streak lets the sweep refresh the set's pins for the current oldest.
  assign no_victim = any_miss && !victim_found[first];
  assign oldest_block = {1'b0, decide_block} == oldest_count;
  assign forced_now   = decide_valid && no_victim && all_pinned[first] && oldest_block &&
      streak == 2'(STREAK_LIMIT) && streak_set == first;

  assign decide_stall = decide_valid && remaining && !forced_now;
  assign done = decide_valid && !decide_stall && (decide_last || forced_now);
  assign abort = forced_now;
  assign forced = forced_now;
  assign forced_seen = decide_block;
  assign busy = decide_valid || chunk_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || invalidate) begin
      decide_valid <= 1'b0;
      streak       <= '0;
    end else begin
      if (!decide_stall) begin
        decide_valid <= chunk_valid && !forced_now;
      end
      if (decide_valid && no_victim && oldest_block && (streak == '0 || streak_set == first)) begin
        if (streak != 2'(STREAK_LIMIT)) streak <= streak + 1'b1;
      end else begin
        streak <= '0;
      end
    end
  end

  // a stalled window keeps its hits, which change only through this
  // group's own allocations and are forwarded, and it reads pins, states and
  // ranks live every clock, so it never waits on state that has cleared.
  always_ff @(posedge clk) begin
    if (!decide_stall) begin
      decide_window  <= chunk;
      decide_block   <= chunk_block;
      decide_last    <= chunk_last;
      decide_present <= read_present;
      decide_hit     <= read_hit;
      decide_way     <= read_way;
      decide_table   <= read_table;
      decide_odd     <= read_odd;
    end else begin
      decide_hit <= hit;
      decide_way <= way_of;
    end
    streak_set <= first;
  end

  // tag write stage registers
  always_ff @(posedge clk) begin
    if (!rst_n || invalidate) begin
      write_select       <= '0;
      write_alloc        <= '0;
      write_first_valid  <= 1'b0;
      write_second_valid <= 1'b0;
    end else begin
      write_select       <= update | allocated;
      write_alloc        <= allocated;
      write_first_valid  <= alloc;
      write_second_valid <= alloc_pair;
    end
  end

  always_ff @(posedge clk) begin
    for (int set = 0; set < SETS; set++) begin
      write_way[set] <= allocated[set] ? victim_way[set] : way_of[set];
    end
    write_block       <= decide_block;
    write_first_line  <= first_line;
    write_first_set   <= first;
    write_second_line <= partner_line;
    write_second_set  <= partner;
  end

  // the sweep refreshes lapsed pins and victim ranks of one set a clock, and a
  // lookup stalled on a full set has that set swept from the next clock on
  set_t scrub_set;
  set_t scrub_next;
  logic scrub_hold;
  set_t scrub_hold_set;

  assign scrub_set = scrub_hold ? scrub_hold_set : scrub_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_next <= '0;
      scrub_hold <= 1'b0;
    end else begin
      scrub_hold <= decide_valid && no_victim;
      if (!scrub_hold) begin
        scrub_next <= scrub_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    scrub_hold_set <= first;
  end

  logic [WAYS-1:0]                scrub_lapsed;
  logic [WAYS-1:0][RANK_BITS-1:0] scrub_rank;

  for (genvar way = 0; way < WAYS; way++) begin : g_scrub
    line_t scrub_line;
    assign scrub_line = line_of_tag(
        unpacked_tag(tag[scrub_set][way]), set_index_t'(scrub_set), CHROMA, QB
    );
    assign scrub_lapsed[way] = {1'b0, pin[scrub_set][way]} < oldest_count;
    assign scrub_rank[way] = rank_of(scrub_line, reach);
  end

  // line state
  always_ff @(posedge clk) begin
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (!rst_n || invalidate) begin
          state[set][way]  <= LINE_INVALID;
          pinned[set][way] <= 1'b0;
        end else begin
          if (write_select[set] && write_way[set] == way_t'(way)) begin
            pinned[set][way] <= 1'b1;
            if (write_alloc[set]) begin
              state[set][way] <= LINE_PENDING;
            end
          end else if (scrub_set == set_t'(set) && scrub_lapsed[way]) begin
            pinned[set][way] <= 1'b0;
          end
          if (complete && complete_set[SET_BITS-1:0] == set_t'(set) &&
              complete_way[WAY_BITS-1:0] == way_t'(way)) begin
            state[set][way] <= LINE_VALID;
          end
        end
      end
    end
  end

  // a pin is only ever raised, even if a lookup comes out of block order
  logic [SETS-1:0] write_raise;

  for (genvar set = 0; set < SETS; set++) begin : g_raise
    assign write_raise[set] = write_alloc[set] || write_block > pin[set][write_way[set]];
  end

  always_ff @(posedge clk) begin
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (write_select[set] && write_way[set] == way_t'(way)) begin
          if (write_raise[set]) begin
            pin[set][way] <= write_block;
          end
          if (write_alloc[set]) begin
            tag[set][way] <= stored_tag(
                (set_t'(set) == write_first_set) ? write_first_line : write_second_line
            );
            rank[set][way] <= RANK_CURRENT;
            errored[set][way] <= 1'b0;
          end
        end else if (scrub_set == set_t'(set)) begin
          rank[set][way] <= scrub_rank[way];
        end
        if (complete && complete_set[SET_BITS-1:0] == set_t'(set) &&
            complete_way[WAY_BITS-1:0] == way_t'(way)) begin
          errored[set][way] <= complete_errored;
        end
      end
    end
  end

  // read port probe, after every tag write has landed
  for (genvar set = 0; set < SETS; set++) begin : g_probe
    wide_line_t            line;
    logic       [WAYS-1:0] match;

    assign line = line_of_set(probe_window.base, set_index_t'(set), CHROMA, QB);

    for (genvar way = 0; way < WAYS; way++) begin : g_way
      assign match[way] = state[set][way] != LINE_INVALID && tag[set][way] == stored_tag(
          narrow(line)
      );
    end

    assign probe_hit[set] = in_box(line, probe_window.box) && |match;
    assign probe_way[set] = way_index_t'(first_way(match));
  end

  assign line_state   = state;
  assign line_errored = errored;

endmodule
