-- sizes
const
  SET_COUNT: 2;
  WAY_COUNT: 2;
  ADDRESS_COUNT: 4;
  MSHR_COUNT: 2;
  ID_COUNT: 1;
  BLOCKS_PER_FRAME: 2;
  FOOTPRINT_LINES: 2;
  LINE_ROWS: 2;
  FILL_BUFFER_ROWS: 2;
  IDLE: 0;
  STEPS: 7;
  CLOSE: STEPS + 1;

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
  entry_t: enum { ENTRY_NONE, ENTRY_ISSUED, ENTRY_DECIDED, ENTRY_LOOKED_UP, ENTRY_READING,
                  ENTRY_READ };
  mshr_state_t: enum { MSHR_FREE, MSHR_WAIT, MSHR_ISSUED };

  tag_t: record
    state: line_state_t;
    tag: address_t;
    pinned: boolean;
    pin: seq_t;
  end;

  row_data_t: record
    address: address_t;
    frame: frame_t;
  end;

  -- one slot per set, as the class banks give one set of each bank to a step
  -- the hit and way are compared in the tag read stage, the rest is read live
  decide_slot_t: record
    present: boolean;
    address: address_t;
    hit: boolean;
    way: way_t;
  end;

  decide_stage_t: record
    valid: boolean;
    block: seq_t;
    slot: array [set_t] of decide_slot_t;
  end;

  write_slot_t: record
    valid: boolean;
    address: address_t;
    way: way_t;
    allocate: boolean;
  end;

  write_stage_t: record
    block: seq_t;
    slot: array [set_t] of write_slot_t;
  end;

  -- a read waiting in the tag stage of the read port
  held_stage_t: record
    valid: boolean;
    block: seq_t;
    address: address_t;
  end;

  -- bank stage of the read port, which keeps the set and way found by its probe
  bank_stage_t: record
    valid: boolean;
    block: seq_t;
    address: address_t;
    set: set_t;
    way: way_t;
    pending: boolean;
  end;

  mshr_entry_t: record
    state: mshr_state_t;
    set: set_t;
    way: way_t;
    address: address_t;
    beats: row_count_t;
    written: row_count_t;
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
  held: held_stage_t;
  bank: bank_stage_t;
  mshr: array [mshr_t] of mshr_entry_t;
  id_free: array [id_t] of boolean;
  memory: array [id_t] of memory_read_t;
  fill_buffer: array [slot_t] of buffer_row_t;
  block: array [seq_t] of block_t;
  oldest: seq_count_t;
  next_block: seq_count_t;
  frame: frame_t;
  region_open: boolean;

-- three lines compete for set 0
function set_of(a: address_t): set_t;
begin
  if a = ADDRESS_COUNT - 1 then
    return 1;
  else
    return 0;
  end;
end;

-- the line a step places in a set: step mod 4 picks 0, 1 or 2 in set 0, step / 4 picks 3
function step_has(step: 0..CLOSE; s: set_t): boolean;
begin
  if s = 0 then
    return step % 4 != 0;
  else
    return step / 4 != 0;
  end;
end;

function step_line(step: 0..CLOSE; s: set_t): address_t;
begin
  if s = 0 then
    return step % 4 - 1;
  else
    return ADDRESS_COUNT - 1;
  end;
end;

function pinned_now(t: tag_t): boolean;
begin
  return t.state != LINE_INVALID & t.pinned & t.pin >= oldest;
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

-- a line that an earlier region of the block has decided is dropped
function duplicate(b: seq_t; a: address_t): boolean;
begin
  return block[b].entry[a] != ENTRY_NONE & block[b].entry[a] != ENTRY_ISSUED;
end;

-- A step of new lines and lines already decided, as overlapping regions give. A line in
-- the decide stage is never named again, because regions of a block are taken one after
-- the other and a region names a line once. A new region waits for the last step of the
-- region before it to be decided.
function may_step(step: 0..CLOSE): boolean;
var
  b: seq_t;
  n: 0..SET_COUNT;
begin
  if !open_block() | (!region_open & decide.valid) then
    return false;
  end;
  b := next_block - 1;
  n := 0;
  for s: set_t do
    if step_has(step, s) then
      if block[b].entry[step_line(step, s)] = ENTRY_ISSUED then
        return false;
      end;
      if block[b].entry[step_line(step, s)] = ENTRY_NONE then
        if in_set(b, s) >= WAY_COUNT then
          return false;
        end;
        n := n + 1;
      end;
    end;
  end;
  return block[b].count + n <= FOOTPRINT_LINES;
end;

-- a block reads only once its lookups are complete, as the matcher and the MC fetch do
function readable(b: seq_t): boolean;
begin
  return b >= oldest & b < next_block & block[b].state = BLOCK_READY
    & exists a: address_t do
        block[b].entry[a] = ENTRY_LOOKED_UP
      end;
end;

function buffer_full(): boolean;
begin
  return forall k: slot_t do fill_buffer[k].valid end;
end;

-- the line turns valid only once every row is in the banks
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
  clear mshr[m];
end;

startstate "reset"
begin
  clear tags;
  clear data;
  clear decide;
  clear write;
  clear held;
  clear bank;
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
  region_open := false;
end;

-- One clock with its inputs: a lookup step (IDLE, a step 1..STEPS that may end its
-- region, or CLOSE), a read beat (0 none, 1 OKAY) on ID i, a read (0 none, else block
-- read - 1 reads its first line not yet read, and the bank stage leaves bank idle_bank
-- free).
ruleset lookup: 0..CLOSE; last: boolean; beat: 0..1; i: id_t; read: 0..BLOCKS_PER_FRAME;
        idle_bank: row_t do
  rule "clock"
    (lookup = IDLE
     | (lookup = CLOSE & open_block() & !region_open & block[next_block - 1].count > 0)
     | (lookup != CLOSE & lookup != IDLE & may_step(lookup)))
    & (last | (lookup != IDLE & lookup != CLOSE))
    & (beat = 0 | memory[i].busy)
    & (beat != 0 | i = 0)
    & (read = 0 | readable(read - 1))
    & (bank.valid | idle_bank = 0)
  ==>
  var
    start_tags: array [set_t] of array [way_t] of tag_t;
    busy: array [row_t] of boolean;
    completed: array [set_t] of array [way_t] of boolean;
    written: write_stage_t;
    probe: bank_stage_t;
    entry: tag_t;
    rb: seq_t;
    ra: address_t;
    a: address_t;
    s: set_t;
    w: way_t;
    m: mshr_t;
    k: slot_t;
    found: boolean;
    hit: boolean;
    free: boolean;
    stall: boolean;
    allocated: boolean;
    allocate: boolean;
  begin
    start_tags := tags;
    for r: row_t do
      busy[r] := false;
    end;
    clear completed;
    clear probe;

    -- bank stage, held off while the fill buffer is full or a line is pending
    if bank.valid then
      rb := bank.block;
      ra := bank.address;
      if !bank.pending & !buffer_full() then
        s := bank.set;
        w := bank.way;
        if tags[s][w].state != LINE_VALID | tags[s][w].tag != ra then
          error "read of a line that is not valid";
        end;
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
        block[rb].entry[ra] := ENTRY_READ;
        clear bank;
      end;
    end;

    -- Tag stage of the read port. A held read is probed in the clock in which it moves
    -- to the bank stage, and a new read enters behind it.
    if held.valid & !bank.valid then
      rb := held.block;
      ra := held.address;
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
      probe.valid := true;
      probe.block := rb;
      probe.address := ra;
      probe.set := s;
      probe.way := w;
      probe.pending := tags[s][w].state = LINE_PENDING;
      clear held;
    end;
    if read != 0 & !held.valid then
      rb := read - 1;
      found := false;
      for b: address_t do
        if !found & block[rb].entry[b] = ENTRY_LOOKED_UP then
          found := true;
          ra := b;
        end;
      end;
      held.valid := true;
      held.block := rb;
      held.address := ra;
      block[rb].entry[ra] := ENTRY_READING;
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
            completed[mshr[m].set][mshr[m].way] := true;
            complete_line(m);
          end;
        end;
      end;
    end;

    -- a completion clears the wait of the read on its set and way, and the probe of the
    -- same clock counts it as done
    if bank.valid & completed[bank.set][bank.way] then
      bank.pending := false;
    end;
    if probe.valid then
      if completed[probe.set][probe.way] then
        probe.pending := false;
      end;
      bank := probe;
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
      memory[i].sent := memory[i].sent + 1;
      if memory[i].sent = LINE_ROWS then
        clear memory[i];
        id_free[i] := true;
      end;
    end;

    -- tag write stage, one slot per set. A hit writes only the pin, so a fill completing
    -- on the same entry in this clock keeps its state.
    written := write;
    for t: set_t do
      if write.slot[t].valid then
        w := write.slot[t].way;
        if write.slot[t].allocate then
          clear tags[t][w];
          tags[t][w].state := LINE_PENDING;
          tags[t][w].tag := write.slot[t].address;
          tags[t][w].pinned := true;
          tags[t][w].pin := write.block;
          clear data[t][w];
        elsif !tags[t][w].pinned | tags[t][w].pin < write.block then
          tags[t][w].pinned := true;
          tags[t][w].pin := write.block;
        end;
        a := write.slot[t].address;
        if block[write.block].entry[a] = ENTRY_DECIDED then
          block[write.block].entry[a] := ENTRY_LOOKED_UP;
        end;
      end;
    end;
    clear write;

    -- decide stage with the tag write of this clock forwarded. Every hit is decided at
    -- once, and the lowest slot that misses allocates, one line a clock.
    stall := false;
    allocated := false;
    if decide.valid then
      write.block := decide.block;
      for t: set_t do
        if decide.slot[t].present then
          a := decide.slot[t].address;
          if written.slot[t].valid & written.slot[t].allocate then
            if decide.slot[t].hit & written.slot[t].way = decide.slot[t].way then
              decide.slot[t].hit := false;
            end;
            if written.slot[t].address = a then
              decide.slot[t].hit := true;
              decide.slot[t].way := written.slot[t].way;
            end;
          end;
          allocate := false;
          hit := decide.slot[t].hit;
          w := decide.slot[t].way;
          if !hit & allocated then
            stall := true;
          elsif !hit then
            found := false;
            for v: way_t do
              if !found & tags[t][v].state != LINE_PENDING & !tags[t][v].pinned
                 & !(written.slot[t].valid & written.slot[t].way = v) then
                found := true;
                w := v;
              end;
            end;
            free := false;
            for n: mshr_t do
              if !free & mshr[n].state = MSHR_FREE then
                free := true;
                m := n;
              end;
            end;
            if !found | !free then
              stall := true;
            else
              mshr[m].state := MSHR_WAIT;
              mshr[m].set := t;
              mshr[m].way := w;
              mshr[m].address := a;
              allocate := true;
              allocated := true;
            end;
          end;
          if hit | allocate then
            write.slot[t].valid := true;
            write.slot[t].address := a;
            write.slot[t].way := w;
            write.slot[t].allocate := allocate;
            block[decide.block].entry[a] := ENTRY_DECIDED;
            decide.slot[t].present := false;
          end;
        end;
      end;
      if !stall then
        clear decide;
      end;
    end;

    -- tag read stage. The tag write of this clock is forwarded and a fill completion is
    -- not, which only makes the decide stage more careful. Lines an earlier region of the
    -- block has decided are dropped.
    if lookup != IDLE & lookup != CLOSE & !stall then
      rb := next_block - 1;
      decide.valid := true;
      decide.block := rb;
      for t: set_t do
        if step_has(lookup, t) & !duplicate(rb, step_line(lookup, t)) then
          a := step_line(lookup, t);
          decide.slot[t].present := true;
          decide.slot[t].address := a;
          decide.slot[t].hit := false;
          for v: way_t do
            if written.slot[t].valid & written.slot[t].way = v then
              entry := tags[t][v];
            else
              entry := start_tags[t][v];
            end;
            if entry.state != LINE_INVALID & entry.tag = a then
              decide.slot[t].hit := true;
              decide.slot[t].way := v;
            end;
          end;
          if block[rb].entry[a] = ENTRY_NONE then
            block[rb].count := block[rb].count + 1;
          end;
          block[rb].entry[a] := ENTRY_ISSUED;
        end;
      end;
      region_open := !last;
    end;
    if open_block() & !region_open & (lookup = CLOSE | block[next_block - 1].count = FOOTPRINT_LINES) then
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

    -- retire, lapsed pins cleared at once to keep the state space small
    if oldest < next_block & block[oldest].state = BLOCK_READY
       & (forall b: address_t do block[oldest].entry[b] = ENTRY_NONE | block[oldest].entry[b] = ENTRY_READ end) then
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
  & !decide.valid & !held.valid & !bank.valid
  & (forall t: set_t do !write.slot[t].valid end)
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
  frame := 1 - frame;
end;

-- ownership
invariant "footprint lines stay resident"
  forall b: seq_t do forall a: address_t do
    (b >= oldest & b < next_block & (block[b].entry[a] = ENTRY_LOOKED_UP | block[b].entry[a] = ENTRY_READING))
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
