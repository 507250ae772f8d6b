-- sizes
const
  SET_COUNT: 2;
  WAY_COUNT: 2;
  ADDRESS_COUNT: 4;
  MSHR_COUNT: 2;
  ID_COUNT: 2;
  BLOCKS_PER_FRAME: 2;
  FOOTPRINT_LINES: 2;
  LINE_ROWS: 2;
  FILL_BUFFER_ROWS: 2;
  ERROR_ADDRESS: 2;
  IDLE: ADDRESS_COUNT;
  CLOSE: ADDRESS_COUNT + 1;

type
  set_t: 0..SET_COUNT-1;
  way_t: 0..WAY_COUNT-1;
  address_t: 0..ADDRESS_COUNT-1;
  mshr_t: 0..MSHR_COUNT-1;
  id_t: 0..ID_COUNT-1;
  seq_t: 0..BLOCKS_PER_FRAME-1;
  seq_count_t: 0..BLOCKS_PER_FRAME;
  count_t: 0..FOOTPRINT_LINES;
  row_t: 0..LINE_ROWS-1;
  row_count_t: 0..LINE_ROWS;
  slot_t: 0..FILL_BUFFER_ROWS-1;
  frame_t: 0..1;

  line_state_t: enum { LINE_INVALID, LINE_PENDING, LINE_VALID };
  block_state_t: enum { BLOCK_FREE, BLOCK_LOOKUP, BLOCK_READY };
  entry_t: enum { ENTRY_NONE, ENTRY_ISSUED, ENTRY_LOOKED_UP, ENTRY_TABLE_ERROR, ENTRY_READ };
  mshr_state_t: enum { MSHR_FREE, MSHR_WAIT, MSHR_ISSUED };

  tag_t: record
    state: line_state_t;
    tag: address_t;
    pinned: boolean;
    pin: seq_t;
    errored: boolean;
  end;

  row_data_t: record
    address: address_t;
    frame: frame_t;
  end;

  decide_stage_t: record
    valid: boolean;
    block: seq_t;
    address: address_t;
    table_hit: boolean;
    snapshot: array [way_t] of tag_t;
  end;

  write_stage_t: record
    valid: boolean;
    block: seq_t;
    address: address_t;
    way: way_t;
    allocate: boolean;
    entry: tag_t;
  end;

  mshr_entry_t: record
    state: mshr_state_t;
    set: set_t;
    way: way_t;
    address: address_t;
    beats: row_count_t;
    written: row_count_t;
    errored: boolean;
    id: id_t;
  end;

  buffer_row_t: record
    valid: boolean;
    mshr: mshr_t;
    set: set_t;
    way: way_t;
    row: row_t;
    data: row_data_t;
  end;

  memory_read_t: record
    busy: boolean;
    mshr: mshr_t;
    address: address_t;
    sent: row_count_t;
    frame: frame_t;
  end;

  block_t: record
    state: block_state_t;
    count: count_t;
    entry: array [address_t] of entry_t;
  end;

var
  tags: array [set_t] of array [way_t] of tag_t;
  data: array [set_t] of array [way_t] of array [row_t] of row_data_t;
  decide: decide_stage_t;
  write: write_stage_t;
  mshr: array [mshr_t] of mshr_entry_t;
  id_free: array [id_t] of boolean;
  memory: array [id_t] of memory_read_t;
  fill_buffer: array [slot_t] of buffer_row_t;
  block: array [seq_t] of block_t;
  oldest: seq_count_t;
  next_block: seq_count_t;
  frame: frame_t;
  table_valid: boolean;
  table_address: address_t;
  error_seen: array [address_t] of boolean;

-- three lines compete for set 0
function set_of(a: address_t): set_t;
begin
  if a = ADDRESS_COUNT - 1 then
    return 1;
  else
    return 0;
  end;
end;

function pinned_now(t: tag_t): boolean;
begin
  return t.state != LINE_INVALID & t.pinned & t.pin >= oldest;
end;

function in_table(a: address_t): boolean;
begin
  return table_valid & table_address = a;
end;

function open_block(): boolean;
begin
  return next_block > 0 & block[next_block - 1].state = BLOCK_LOOKUP;
end;

function in_set(b: seq_t; s: set_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for a: address_t do
    if block[b].entry[a] != ENTRY_NONE & set_of(a) = s then
      n := n + 1;
    end;
  end;
  return n;
end;

-- a new line of the footprint, or the same line again as overlapping regions do
function may_look_up(a: address_t): boolean;
var
  b: seq_t;
begin
  if !open_block() then
    return false;
  end;
  b := next_block - 1;
  return block[b].entry[a] = ENTRY_ISSUED
    | block[b].entry[a] = ENTRY_LOOKED_UP
    | (block[b].entry[a] = ENTRY_NONE
       & block[b].count < FOOTPRINT_LINES
       & in_set(b, set_of(a)) < WAY_COUNT);
end;

function readable(b: seq_t): boolean;
begin
  return b >= oldest & b < next_block
    & exists a: address_t do
        block[b].entry[a] = ENTRY_LOOKED_UP | block[b].entry[a] = ENTRY_TABLE_ERROR
      end;
end;

function buffer_full(): boolean;
begin
  return forall k: slot_t do fill_buffer[k].valid end;
end;

-- line state and error table change only once every row is in the banks
procedure complete_line(m: mshr_t);
var
  s: set_t;
  w: way_t;
begin
  s := mshr[m].set;
  w := mshr[m].way;
  if tags[s][w].state != LINE_PENDING | tags[s][w].tag != mshr[m].address then
    error "fill completes a line it does not own";
  end;
  tags[s][w].state := LINE_VALID;
  tags[s][w].errored := mshr[m].errored;
  if mshr[m].errored then
    error_seen[mshr[m].address] := true;
    if !table_valid then
      table_valid := true;
      table_address := mshr[m].address;
    end;
  end;
  clear mshr[m];
end;

startstate "reset"
begin
  clear tags;
  clear data;
  clear decide;
  clear write;
  clear mshr;
  for i: id_t do
    id_free[i] := true;
  end;
  clear memory;
  clear fill_buffer;
  clear block;
  block[0].state := BLOCK_LOOKUP;
  oldest := 0;
  next_block := 1;
  frame := 0;
  table_valid := false;
  table_address := 0;
  clear error_seen;
end;

-- one clock with its inputs: a lookup (an address, IDLE or CLOSE), a read beat
-- (0 none, 1 OKAY, 2 SLVERR) on ID i, and a read (0 none, else block read - 1
-- reads its first line and leaves bank idle_bank free)
ruleset lookup: 0..CLOSE; beat: 0..2; i: id_t; read: 0..BLOCKS_PER_FRAME; idle_bank: row_t do
  rule "clock"
    (lookup = IDLE
     | (lookup = CLOSE & open_block() & block[next_block - 1].count > 0)
     | (lookup < IDLE & may_look_up(lookup)))
    & (beat = 0 | (memory[i].busy & (beat = 1 | (memory[i].sent = 0 & memory[i].address = ERROR_ADDRESS))))
    & (beat != 0 | i = 0)
    & (read = 0 | readable(read - 1))
    & (read != 0 | idle_bank = 0)
  ==>
  var
    start_tags: array [set_t] of array [way_t] of tag_t;
    busy: array [row_t] of boolean;
    written: write_stage_t;
    entry: tag_t;
    rb: seq_t;
    ra: address_t;
    s: set_t;
    w: way_t;
    m: mshr_t;
    k: slot_t;
    found: boolean;
    hit: boolean;
    stall: boolean;
    allocate: boolean;
  begin
    start_tags := tags;
    for r: row_t do
      busy[r] := false;
    end;

    -- read port, held off while the fill buffer is full
    if read != 0 & !buffer_full() then
      rb := read - 1;
      found := false;
      for a: address_t do
        if !found & (block[rb].entry[a] = ENTRY_LOOKED_UP | block[rb].entry[a] = ENTRY_TABLE_ERROR) then
          found := true;
          ra := a;
        end;
      end;
      if block[rb].entry[ra] = ENTRY_TABLE_ERROR then
        block[rb].entry[ra] := ENTRY_READ;
      else
        s := set_of(ra);
        hit := false;
        for v: way_t do
          if tags[s][v].state != LINE_INVALID & tags[s][v].tag = ra then
            hit := true;
            w := v;
          end;
        end;
        if !hit then
          error "read misses a line of its footprint";
        end;
        if tags[s][w].state = LINE_VALID then
          if !pinned_now(tags[s][w]) | tags[s][w].pin < rb then
            error "read of a line not pinned for its block";
          end;
          for r: row_t do
            if r != idle_bank then
              busy[r] := true;
              if data[s][w][r].address != ra | data[s][w][r].frame != frame then
                error "read returns a row of another fill";
              end;
            end;
          end;
          if error_seen[ra] & !tags[s][w].errored then
            error "errored address read as clean";
          end;
          block[rb].entry[ra] := ENTRY_READ;
        end;
      end;
    end;

    -- fill rows into banks the read leaves idle
    for r: row_t do
      if !busy[r] then
        found := false;
        for q: slot_t do
          if !found & fill_buffer[q].valid & fill_buffer[q].row = r then
            found := true;
            k := q;
          end;
        end;
        if found then
          m := fill_buffer[k].mshr;
          data[fill_buffer[k].set][fill_buffer[k].way][r] := fill_buffer[k].data;
          clear fill_buffer[k];
          mshr[m].written := mshr[m].written + 1;
          if mshr[m].written = LINE_ROWS then
            complete_line(m);
          end;
        end;
      end;
    end;

    -- read beat, one row per beat
    if beat != 0 then
      m := memory[i].mshr;
      if mshr[m].state != MSHR_ISSUED | mshr[m].id != i then
        error "read beat for an MSHR that did not issue it";
      end;
      if memory[i].address != mshr[m].address | memory[i].frame != frame then
        error "read beat carries another line";
      end;
      found := false;
      for q: slot_t do
        if !found & !fill_buffer[q].valid then
          found := true;
          k := q;
        end;
      end;
      if !found then
        error "fill buffer overflows, R is never held off";
      end;
      fill_buffer[k].valid := true;
      fill_buffer[k].mshr := m;
      fill_buffer[k].set := mshr[m].set;
      fill_buffer[k].way := mshr[m].way;
      fill_buffer[k].row := mshr[m].beats;
      fill_buffer[k].data.address := memory[i].address;
      fill_buffer[k].data.frame := memory[i].frame;
      mshr[m].beats := mshr[m].beats + 1;
      if beat = 2 then
        mshr[m].errored := true;
      end;
      memory[i].sent := memory[i].sent + 1;
      if memory[i].sent = LINE_ROWS then
        clear memory[i];
        id_free[i] := true;
      end;
    end;

    -- tag write stage. A hit writes only the pin, so a fill completing on the
    -- same entry in this clock keeps its state.
    written := write;
    if write.valid then
      s := set_of(write.address);
      if write.allocate then
        tags[s][write.way] := write.entry;
        clear data[s][write.way];
      elsif !tags[s][write.way].pinned | tags[s][write.way].pin < write.entry.pin then
        tags[s][write.way].pinned := true;
        tags[s][write.way].pin := write.entry.pin;
      end;
      if block[write.block].entry[write.address] = ENTRY_ISSUED then
        block[write.block].entry[write.address] := ENTRY_LOOKED_UP;
      end;
      clear write;
    end;

    -- decide stage with the tag write of this clock forwarded
    stall := false;
    if decide.valid then
      s := set_of(decide.address);
      if written.valid & set_of(written.address) = s then
        decide.snapshot[written.way] := tags[s][written.way];
      end;
      if decide.table_hit then
        if block[decide.block].entry[decide.address] = ENTRY_ISSUED then
          block[decide.block].entry[decide.address] := ENTRY_TABLE_ERROR;
        end;
      else
        hit := false;
        for v: way_t do
          if decide.snapshot[v].state != LINE_INVALID & decide.snapshot[v].tag = decide.address then
            hit := true;
            w := v;
          end;
        end;
        if hit then
          entry := decide.snapshot[w];
          if !entry.pinned | entry.pin < decide.block then
            entry.pinned := true;
            entry.pin := decide.block;
          end;
          allocate := false;
        else
          found := false;
          for v: way_t do
            if !found & decide.snapshot[v].state != LINE_PENDING & !pinned_now(decide.snapshot[v]) then
              found := true;
              w := v;
            end;
          end;
          hit := false;
          for n: mshr_t do
            if !hit & mshr[n].state = MSHR_FREE then
              hit := true;
              m := n;
            end;
          end;
          if !found | !hit then
            stall := true;
          else
            if tags[s][w].state = LINE_PENDING | pinned_now(tags[s][w]) then
              error "victim pinned or pending";
            end;
            mshr[m].state := MSHR_WAIT;
            mshr[m].set := s;
            mshr[m].way := w;
            mshr[m].address := decide.address;
            clear entry;
            entry.state := LINE_PENDING;
            entry.tag := decide.address;
            entry.pinned := true;
            entry.pin := decide.block;
            allocate := true;
          end;
        end;
        if !stall then
          write.valid := true;
          write.block := decide.block;
          write.address := decide.address;
          write.way := w;
          write.allocate := allocate;
          write.entry := entry;
        end;
      end;

      -- a stalled lookup reads its set again, or it would wait on stale state
      if stall then
        for v: way_t do
          decide.snapshot[v] := tags[s][v];
        end;
      else
        clear decide;
      end;
    end;

    -- tag read stage. The tag write of this clock is forwarded and a fill
    -- completion is not, which only makes the decide stage more careful.
    if lookup < IDLE & !stall then
      decide.valid := true;
      decide.block := next_block - 1;
      decide.address := lookup;
      decide.table_hit := in_table(lookup);
      s := set_of(lookup);
      for v: way_t do
        if written.valid & set_of(written.address) = s & written.way = v then
          decide.snapshot[v] := tags[s][v];
        else
          decide.snapshot[v] := start_tags[s][v];
        end;
      end;
      if block[next_block - 1].entry[lookup] = ENTRY_NONE then
        block[next_block - 1].entry[lookup] := ENTRY_ISSUED;
        block[next_block - 1].count := block[next_block - 1].count + 1;
      end;
    end;
    if open_block() & (lookup = CLOSE | block[next_block - 1].count = FOOTPRINT_LINES) then
      block[next_block - 1].state := BLOCK_READY;
    end;

    -- arbiter, one read per clock
    found := false;
    for n: mshr_t do
      if !found & mshr[n].state = MSHR_WAIT then
        found := true;
        m := n;
      end;
    end;
    if found then
      hit := false;
      for j: id_t do
        if !hit & id_free[j] then
          hit := true;
          if memory[j].busy then
            error "read ID reused while outstanding";
          end;
          id_free[j] := false;
          memory[j].busy := true;
          memory[j].mshr := m;
          memory[j].address := mshr[m].address;
          memory[j].sent := 0;
          memory[j].frame := frame;
          mshr[m].state := MSHR_ISSUED;
          mshr[m].id := j;
        end;
      end;
    end;

    -- retire, lapsed pins cleared only to keep the state space small
    if oldest < next_block & block[oldest].state = BLOCK_READY
       & (forall a: address_t do block[oldest].entry[a] = ENTRY_NONE | block[oldest].entry[a] = ENTRY_READ end) then
      clear block[oldest];
      oldest := oldest + 1;
      for t: set_t do
        for v: way_t do
          if tags[t][v].pinned & tags[t][v].pin < oldest then
            tags[t][v].pinned := false;
            tags[t][v].pin := 0;
          end;
        end;
      end;
    end;

    -- next block
    if !open_block() & next_block < BLOCKS_PER_FRAME then
      block[next_block].state := BLOCK_LOOKUP;
      next_block := next_block + 1;
    end;
  end;
end;

-- buffer rotation once every fill has landed
rule "rotate"
  oldest = BLOCKS_PER_FRAME & next_block = BLOCKS_PER_FRAME
  & !decide.valid & !write.valid
  & (forall n: mshr_t do mshr[n].state = MSHR_FREE end)
  & (forall j: id_t do id_free[j] end)
==>
begin
  if exists k: slot_t do fill_buffer[k].valid end then
    error "fill rows left over at rotation";
  end;
  clear tags;
  clear data;
  clear block;
  block[0].state := BLOCK_LOOKUP;
  oldest := 0;
  next_block := 1;
  table_valid := false;
  table_address := 0;
  clear error_seen;
  frame := 1 - frame;
end;

-- ownership
invariant "footprint lines stay resident"
  forall b: seq_t do forall a: address_t do
    (b >= oldest & b < next_block & block[b].entry[a] = ENTRY_LOOKED_UP)
    -> exists v: way_t do tags[set_of(a)][v].state != LINE_INVALID & tags[set_of(a)][v].tag = a end
  end end;

invariant "one line per address"
  forall s: set_t do
    !(tags[s][0].state != LINE_INVALID & tags[s][1].state != LINE_INVALID & tags[s][0].tag = tags[s][1].tag)
  end;

invariant "pending line has its MSHR"
  forall s: set_t do forall v: way_t do
    tags[s][v].state = LINE_PENDING
    -> exists n: mshr_t do mshr[n].state != MSHR_FREE & mshr[n].set = s & mshr[n].way = v end
  end end;

-- responses and IDs
invariant "ID pool matches outstanding reads"
  forall j: id_t do
    id_free[j] = !memory[j].busy
  end;
