-- sizes
const
  SET_COUNT: 2;
  WAY_COUNT: 2;
  ADDRESS_COUNT: 4;
  MSHR_COUNT: 3;
  ID_COUNT: 2;
  BLOCKS_PER_FRAME: 2;
  BLOCKS_IN_FLIGHT: 2;
  FOOTPRINT_LINES: 2;
  LINE_BEATS: 3;
  TILE_BEATS: 6;
  ERROR_TABLE_ENTRIES: 1;
  ERROR_ADDRESS_LOW: 1;
  ERROR_ADDRESS_HIGH: 3;
  TILE_TOP: 2;

type
  set_t: 0..SET_COUNT-1;
  way_t: 0..WAY_COUNT-1;
  address_t: 0..ADDRESS_COUNT-1;
  mshr_t: 0..MSHR_COUNT-1;
  id_t: 0..ID_COUNT-1;
  seq_t: 0..BLOCKS_PER_FRAME-1;
  seq_count_t: 0..BLOCKS_PER_FRAME;
  slot_count_t: 0..FOOTPRINT_LINES;
  line_beat_t: 0..LINE_BEATS;
  read_beat_t: 0..TILE_BEATS;
  frame_t: 0..1;
  table_index_t: 0..ERROR_TABLE_ENTRIES-1;
  table_count_t: 0..ERROR_TABLE_ENTRIES;

  line_state_t: enum { LINE_INVALID, LINE_PENDING, LINE_VALID };
  response_t: enum { RESP_OKAY, RESP_SLVERR };
  block_state_t: enum { BLOCK_FREE, BLOCK_LOOKUP, BLOCK_READY };
  entry_t: enum { ENTRY_NONE, ENTRY_LOOKED_UP, ENTRY_TABLE_ERROR, ENTRY_READ };
  mshr_state_t: enum { MSHR_FREE, MSHR_WAIT, MSHR_ISSUED };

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

  mshr_entry_t: record
    state: mshr_state_t;
    set: set_t;
    way: way_t;
    address: address_t;
    beats: line_beat_t;
    errored: boolean;
    leader: boolean;
    has_partner: boolean;
    partner: mshr_t;
    id: id_t;
  end;

  route_t: record
    valid: boolean;
    first: mshr_t;
    has_second: boolean;
    second: mshr_t;
    beats: read_beat_t;
    total: read_beat_t;
  end;

  memory_read_t: record
    busy: boolean;
    first_address: address_t;
    second_address: address_t;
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

-- three lines compete for set 0, and lines 2 and 3 are the halves of one tile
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
  mshr[m].leader := true;
  return m;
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
    clear mshr[m];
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
  ==>
  var
    b: seq_t;
    m: mshr_t;
  begin
    b := next_block - 1;
    m := allocate(set_of(a), w, a, b);
    add_entry(b, a, false);
  end;
end;

-- both halves of a tile miss for the same block: one six-beat read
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
  ==>
  var
    b: seq_t;
    m: mshr_t;
    p: mshr_t;
  begin
    b := next_block - 1;
    m := allocate(set_of(TILE_TOP), w, TILE_TOP, b);
    p := allocate(set_of(TILE_TOP + 1), v, TILE_TOP + 1, b);
    mshr[m].has_partner := true;
    mshr[m].partner := p;
    mshr[p].leader := false;
    add_entry(b, TILE_TOP, false);
    add_entry(b, TILE_TOP + 1, false);
  end;
end;

-- read issue through the arbiter, first free ID
ruleset m: mshr_t do
  rule "issue read"
    mshr[m].state = MSHR_WAIT & mshr[m].leader
    & (exists n: id_t do id_free[n] end)
  ==>
  var
    p: mshr_t;
    i: id_t;
    found: boolean;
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
    mshr[m].state := MSHR_ISSUED;
    mshr[m].id := i;
    route[i].valid := true;
    route[i].beats := 0;
    route[i].first := m;
    memory[i].busy := true;
    memory[i].sent := 0;
    memory[i].frame := frame;
    memory[i].first_address := mshr[m].address;
    if mshr[m].has_partner then
      p := mshr[m].partner;
      if mshr[p].state != MSHR_WAIT | mshr[p].leader then
        error "partner MSHR not waiting";
      end;
      mshr[p].state := MSHR_ISSUED;
      mshr[p].id := i;
      route[i].total := TILE_BEATS;
      route[i].has_second := true;
      route[i].second := p;
      memory[i].total := TILE_BEATS;
      memory[i].second_address := mshr[p].address;
    else
      route[i].total := LINE_BEATS;
      route[i].has_second := false;
      memory[i].total := LINE_BEATS;
      memory[i].second_address := mshr[m].address;
    end;
  end;
end;

-- read data beats of any ID in any order. SLVERR is offered on the first beat
-- of each line only, because the cache ORs the responses of a line's beats.
ruleset i: id_t; r: response_t do
  rule "read beat"
    memory[i].busy & memory[i].sent < memory[i].total
    & (r = RESP_OKAY
       | (memory[i].sent = 0 & errorable(memory[i].first_address))
       | (memory[i].sent = LINE_BEATS & errorable(memory[i].second_address)))
  ==>
  var
    a: address_t;
    f: frame_t;
    last: boolean;
    m: mshr_t;
  begin
    if memory[i].sent < LINE_BEATS then
      a := memory[i].first_address;
    else
      a := memory[i].second_address;
    end;
    f := memory[i].frame;
    memory[i].sent := memory[i].sent + 1;
    last := memory[i].sent = memory[i].total;
    if last then
      clear memory[i];
    end;

    if !route[i].valid then
      error "read beat with no outstanding read";
    end;
    if route[i].beats < LINE_BEATS then
      m := route[i].first;
    else
      if !route[i].has_second then
        error "read beat past the end of a three-beat read";
      end;
      m := route[i].second;
    end;
    route[i].beats := route[i].beats + 1;
    if last != (route[i].beats = route[i].total) then
      error "RLAST on the wrong beat";
    end;
    fill_beat(m, i, a, f, r);
    if last then
      clear route[i];
      id_free[i] := true;
    end;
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

invariant "issued MSHR has its read outstanding"
  forall m: mshr_t do
    mshr[m].state = MSHR_ISSUED -> route[mshr[m].id].valid
  end;
