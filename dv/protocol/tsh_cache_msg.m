-- sizes
const
  SET_COUNT: 2;
  WAY_COUNT: 2;
  ADDRESS_COUNT: 4;
  MSHR_COUNT: 3;
  READ_COUNT: 2;
  ID_COUNT: 2;
  BLOCKS_PER_FRAME: 2;
  BLOCKS_IN_FLIGHT: 2;
  FOOTPRINT_LINES: 2;
  LINE_BEATS: 3;
  READ_LINES: 3;
  ERROR_TABLE_ENTRIES: 1;
  ERROR_ADDRESS_LOW: 1;
  ERROR_ADDRESS_HIGH: 3;
  TILE_TOP: 2;
  RUN_FIRST: 1;

type
  set_t: 0..SET_COUNT-1;
  way_t: 0..WAY_COUNT-1;
  address_t: 0..ADDRESS_COUNT-1;
  mshr_t: 0..MSHR_COUNT-1;
  read_t: 0..READ_COUNT-1;
  id_t: 0..ID_COUNT-1;
  seq_t: 0..BLOCKS_PER_FRAME-1;
  seq_count_t: 0..BLOCKS_PER_FRAME;
  slot_count_t: 0..FOOTPRINT_LINES;
  line_beat_t: 0..LINE_BEATS;
  read_line_t: 0..READ_LINES;
  read_beat_t: 0..LINE_BEATS*READ_LINES;
  frame_t: 0..1;
  table_index_t: 0..ERROR_TABLE_ENTRIES-1;
  table_count_t: 0..ERROR_TABLE_ENTRIES;

  line_state_t: enum { LINE_INVALID, LINE_PENDING, LINE_VALID };
  response_t: enum { RESP_OKAY, RESP_SLVERR };
  block_state_t: enum { BLOCK_FREE, BLOCK_LOOKUP, BLOCK_READY };
  entry_t: enum { ENTRY_NONE, ENTRY_LOOKED_UP, ENTRY_TABLE_ERROR, ENTRY_READ };
  mshr_state_t: enum { MSHR_FREE, MSHR_WAIT, MSHR_ISSUED };
  read_state_t: enum { READ_FREE, READ_OPEN, READ_QUEUED, READ_ISSUED };

  line_t: record
    state: line_state_t;
    tag: address_t;
    pinned: boolean;
    pin: seq_t;
    data_address: address_t;
    data_frame: frame_t;
    errored: boolean;
  end;

  block_t: record
    state: block_state_t;
    count: slot_count_t;
    entry: array [address_t] of entry_t;
  end;

  -- a fill line, one per line in flight
  mshr_entry_t: record
    state: mshr_state_t;
    set: set_t;
    way: way_t;
    address: address_t;
    beats: line_beat_t;
    errored: boolean;
    has_next: boolean;
    next: mshr_t;
    id: id_t;
  end;

  -- an MSHR, one per read, whose index is the read's tag
  read_entry_t: record
    state: read_state_t;
    first: mshr_t;
    current: mshr_t;
    last: mshr_t;
    lines: read_line_t;
  end;

  route_t: record
    valid: boolean;
    tag: read_t;
  end;

  memory_read_t: record
    busy: boolean;
    first_address: address_t;
    total: read_beat_t;
    sent: read_beat_t;
    frame: frame_t;
  end;

var
  cache: array [set_t] of array [way_t] of line_t;
  block: array [seq_t] of block_t;
  mshr: array [mshr_t] of mshr_entry_t;
  id_free: array [id_t] of boolean;
  route: array [id_t] of route_t;
  memory: array [id_t] of memory_read_t;
  frame: frame_t;
  oldest: seq_count_t;
  next_block: seq_count_t;
  error_table: array [table_index_t] of address_t;
  error_count: table_count_t;
  pass_through: boolean;
  error_seen: array [address_t] of boolean;
  read: array [read_t] of read_entry_t;
  open_valid: boolean;
  open_read: read_t;

-- three lines compete for set 0, lines 2 and 3 are the halves of one tile,
-- and lines 1 to 3 lie back to back in one tile row
function set_of(a: address_t): set_t;
begin
  if a = ADDRESS_COUNT - 1 then
    return 1;
  else
    return 0;
  end;
end;

function errorable(a: address_t): boolean;
begin
  return a = ERROR_ADDRESS_LOW | a = ERROR_ADDRESS_HIGH;
end;

-- cache queries
function is_pinned(l: line_t): boolean;
begin
  return l.state != LINE_INVALID & l.pinned & l.pin >= oldest;
end;

function present(a: address_t): boolean;
begin
  return exists w: way_t do
    cache[set_of(a)][w].state != LINE_INVALID & cache[set_of(a)][w].tag = a
  end;
end;

function present_valid(a: address_t): boolean;
begin
  return exists w: way_t do
    cache[set_of(a)][w].state = LINE_VALID & cache[set_of(a)][w].tag = a
  end;
end;

function in_table(a: address_t): boolean;
begin
  return exists t: table_index_t do
    t < error_count & error_table[t] = a
  end;
end;

function can_evict(s: set_t; w: way_t): boolean;
begin
  return cache[s][w].state != LINE_PENDING & !is_pinned(cache[s][w]);
end;

function free_mshrs(): 0..MSHR_COUNT;
var
  n: 0..MSHR_COUNT;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].state = MSHR_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

-- footprint of the block being looked up
function open_block(): boolean;
begin
  return next_block > 0 & block[next_block - 1].state = BLOCK_LOOKUP;
end;

function in_set(b: seq_t; s: set_t): slot_count_t;
var
  n: slot_count_t;
begin
  n := 0;
  for a: address_t do
    if block[b].entry[a] != ENTRY_NONE & set_of(a) = s then
      n := n + 1;
    end;
  end;
  return n;
end;

function may_add(b: seq_t; a: address_t; lines: slot_count_t): boolean;
begin
  return block[b].entry[a] = ENTRY_NONE
    & block[b].count + lines <= FOOTPRINT_LINES
    & in_set(b, set_of(a)) < WAY_COUNT;
end;

procedure add_entry(b: seq_t; a: address_t; marked: boolean);
begin
  if marked then
    block[b].entry[a] := ENTRY_TABLE_ERROR;
  else
    block[b].entry[a] := ENTRY_LOOKED_UP;
  end;
  block[b].count := block[b].count + 1;
end;

-- a pin moves only to a newer block
procedure pin_line(a: address_t; b: seq_t);
begin
  for w: way_t do
    if cache[set_of(a)][w].state != LINE_INVALID & cache[set_of(a)][w].tag = a then
      if !cache[set_of(a)][w].pinned | cache[set_of(a)][w].pin < b then
        cache[set_of(a)][w].pinned := true;
        cache[set_of(a)][w].pin := b;
      end;
    end;
  end;
end;

function allocate(s: set_t; w: way_t; a: address_t; b: seq_t): mshr_t;
var
  found: boolean;
  m: mshr_t;
begin
  if !can_evict(s, w) then
    error "victim pinned or pending";
  end;
  found := false;
  for n: mshr_t do
    if !found & mshr[n].state = MSHR_FREE then
      found := true;
      m := n;
    end;
  end;
  if !found then
    error "no free MSHR";
  end;
  clear cache[s][w];
  cache[s][w].state := LINE_PENDING;
  cache[s][w].tag := a;
  cache[s][w].pinned := true;
  cache[s][w].pin := b;
  clear mshr[m];
  mshr[m].state := MSHR_WAIT;
  mshr[m].set := s;
  mshr[m].way := w;
  mshr[m].address := a;
  return m;
end;

function free_reads(): 0..READ_COUNT;
var
  n: 0..READ_COUNT;
begin
  n := 0;
  for r: read_t do
    if read[r].state = READ_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

-- an open read takes the allocation if it continues the run
function joins(a: address_t; lines: read_line_t): boolean;
begin
  return open_valid
    & a >= RUN_FIRST & mshr[read[open_read].last].address >= RUN_FIRST
    & a = mshr[read[open_read].last].address + 1
    & read[open_read].lines + lines <= READ_LINES;
end;

function may_place(a: address_t; lines: read_line_t): boolean;
begin
  return joins(a, lines) | free_reads() >= 1;
end;

procedure close_read();
begin
  if open_valid then
    read[open_read].state := READ_QUEUED;
    open_valid := false;
  end;
end;

-- m is the first fill line of the allocation and n its last
procedure place(m: mshr_t; n: mshr_t; lines: read_line_t);
var
  found: boolean;
  r: read_t;
begin
  if joins(mshr[m].address, lines) then
    r := open_read;
    mshr[read[r].last].has_next := true;
    mshr[read[r].last].next := m;
    read[r].last := n;
    read[r].lines := read[r].lines + lines;
  else
    close_read();
    found := false;
    for q: read_t do
      if !found & read[q].state = READ_FREE then
        found := true;
        r := q;
      end;
    end;
    if !found then
      error "no free MSHR for a new read";
    end;
    read[r].state := READ_OPEN;
    read[r].first := m;
    read[r].current := m;
    read[r].last := n;
    read[r].lines := lines;
    open_read := r;
    open_valid := true;
  end;
end;

-- error table
procedure record_error(a: address_t);
begin
  error_seen[a] := true;
  if !in_table(a) then
    if error_count < ERROR_TABLE_ENTRIES then
      error_table[error_count] := a;
      error_count := error_count + 1;
    else
      pass_through := true;
    end;
  end;
end;

-- fill beat delivered by the arbiter
procedure fill_beat(m: mshr_t; i: id_t; a: address_t; f: frame_t; r: response_t);
var
  s: set_t;
  w: way_t;
begin
  if mshr[m].state != MSHR_ISSUED | mshr[m].id != i then
    error "read beat for an MSHR that did not issue it";
  end;
  if a != mshr[m].address | f != frame then
    error "read beat carries another line";
  end;
  mshr[m].beats := mshr[m].beats + 1;
  if r = RESP_SLVERR then
    mshr[m].errored := true;
  end;

  if mshr[m].beats = LINE_BEATS then
    s := mshr[m].set;
    w := mshr[m].way;
    if cache[s][w].state != LINE_PENDING | cache[s][w].tag != a then
      error "fill lands in a line it does not own";
    end;
    cache[s][w].state := LINE_VALID;
    cache[s][w].data_address := a;
    cache[s][w].data_frame := f;
    cache[s][w].errored := mshr[m].errored;
    if mshr[m].errored then
      record_error(a);
    end;
  end;
end;

startstate "reset"
begin
  clear cache;
  clear block;
  clear mshr;
  for i: id_t do
    id_free[i] := true;
  end;
  clear route;
  clear memory;
  frame := 0;
  oldest := 0;
  next_block := 0;
  clear error_table;
  error_count := 0;
  pass_through := false;
  clear error_seen;
  clear read;
  open_valid := false;
  open_read := 0;
end;

-- block sequencing
rule "start block"
  next_block < BLOCKS_PER_FRAME
  & next_block - oldest < BLOCKS_IN_FLIGHT
  & !open_block()
==>
begin
  block[next_block].state := BLOCK_LOOKUP;
  next_block := next_block + 1;
end;

rule "close footprint"
  open_block() & block[next_block - 1].count > 0
==>
begin
  block[next_block - 1].state := BLOCK_READY;
end;

-- lapsed pins are cleared only to keep the state space small
rule "retire"
  oldest < next_block
  & block[oldest].state = BLOCK_READY
  & (forall a: address_t do
       block[oldest].entry[a] = ENTRY_NONE | block[oldest].entry[a] = ENTRY_READ
     end)
==>
begin
  clear block[oldest];
  oldest := oldest + 1;
  for s: set_t do
    for w: way_t do
      if cache[s][w].pinned & cache[s][w].pin < oldest then
        cache[s][w].pinned := false;
        cache[s][w].pin := 0;
      end;
    end;
  end;
end;

-- lookup that allocates nothing: hit, merge, errored address or pass-through
ruleset a: address_t do
  rule "lookup"
    open_block()
    & may_add(next_block - 1, a, 1)
    & (pass_through | in_table(a) | present(a))
  ==>
  var
    b: seq_t;
  begin
    b := next_block - 1;
    if pass_through | in_table(a) then
      add_entry(b, a, true);
    else
      pin_line(a, b);
      add_entry(b, a, false);
    end;
  end;
end;

-- miss, three-beat read
ruleset a: address_t; w: way_t do
  rule "lookup miss"
    open_block()
    & may_add(next_block - 1, a, 1)
    & !pass_through & !in_table(a) & !present(a)
    & can_evict(set_of(a), w)
    & free_mshrs() >= 1
    & may_place(a, 1)
  ==>
  var
    b: seq_t;
    m: mshr_t;
  begin
    b := next_block - 1;
    m := allocate(set_of(a), w, a, b);
    place(m, m, 1);
    add_entry(b, a, false);
  end;
end;

-- both halves of a tile miss for the same block in one decision
ruleset w: way_t; v: way_t do
  rule "lookup miss whole tile"
    open_block()
    & may_add(next_block - 1, TILE_TOP, 2)
    & may_add(next_block - 1, TILE_TOP + 1, 2)
    & !pass_through
    & !in_table(TILE_TOP) & !present(TILE_TOP)
    & !in_table(TILE_TOP + 1) & !present(TILE_TOP + 1)
    & can_evict(set_of(TILE_TOP), w)
    & can_evict(set_of(TILE_TOP + 1), v)
    & free_mshrs() >= 2
    & may_place(TILE_TOP, 2)
  ==>
  var
    b: seq_t;
    m: mshr_t;
    p: mshr_t;
  begin
    b := next_block - 1;
    m := allocate(set_of(TILE_TOP), w, TILE_TOP, b);
    p := allocate(set_of(TILE_TOP + 1), v, TILE_TOP + 1, b);
    mshr[m].has_next := true;
    mshr[m].next := p;
    place(m, p, 2);
    add_entry(b, TILE_TOP, false);
    add_entry(b, TILE_TOP + 1, false);
  end;
end;

-- an open read may close at any time, which covers every wait rule
rule "close read"
  open_valid
==>
begin
  close_read();
end;

-- read issue through the arbiter, first free ID
ruleset r: read_t do
  rule "issue read"
    read[r].state = READ_QUEUED
    & (exists n: id_t do id_free[n] end)
  ==>
  var
    i: id_t;
    found: boolean;
    l: mshr_t;
  begin
    found := false;
    for n: id_t do
      if !found & id_free[n] then
        found := true;
        i := n;
      end;
    end;
    if memory[i].busy | route[i].valid then
      error "read ID reused while outstanding";
    end;
    id_free[i] := false;
    route[i].valid := true;
    route[i].tag := r;
    read[r].state := READ_ISSUED;
    memory[i].busy := true;
    memory[i].sent := 0;
    memory[i].frame := frame;
    memory[i].first_address := mshr[read[r].first].address;
    memory[i].total := LINE_BEATS * read[r].lines;
    l := read[r].first;
    for k: read_line_t do
      if k < read[r].lines then
        if mshr[l].state != MSHR_WAIT then
          error "line of a queued read not waiting";
        end;
        mshr[l].state := MSHR_ISSUED;
        mshr[l].id := i;
        if k + 1 < read[r].lines then
          if !mshr[l].has_next then
            error "read broken before its last line";
          end;
          l := mshr[l].next;
        end;
      end;
    end;
    if l != read[r].last then
      error "read does not end at its last line";
    end;
  end;
end;

-- read data beats of any ID in any order. SLVERR is offered on the first beat
-- of each line only, because the cache ORs the responses of a line's beats.
ruleset i: id_t; r: response_t do
  rule "read beat"
    memory[i].busy & memory[i].sent < memory[i].total
    & (r = RESP_OKAY
       | (memory[i].sent % LINE_BEATS = 0
          & errorable(memory[i].first_address + memory[i].sent / LINE_BEATS)))
  ==>
  var
    a: address_t;
    f: frame_t;
    last: boolean;
    t: mshr_t;
    m: mshr_t;
  begin
    a := memory[i].first_address + memory[i].sent / LINE_BEATS;
    f := memory[i].frame;
    memory[i].sent := memory[i].sent + 1;
    last := memory[i].sent = memory[i].total;
    if last then
      clear memory[i];
    end;

    if !route[i].valid then
      error "read beat with no outstanding read";
    end;
    t := route[i].tag;
    if read[t].state != READ_ISSUED then
      error "read beat for an MSHR that is not outstanding";
    end;
    m := read[t].current;
    fill_beat(m, i, a, f, r);
    if last != (m = read[t].last & mshr[m].beats = LINE_BEATS) then
      error "RLAST on the wrong beat";
    end;

    -- the link is taken before the fill line frees, and the MSHR frees last
    if mshr[m].beats = LINE_BEATS then
      if m != read[t].last then
        if !mshr[m].has_next then
          error "read runs past its last line";
        end;
        read[t].current := mshr[m].next;
      end;
      clear mshr[m];
    end;
    if last then
      clear read[t];
      clear route[i];
      id_free[i] := true;
    end;
  end;
end;

-- a block may retire without reading a line it looked up, as for a
-- refinement offset that the search never evaluates
ruleset b: seq_t; a: address_t do
  rule "leave line unread"
    b >= oldest & b < next_block
    & block[b].state = BLOCK_READY
    & block[b].entry[a] = ENTRY_LOOKED_UP
  ==>
  begin
    block[b].entry[a] := ENTRY_READ;
  end;
end;

-- read by the matcher or the MC fetch
ruleset b: seq_t; a: address_t do
  rule "read line"
    b >= oldest & b < next_block
    & (block[b].entry[a] = ENTRY_TABLE_ERROR
       | (block[b].entry[a] = ENTRY_LOOKED_UP & present_valid(a)))
  ==>
  var
    marked: boolean;
  begin
    if block[b].entry[a] = ENTRY_TABLE_ERROR then
      marked := true;
    else
      marked := false;
      for w: way_t do
        if cache[set_of(a)][w].state = LINE_VALID & cache[set_of(a)][w].tag = a then
          if !is_pinned(cache[set_of(a)][w]) | cache[set_of(a)][w].pin < b then
            error "read of a line not pinned for its block";
          end;
          if cache[set_of(a)][w].data_address != a | cache[set_of(a)][w].data_frame != frame then
            error "read returns data of another fill";
          end;
          marked := cache[set_of(a)][w].errored;
        end;
      end;
    end;
    if error_seen[a] & !marked then
      error "errored address read as clean";
    end;
    block[b].entry[a] := ENTRY_READ;
  end;
end;

-- buffer rotation
rule "rotate"
  oldest = BLOCKS_PER_FRAME & next_block = BLOCKS_PER_FRAME
  & (forall m: mshr_t do mshr[m].state = MSHR_FREE end)
  & (forall r: read_t do read[r].state = READ_FREE end)
  & (forall i: id_t do id_free[i] end)
==>
begin
  clear cache;
  clear block;
  clear error_table;
  error_count := 0;
  pass_through := false;
  clear error_seen;
  frame := 1 - frame;
  oldest := 0;
  next_block := 0;
end;

-- ownership
invariant "footprint lines stay resident"
  forall b: seq_t do forall a: address_t do
    (b >= oldest & b < next_block & block[b].entry[a] = ENTRY_LOOKED_UP) -> present(a)
  end end;

invariant "one line per address"
  forall s: set_t do forall w: way_t do forall v: way_t do
    (w != v & cache[s][w].state != LINE_INVALID & cache[s][v].state != LINE_INVALID)
    -> cache[s][w].tag != cache[s][v].tag
  end end end;

invariant "pending line has its MSHR"
  forall s: set_t do forall w: way_t do
    cache[s][w].state = LINE_PENDING
    -> exists m: mshr_t do
         mshr[m].state != MSHR_FREE & mshr[m].set = s & mshr[m].way = w
       end
  end end;

-- data
invariant "no line of another frame"
  forall s: set_t do forall w: way_t do
    cache[s][w].state = LINE_VALID -> cache[s][w].data_frame = frame
  end end;

-- responses and IDs
invariant "ID pool matches outstanding reads"
  forall i: id_t do
    (id_free[i] = !route[i].valid) & (memory[i].busy = route[i].valid)
  end;

invariant "issued fill line has its read outstanding"
  forall m: mshr_t do
    mshr[m].state = MSHR_ISSUED
    -> (route[mshr[m].id].valid & read[route[mshr[m].id].tag].state = READ_ISSUED)
  end;

invariant "one open read"
  forall r: read_t do
    read[r].state = READ_OPEN -> (open_valid & open_read = r)
  end;

invariant "issued MSHR has its ID"
  forall r: read_t do
    read[r].state = READ_ISSUED
    -> exists i: id_t do route[i].valid & route[i].tag = r end
  end;
