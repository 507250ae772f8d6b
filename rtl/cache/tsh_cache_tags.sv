module tsh_cache_tags
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter bit          CHROMA  = 1'b0,
    parameter int unsigned SETS    = 32,
    parameter int unsigned WAYS    = 16,
    parameter int unsigned HISTORY = 8,
    parameter int unsigned PROBES  = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             invalidate,
    input  count_t                           oldest_count,
    input  logic                             skip_all,
    input  logic                             forced_valid,
    input  pin_t                             forced_block,
    input  reach_t                           reach,
    // lookup steps
    input  logic                             step_valid,
    input  step_t                            step,
    input  pin_t                             step_block,
    input  logic                             step_empty,
    input  logic                             step_last,
    input  logic         [      HISTORY-1:0] seen_valid,
    input  box_t         [      HISTORY-1:0] seen_box,
    output logic                             step_take,
    output logic                             done,
    output logic                             abort,
    output logic                             forced,
    output pin_t                             forced_seen,
    output logic                             busy,
    // errored lines of the frame
    input  error_entry_t [ERROR_ENTRIES-1:0] error_entries,
    // misses
    output logic                             want,
    input  logic                             grant,
    input  logic                             mshr_one,
    input  logic                             mshr_two,
    output logic                             alloc,
    output logic                             alloc_pair,
    output line_t                            alloc_line,
    output set_index_t                       alloc_set,
    output way_index_t                       alloc_way,
    output set_index_t                       alloc_partner_set,
    output way_index_t                       alloc_partner_way,
    // landed fills
    input  logic                             complete,
    // verilator lint_off UNUSEDSIGNAL
    input  set_index_t                       complete_set,
    input  way_index_t                       complete_way,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             complete_errored,
    // probes, two per class bank
    input  line_t        [       PROBES-1:0] probe_line,
    output logic         [       PROBES-1:0] probe_hit,
    output way_index_t   [       PROBES-1:0] probe_way,
    output logic         [       PROBES-1:0] probe_pending,
    output logic         [       PROBES-1:0] probe_errored
);

  localparam int unsigned CLASS_BITS = CHROMA ? 1 : 2;
  localparam int unsigned CLASSES = 1 << CLASS_BITS;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned CLASS_SET_BITS = SET_BITS - CLASS_BITS;
  localparam int unsigned DEPTH = SETS / CLASSES;
  localparam int unsigned WAY_BITS = $clog2(WAYS);
  localparam int unsigned TAG_HR_BITS = CHROMA ? HR_BITS : HR_BITS - 1;
  localparam int unsigned TAG_TC_BITS = TC_BITS - 1;
  localparam int unsigned TAG_BITS = TAG_HR_BITS + TAG_TC_BITS;
  localparam int unsigned COLUMNS = step_columns(CHROMA);
  localparam int unsigned ROWS = step_rows(CHROMA, CLASS_SET_BITS);
  localparam int unsigned SLOTS = COLUMNS * ROWS;
  localparam int unsigned SLOT_BITS = $clog2(SLOTS);
  localparam int unsigned STREAK_LIMIT = 3;

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [SLOT_BITS-1:0] slot_t;

  // slot to tile mapping
  function automatic int unsigned slot_class(int unsigned k);
    int unsigned column;
    column = k / ROWS;
    return CHROMA ? column % 2 : 2 * (k % ROWS) + column % 2;
  endfunction

  function automatic wide_line_t slot_line(line_t base, int unsigned k);
    wide_line_t line;
    line.tc = {1'b0, base.tc} + (TC_BITS + 1)'(k / ROWS);
    line.hr = {1'b0, base.hr} + (HR_BITS + 1)'(k % ROWS);
    return line;
  endfunction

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

  // set read per slot
  function automatic set_t slot_set(wide_line_t line, int unsigned k);
    set_t index;
    index = set_t'(set_of(narrow(line), CHROMA, CLASS_SET_BITS)) & set_t'(DEPTH - 1);
    return set_t'(slot_class(k) * DEPTH) | index;
  endfunction

  // highest-rank evictable way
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
    choice_t choice;
    if (high.found && (!low.found || high.rank > low.rank)) begin
      choice = high;
    end else begin
      choice = low;
    end
    return choice;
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

  // storage
  line_state_e [ SETS-1:0][WAYS-1:0]                state;
  logic        [ SETS-1:0][WAYS-1:0]                errored;
  logic        [ SETS-1:0][WAYS-1:0]                pinned;
  logic        [ SETS-1:0][WAYS-1:0][RANK_BITS-1:0] rank;
  pin_t        [ SETS-1:0][WAYS-1:0]                pin;
  tag_t        [ SETS-1:0][WAYS-1:0]                tag;

  // tag write stage
  logic        [SLOTS-1:0]                          write_valid;
  logic        [SLOTS-1:0]                          write_alloc;
  way_t        [SLOTS-1:0]                          write_way;
  set_t        [SLOTS-1:0]                          write_set;
  line_t                                            write_base;
  pin_t                                             write_block;

  // tag writes per set
  logic        [ SETS-1:0]                          set_written;
  logic        [ SETS-1:0]                          set_allocated;
  way_t        [ SETS-1:0]                          set_written_way;
  tag_t        [ SETS-1:0]                          set_written_tag;

  always_comb begin
    set_written     = '0;
    set_allocated   = '0;
    set_written_way = '0;
    set_written_tag = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (write_valid[k]) begin
        set_written[write_set[k]]     = 1'b1;
        set_allocated[write_set[k]]   = write_alloc[k];
        set_written_way[write_set[k]] = write_way[k];
        set_written_tag[write_set[k]] = stored_tag(narrow(slot_line(write_base, k)));
      end
    end
  end

  // allocation in flight
  function automatic logic allocating(wide_line_t line);
    logic seen;
    seen = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (write_valid[k] && write_alloc[k] && slot_line(write_base, k) == line) seen = 1'b1;
    end
    return seen;
  endfunction

  function automatic way_t allocated_way(wide_line_t line);
    way_t way;
    way = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (write_valid[k] && write_alloc[k] && slot_line(write_base, k) == line) way = write_way[k];
    end
    return way;
  endfunction

  function automatic logic listed(wide_line_t line);
    logic found;
    found = 1'b0;
    for (int entry = 0; entry < ERROR_ENTRIES; entry++) begin
      if (error_entries[entry].valid && error_entries[entry].chroma == CHROMA && widen(
              error_entries[entry].line
          ) == line) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic seen_before(wide_line_t line);
    logic found;
    found = 1'b0;
    for (int entry = 0; entry < HISTORY; entry++) begin
      if (seen_valid[entry] && in_box(line, seen_box[entry])) found = 1'b1;
    end
    return found;
  endfunction

  // decide stage
  logic              decide_valid;
  logic              decide_stall;
  line_t             decide_base;
  pin_t              decide_block;
  logic              decide_last;
  logic  [SLOTS-1:0] decide_present;
  logic  [SLOTS-1:0] decide_hit;
  way_t  [SLOTS-1:0] decide_way;
  logic  [SLOTS-1:0] decide_table;

  // tag read stage
  logic  [SLOTS-1:0] read_present;
  logic  [SLOTS-1:0] read_hit;
  way_t  [SLOTS-1:0] read_way;
  logic  [SLOTS-1:0] read_table;

  assign step_take = !decide_stall;

  for (genvar k = 0; k < SLOTS; k++) begin : g_read
    wide_line_t            line;
    set_t                  set;
    logic       [WAYS-1:0] match;
    logic                  forward;
    way_t                  forward_way;

    assign line = slot_line(step.base, k);
    assign set = slot_set(line, k);
    assign read_present[k] = step_valid && !step_empty && in_box(
        line, step.box
    ) && !seen_before(
        line
    );
    assign forward = allocating(line);
    assign forward_way = allocated_way(line);

    for (genvar way = 0; way < WAYS; way++) begin : g_way
      assign match[way] = state[set][way] != LINE_INVALID && tag[set][way] == stored_tag(
          narrow(line)
      ) && !(set_allocated[set] && set_written_way[set] == way_t'(way));
    end

    assign read_hit[k]   = read_present[k] && (|match || forward);
    assign read_way[k]   = forward ? forward_way : way_t'(lowest_set(PICK_WIDTH'(match)));
    assign read_table[k] = read_present[k] && listed(line);
  end

  // hit, merge or miss
  wide_line_t [SLOTS-1:0] line_of;
  set_t       [SLOTS-1:0] set_of_slot;
  logic       [SLOTS-1:0] hit;
  way_t       [SLOTS-1:0] way_of;
  logic                   skip;
  logic       [SLOTS-1:0] miss;
  logic       [SLOTS-1:0] update;

  assign skip = skip_all || (forced_valid && forced_block == decide_block);

  for (genvar k = 0; k < SLOTS; k++) begin : g_decide
    logic forward;
    way_t forward_way;
    logic evicted;

    assign line_of[k] = slot_line(decide_base, k);
    assign set_of_slot[k] = slot_set(line_of[k], k);
    assign forward = allocating(line_of[k]);
    assign forward_way = allocated_way(line_of[k]);
    assign evicted = set_allocated[set_of_slot[k]] &&
        set_written_way[set_of_slot[k]] == decide_way[k];

    assign hit[k] = (decide_hit[k] && !evicted) || (decide_present[k] && forward);
    assign way_of[k] = forward ? forward_way : decide_way[k];
    assign miss[k] = decide_valid && decide_present[k] && !decide_table[k] && !skip && !hit[k];
    assign update[k] = decide_valid && decide_present[k] && !decide_table[k] && !skip && hit[k];
  end

  // victims with write bypass
  logic [SLOTS-1:0] victim_found;
  way_t [SLOTS-1:0] victim_way;
  logic [SLOTS-1:0] all_pinned;

  for (genvar k = 0; k < SLOTS; k++) begin : g_victim
    logic    [WAYS-1:0]                evictable;
    logic    [WAYS-1:0]                held;
    logic    [WAYS-1:0][RANK_BITS-1:0] level;
    victim_t                           best;
    set_t                              set;

    assign set = set_of_slot[k];

    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic written;
      assign written = set_written[set] && set_written_way[set] == way_t'(way);
      assign evictable[way] = state[set][way] != LINE_PENDING && !pinned[set][way] && !written;
      assign held[way] = pinned[set][way] || written;
      assign level[way] = state[set][way] == LINE_INVALID ? RANK_INVALID : rank[set][way];
    end

    assign best            = victim_of(evictable, level);
    assign victim_found[k] = best.found;
    assign victim_way[k]   = best.way;
    assign all_pinned[k]   = &held;
  end

  // allocation, line or tile
  logic              any_miss;
  slot_t             first;
  slot_t             partner;
  logic  [SLOTS-1:0] pair_ok;
  logic  [SLOTS-1:0] allocated;
  logic              remaining;
  logic              no_victim;
  logic              oldest_block;
  logic  [      1:0] streak;
  set_t              streak_set;
  logic              forced_now;

  // tile pairs with next slot
  for (genvar k = 0; k < SLOTS; k++) begin : g_pair
    if (ROWS == 2 && k % 2 == 0) begin : g_on
      assign pair_ok[k] = miss[k+1] && victim_found[k+1];
    end else begin : g_off
      assign pair_ok[k] = 1'b0;
    end
  end

  assign any_miss   = |miss;
  assign first      = slot_t'(lowest_set(PICK_WIDTH'(miss)));
  assign partner    = (ROWS == 2) ? first | slot_t'(1) : first;

  assign want       = any_miss && victim_found[first];
  assign alloc      = want && grant && mshr_one;
  assign alloc_pair = alloc && pair_ok[first] && mshr_two;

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

  assign alloc_line = narrow(line_of[first]);
  assign alloc_set = set_index_t'(set_of_slot[first]);
  assign alloc_way = way_index_t'(victim_way[first]);
  assign alloc_partner_set = set_index_t'(set_of_slot[partner]);
  assign alloc_partner_way = way_index_t'(victim_way[partner]);

  // a set with every way pinned by the oldest block completes its lookup
  // with the error mark, so that block passes through
  assign no_victim = any_miss && !victim_found[first];
  assign oldest_block = {1'b0, decide_block} == oldest_count;
  assign forced_now = decide_valid && no_victim && all_pinned[first] && oldest_block &&
      streak == 2'(STREAK_LIMIT) && streak_set == set_of_slot[first];

  assign decide_stall = decide_valid && remaining && !forced_now;
  assign done = decide_valid && !decide_stall && (decide_last || forced_now);
  assign abort = forced_now;
  assign forced = forced_now;
  assign forced_seen = decide_block;
  assign busy = decide_valid || step_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || invalidate) begin
      decide_valid <= 1'b0;
      streak       <= '0;
    end else begin
      if (!decide_stall) begin
        decide_valid <= step_valid && !forced_now;
      end
      if (decide_valid && no_victim && oldest_block &&
          (streak == '0 || streak_set == set_of_slot[first])) begin
        if (streak != 2'(STREAK_LIMIT)) streak <= streak + 1'b1;
      end else begin
        streak <= '0;
      end
    end
  end

  // stalled step
  always_ff @(posedge clk) begin
    if (!decide_stall) begin
      decide_base    <= step.base;
      decide_block   <= step_block;
      decide_last    <= step_last;
      decide_present <= read_present;
      decide_hit     <= read_hit;
      decide_way     <= read_way;
      decide_table   <= read_table;
    end else begin
      decide_hit <= hit;
      decide_way <= way_of;
    end
    streak_set <= set_of_slot[first];
  end

  // tag write stage registers
  always_ff @(posedge clk) begin
    if (!rst_n || invalidate) begin
      write_valid <= '0;
      write_alloc <= '0;
    end else begin
      write_valid <= update | allocated;
      write_alloc <= allocated;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      write_way[k] <= allocated[k] ? victim_way[k] : way_of[k];
      write_set[k] <= set_of_slot[k];
    end
    write_base  <= decide_base;
    write_block <= decide_block;
  end

  // sweep, one set per clock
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
    scrub_hold_set <= set_of_slot[first];
  end

  logic [WAYS-1:0]                scrub_lapsed;
  logic [WAYS-1:0][RANK_BITS-1:0] scrub_rank;

  for (genvar way = 0; way < WAYS; way++) begin : g_scrub
    line_t scrub_line;
    assign scrub_line = line_of_tag(
        unpacked_tag(tag[scrub_set][way]), set_index_t'(scrub_set), CHROMA, CLASS_SET_BITS
    );
    assign scrub_lapsed[way] = {1'b0, pin[scrub_set][way]} < oldest_count;
    assign scrub_rank[way] = rank_of(scrub_line, reach);
  end

  // line state, lookup over sweep
  always_ff @(posedge clk) begin
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (!rst_n || invalidate) begin
          state[set][way]  <= LINE_INVALID;
          pinned[set][way] <= 1'b0;
        end else begin
          if (set_written[set] && set_written_way[set] == way_t'(way)) begin
            pinned[set][way] <= 1'b1;
            if (set_allocated[set]) begin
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

  // pins are only raised, even for a lookup out of block order
  logic [SETS-1:0] write_raise;

  for (genvar set = 0; set < SETS; set++) begin : g_raise
    assign write_raise[set] = set_allocated[set] || write_block > pin[set][set_written_way[set]];
  end

  always_ff @(posedge clk) begin
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (set_written[set] && set_written_way[set] == way_t'(way)) begin
          if (write_raise[set]) begin
            pin[set][way] <= write_block;
          end
          if (set_allocated[set]) begin
            tag[set][way] <= set_written_tag[set];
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

  // read port probes
  for (genvar probe = 0; probe < PROBES; probe++) begin : g_probe
    localparam int unsigned CLASS = probe / 2;

    tsh_cache_probe #(
        .CHROMA(CHROMA),
        .DEPTH (DEPTH),
        .WAYS  (WAYS)
    ) u_probe (
        .state  (state[CLASS*DEPTH+:DEPTH]),
        .errored(errored[CLASS*DEPTH+:DEPTH]),
        .tag    (tag[CLASS*DEPTH+:DEPTH]),
        .line   (probe_line[probe]),
        .hit    (probe_hit[probe]),
        .way    (probe_way[probe]),
        .pending(probe_pending[probe]),
        .bad    (probe_errored[probe])
    );
  end

endmodule
