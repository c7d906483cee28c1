-- SIZES
const
  SLOT_COUNT: 1;
  GEN_COUNT: 1;       -- generation numbers, wrapping
  KEY_COUNT: 3;       -- keys 0 and 1 share address 0
  ADDR_COUNT: 2;
  WAY_COUNT: 2;       -- one set
  MSHR_COUNT: 2;
  BEAT_COUNT: 2;      -- beats of a burst
  WORD_COUNT: 1;      -- words of the M plane
  VERSION_MAX: 1;
  OWED_MAX: 4;

type
  slot_t: 0..SLOT_COUNT-1;
  gen_t: 0..GEN_COUNT-1;
  key_t: 0..KEY_COUNT-1;
  addr_t: 0..ADDR_COUNT-1;
  way_t: 0..WAY_COUNT-1;
  id_t: 0..MSHR_COUNT-1;
  beats_t: 0..BEAT_COUNT;
  words_t: 0..WORD_COUNT;
  version_t: 0..VERSION_MAX;
  owed_t: 0..OWED_MAX;

  -- An entry is abstracted to its header and a version that every commit steps.
  entry_t: record
    valid: boolean;
    key: key_t;
    version: version_t;
  end;

  kind_t: enum {SCHED, PREFETCH, LEARN};
  outcome_t: enum {NONE, PRESENT, BAD};

  lookup_t: record
    kind: kind_t;
    key: key_t;
    slot: slot_t;
    gen: gen_t;
    stale: boolean;     -- its job has left the slot, not seen by the design
  end;

  line_state_t: enum {INVALID, FILLING, VALID, WRITING};
  line_t: record
    state: line_state_t;
    addr: addr_t;
    data: entry_t;
    readers: 0..2;      -- expander and a fill owner waiting for it
    held: boolean;      -- learner pin
  end;

  mshr_t: record
    busy: boolean;
    addr: addr_t;
    way: way_t;
    ar_sent: boolean;
    beats: beats_t;
    owner: lookup_t;
    filled: boolean;    -- line valid, owner waiting for the expander
  end;

  expander_t: record
    busy: boolean;
    way: way_t;
    lookup: lookup_t;
    words: words_t;
  end;

  stage_t: record
    valid: boolean;
    lookup: lookup_t;
  end;

  slot_phase_t: enum {FREE, RUN};
  slot_rec_t: record
    phase: slot_phase_t;
    key: key_t;
    gen: gen_t;
    live: boolean;
    lookup_pending: boolean;
    prefetch_pending: boolean;
    looked_up: boolean;
    owed: owed_t;       -- results still to come for lookups of this slot
  end;

  learner_state_t: enum {L_IDLE, L_SEND, L_WAIT, L_HOLD, L_WRITE, L_WAIT_B};
  learner_t: record
    state: learner_state_t;
    key: key_t;
    way: way_t;
    outcome: outcome_t;
  end;

  writeback_t: record
    busy: boolean;
    way: way_t;
    addr: addr_t;
    data: entry_t;
    aw_sent: boolean;
    w_sent: boolean;
  end;

  -- The slave reads the entry when it sends the last beat, no write of it can be in flight then.
  read_burst_t: record
    active: boolean;
    addr: addr_t;
    beats: beats_t;
  end;

  write_burst_t: record
    active: boolean;
    addr: addr_t;
    data: entry_t;
    aw: boolean;
    w: boolean;
    landed: boolean;
  end;

var
  -- DRAM SLAVE
  memory: array[addr_t] of entry_t;
  committed: array[addr_t] of version_t;  -- version of the last OKAY write
  reads: array[id_t] of read_burst_t;
  stray_reads: array[id_t] of read_burst_t;
  write: write_burst_t;
  stray_write: write_burst_t;
  resets_left: 0..1;

  -- CACHE
  lines: array[way_t] of line_t;
  lru: way_t;
  mshrs: array[id_t] of mshr_t;
  stage: stage_t;
  expander: expander_t;
  writeback: writeback_t;

  -- SCHEDULER AND LEARNER
  slots: array[slot_t] of slot_rec_t;
  learner: learner_t;

-- HELPERS
function address_of(key: key_t): addr_t;
begin
  if key <= 1 then return 0; end;
  return key - 1;
end;

function other_way(way: way_t): way_t;
begin
  return WAY_COUNT - 1 - way;
end;

function pinned(way: way_t): boolean;
begin
  return lines[way].state = FILLING | lines[way].state = WRITING
       | lines[way].readers > 0 | lines[way].held;
end;

function line_of(addr: addr_t; state: line_state_t): boolean;
begin
  for w: way_t do
    if lines[w].state = state & lines[w].addr = addr then return true; end;
  end;
  return false;
end;

function way_of(addr: addr_t): way_t;
begin
  for w: way_t do
    if lines[w].state != INVALID & lines[w].addr = addr then return w; end;
  end;
  error "no line for address";
end;

function outcome_for(data: entry_t; key: key_t): outcome_t;
begin
  if data.valid & data.key = key then return PRESENT; end;
  return NONE;
end;

procedure clear_line(way: way_t);
begin
  lines[way].state := INVALID;
  undefine lines[way].addr;
  undefine lines[way].data;
end;

procedure clear_mshr(id: id_t);
begin
  undefine mshrs[id];
  mshrs[id].busy := false;
end;

procedure clear_stage();
begin
  undefine stage;
  stage.valid := false;
end;

-- A result reaches the scheduler, which keeps it only for a live lookup of the slot's current
-- generation.
procedure deliver_result(lookup: lookup_t);
begin
  assert slots[lookup.slot].owed > 0 "result for a slot that owes none";
  slots[lookup.slot].owed := slots[lookup.slot].owed - 1;
  if slots[lookup.slot].phase = RUN & slots[lookup.slot].live
     & slots[lookup.slot].gen = lookup.gen then
    assert !lookup.stale "slot made ready on another job's result";
    slots[lookup.slot].live := false;
  end;
end;

procedure deliver_answer(outcome: outcome_t);
begin
  assert learner.state = L_WAIT "answer the learner does not wait for";
  learner.outcome := outcome;
  if outcome = BAD then
    learner.state := L_HOLD;
    undefine learner.way;
  else
    learner.state := L_HOLD;
  end;
end;

procedure start_expander(way: way_t; lookup: lookup_t);
begin
  expander.busy := true;
  expander.way := way;
  expander.lookup := lookup;
  expander.words := 0;
end;

-- The answer and its beats are one message.
procedure start_answer(way: way_t);
begin
  deliver_answer(outcome_for(lines[way].data, learner.key));
end;

procedure finish_bad(lookup: lookup_t);
begin
  if lookup.kind = SCHED then
    deliver_result(lookup);
  elsif lookup.kind = LEARN then
    deliver_answer(BAD);
  end;
end;

procedure stale_slot(slot: slot_t);
begin
  if stage.valid & stage.lookup.kind = SCHED & stage.lookup.slot = slot then
    stage.lookup.stale := true;
  end;
  for m: id_t do
    if mshrs[m].busy & mshrs[m].owner.kind = SCHED & mshrs[m].owner.slot = slot then
      mshrs[m].owner.stale := true;
    end;
  end;
  if expander.busy & expander.lookup.slot = slot then
    expander.lookup.stale := true;
  end;
end;

procedure reset_block();
begin
  for m: id_t do
    clear_mshr(m);
  end;
  for w: way_t do
    clear_line(w);
    lines[w].readers := 0;
    lines[w].held := false;
  end;
  lru := 0;
  clear_stage();
  undefine expander;
  expander.busy := false;
  undefine writeback;
  writeback.busy := false;
  for s: slot_t do
    undefine slots[s];
    slots[s].phase := FREE;
    slots[s].gen := 0;
    slots[s].live := false;
    slots[s].owed := 0;
  end;
  undefine learner;
  learner.state := L_IDLE;
end;

startstate
begin
  for a: addr_t do
    undefine memory[a];
    memory[a].valid := false;
    memory[a].version := 0;
    committed[a] := 0;
  end;
  memory[0].valid := true;
  memory[0].key := 0;
  for m: id_t do
    undefine reads[m];
    reads[m].active := false;
    undefine stray_reads[m];
    stray_reads[m].active := false;
  end;
  undefine write;
  write.active := false;
  undefine stray_write;
  stray_write.active := false;
  resets_left := 1;
  reset_block();
end;

-- SCHEDULER
-- Jobs of the scheduler use keys 0 and 2, the learner's job key 1.
ruleset s: slot_t; k: key_t; prefetch: boolean do
  rule "job taken"
    slots[s].phase = FREE & k != 1
  ==>
  begin
    slots[s].phase := RUN;
    slots[s].key := k;
    slots[s].live := false;
    slots[s].lookup_pending := false;
    slots[s].prefetch_pending := prefetch;
    slots[s].looked_up := false;
  end;
end;

ruleset s: slot_t do
  rule "3-bit read with lookup"
    slots[s].phase = RUN & !slots[s].looked_up
  ==>
  begin
    slots[s].gen := (slots[s].gen + 1) % GEN_COUNT;
    slots[s].looked_up := true;
    slots[s].lookup_pending := true;
  end;

  -- A new lookup is made live only once every earlier lookup of the slot has been answered,
  -- because a wrapped generation would otherwise match a stale lookup still in the cache.
  rule "lookup sent"
    slots[s].phase = RUN & slots[s].lookup_pending & slots[s].owed = 0 & !stage.valid
  ==>
  begin
    slots[s].lookup_pending := false;
    slots[s].live := true;
    slots[s].owed := slots[s].owed + 1;
    stage.valid := true;
    stage.lookup.kind := SCHED;
    stage.lookup.key := slots[s].key;
    stage.lookup.slot := s;
    stage.lookup.gen := slots[s].gen;
    stage.lookup.stale := false;
  end;

  rule "prefetch sent"
    slots[s].phase = RUN & slots[s].prefetch_pending & !stage.valid
  ==>
  begin
    slots[s].prefetch_pending := false;
    stage.valid := true;
    stage.lookup.kind := PREFETCH;
    stage.lookup.key := slots[s].key;
    stage.lookup.stale := false;
  end;

  rule "job ends"
    slots[s].phase = RUN
  ==>
  begin
    stale_slot(s);
    undefine slots[s].key;
    slots[s].phase := FREE;
    slots[s].live := false;
    undefine slots[s].lookup_pending;
    undefine slots[s].prefetch_pending;
    undefine slots[s].looked_up;
  end;

  rule "job ends OK and learns"
    slots[s].phase = RUN & learner.state = L_IDLE
  ==>
  begin
    learner.state := L_SEND;
    learner.key := 1;
    stale_slot(s);
    undefine slots[s].key;
    slots[s].phase := FREE;
    slots[s].live := false;
    undefine slots[s].lookup_pending;
    undefine slots[s].prefetch_pending;
    undefine slots[s].looked_up;
  end;
end;

-- LEARNER
rule "learner lookup sent"
  learner.state = L_SEND & !stage.valid
==>
begin
  learner.state := L_WAIT;
  stage.valid := true;
  stage.lookup.kind := LEARN;
  stage.lookup.key := learner.key;
  stage.lookup.stale := false;
end;

rule "learner abandons"
  learner.state = L_HOLD
  & (learner.outcome != PRESENT | lines[learner.way].data.version = VERSION_MAX)
==>
begin
  if learner.outcome != BAD then
    assert lines[learner.way].held "abandon of a line the learner does not hold";
    lines[learner.way].held := false;
  end;
  undefine learner;
  learner.state := L_IDLE;
end;

rule "learner commit starts"
  learner.state = L_HOLD & learner.outcome != BAD & lines[learner.way].readers = 0
  & lines[learner.way].data.version < VERSION_MAX
==>
var way: way_t;
begin
  way := learner.way;
  assert lines[way].state = VALID & lines[way].held "commit into a line not held";
  assert lines[way].addr = address_of(learner.key) "commit into another address";
  lines[way].state := WRITING;
  lines[way].data.valid := true;
  lines[way].data.key := learner.key;
  lines[way].data.version := lines[way].data.version + 1;
  learner.state := L_WRITE;
end;

rule "learner commit written"
  learner.state = L_WRITE & !writeback.busy
==>
begin
  writeback.busy := true;
  writeback.way := learner.way;
  writeback.addr := lines[learner.way].addr;
  writeback.data := lines[learner.way].data;
  writeback.aw_sent := false;
  writeback.w_sent := false;
  learner.state := L_WAIT_B;
end;

-- TAG STAGE
rule "tag stage decides"
  stage.valid
==>
var lookup: lookup_t;
    addr: addr_t;
    way: way_t;
    victim: way_t;
    found: boolean;
    id: id_t;
    free: boolean;
begin
  lookup := stage.lookup;
  addr := address_of(lookup.key);

  -- hit, or wait on a fill or a write-back
  if line_of(addr, VALID) then
    way := way_of(addr);
    if lookup.kind = PREFETCH then
      clear_stage();
    elsif lookup.kind = SCHED & !expander.busy then
      lines[way].readers := lines[way].readers + 1;
      start_expander(way, lookup);
      lru := other_way(way);
      clear_stage();
    elsif lookup.kind = LEARN then
      lines[way].held := true;
      learner.way := way;
      start_answer(way);
      lru := other_way(way);
      clear_stage();
    end;
  elsif line_of(addr, FILLING) | line_of(addr, WRITING) then
    -- A prefetch never waits, the entry is on its way or on chip.
    if lookup.kind = PREFETCH then
      clear_stage();
    end;

  -- miss
  else
    found := false;
    for w: way_t do
      if !found & lines[w].state = INVALID & !pinned(w) then
        victim := w;
        found := true;
      end;
    end;
    if !found & !pinned(lru) then
      victim := lru;
      found := true;
    end;
    if !found & !pinned(other_way(lru)) then
      victim := other_way(lru);
      found := true;
    end;
    free := false;
    for m: id_t do
      if !free & !mshrs[m].busy then
        id := m;
        free := true;
      end;
    end;
    if found & free then
      assert !pinned(victim) "pinned line replaced";
      lines[victim].state := FILLING;
      lines[victim].addr := addr;
      undefine lines[victim].data;
      if lookup.kind = LEARN then
        lines[victim].held := true;
        learner.way := victim;
      end;
      lru := other_way(victim);
      mshrs[id].busy := true;
      mshrs[id].addr := addr;
      mshrs[id].way := victim;
      mshrs[id].ar_sent := false;
      mshrs[id].beats := 0;
      mshrs[id].filled := false;
      if lookup.kind = PREFETCH then
        undefine mshrs[id].owner;
        mshrs[id].owner.kind := PREFETCH;
      else
        mshrs[id].owner := lookup;
      end;
      clear_stage();
    elsif lookup.kind = PREFETCH then
      clear_stage();
    end;
  end;
end;

-- READ PATH
ruleset m: id_t do
  -- The slave has ended every burst cut by reset before its ID is used again (AXI reset rule).
  rule "AR accepted"
    mshrs[m].busy & !mshrs[m].ar_sent & !reads[m].active & !stray_reads[m].active
  ==>
  begin
    mshrs[m].ar_sent := true;
    reads[m].active := true;
    reads[m].addr := mshrs[m].addr;
    reads[m].beats := 0;
  end;

  -- The last beat brings the verdict of the burst, OKAY, an error response or a CRC-16 drop.
  ruleset verdict: 0..2 do
    rule "R beat"
      reads[m].active
    ==>
    var last: boolean;
        way: way_t;
        owner: lookup_t;
    begin
      reads[m].beats := reads[m].beats + 1;
      last := reads[m].beats = BEAT_COUNT;
      assert mshrs[m].busy "R beat for no outstanding read";
      assert mshrs[m].ar_sent "R beat before its AR";
      assert mshrs[m].addr = reads[m].addr "line written with another address's data";
      way := mshrs[m].way;
      assert lines[way].state = FILLING & lines[way].addr = mshrs[m].addr "fill of a line that is not filling";
      mshrs[m].beats := mshrs[m].beats + 1;
      if last then
        assert mshrs[m].beats = BEAT_COUNT "burst ended early";
        owner := mshrs[m].owner;
        if verdict != 0 then
          -- A dropped fill releases the learner's pin at once, the line holds nothing to protect.
          clear_line(way);
          lines[way].held := false;
          -- a lookup waiting on this fill in the tag stage gets the bad outcome too
          if stage.valid & stage.lookup.kind != PREFETCH
             & address_of(stage.lookup.key) = mshrs[m].addr then
            finish_bad(stage.lookup);
            clear_stage();
          elsif stage.valid & address_of(stage.lookup.key) = mshrs[m].addr then
            clear_stage();
          end;
          finish_bad(owner);
          clear_mshr(m);
        else
          assert memory[reads[m].addr].version >= committed[reads[m].addr] "DRAM read older than a completed write";
          lines[way].state := VALID;
          lines[way].data := memory[reads[m].addr];
          if owner.kind = PREFETCH then
            clear_mshr(m);
          else
            lines[way].readers := lines[way].readers + 1;
            mshrs[m].filled := true;
          end;
        end;
        end;
      if last then
        undefine reads[m];
        reads[m].active := false;
      end;
    end;
  end;

  rule "fill owner served"
    mshrs[m].busy & mshrs[m].filled
    & (mshrs[m].owner.kind = SCHED & !expander.busy | mshrs[m].owner.kind = LEARN)
  ==>
  var way: way_t;
  begin
    way := mshrs[m].way;
    assert lines[way].state = VALID "fill owner served from an invalid line";
    if mshrs[m].owner.kind = SCHED then
      start_expander(way, mshrs[m].owner);
    else
      lines[way].readers := lines[way].readers - 1;
      start_answer(way);
    end;
    clear_mshr(m);
  end;

  -- The rest of a burst cut by reset arrives as one message.
  rule "stray R beats"
    stray_reads[m].active
  ==>
  begin
    assert !(mshrs[m].busy & mshrs[m].ar_sent) "beat of a read issued before reset taken for a new read";
    undefine stray_reads[m];
    stray_reads[m].active := false;
  end;

end;

-- MASK EXPANDER
rule "expander writes a word"
  expander.busy & expander.words < WORD_COUNT
==>
var slot: slot_t;
begin
  slot := expander.lookup.slot;
  if slots[slot].phase = RUN & slots[slot].live & slots[slot].gen = expander.lookup.gen then
    assert !expander.lookup.stale "stale lookup wrote another job's M plane";
    assert lines[expander.way].state = VALID & lines[expander.way].addr = address_of(expander.lookup.key) "M plane built from another line";
  end;
  expander.words := expander.words + 1;
end;

rule "expander reports"
  expander.busy & expander.words = WORD_COUNT
==>
begin
  assert lines[expander.way].readers > 0 "expander read an unpinned line";
  lines[expander.way].readers := lines[expander.way].readers - 1;
  deliver_result(expander.lookup);
  undefine expander;
  expander.busy := false;
end;

-- WRITE PATH
rule "AW accepted"
  writeback.busy & !writeback.aw_sent & !stray_write.active
==>
begin
  writeback.aw_sent := true;
  if !write.active then
    write.active := true;
    write.addr := writeback.addr;
    write.data := writeback.data;
    write.w := false;
    write.landed := false;
  end;
  write.aw := true;
end;

rule "W accepted"
  writeback.busy & !writeback.w_sent & !stray_write.active
==>
begin
  writeback.w_sent := true;
  if !write.active then
    write.active := true;
    write.addr := writeback.addr;
    write.data := writeback.data;
    write.aw := false;
    write.landed := false;
  end;
  write.w := true;
end;

rule "write lands"
  write.active & write.aw & write.w & !write.landed
==>
begin
  memory[write.addr] := write.data;
  write.landed := true;
end;

-- A write that failed is taken to have landed, a torn one gives a later CRC-16 drop.
ruleset okay: boolean do
  rule "B response"
    write.active & write.landed
  ==>
  var way: way_t;
  begin
    assert writeback.busy & writeback.aw_sent & writeback.w_sent "B before AW and W";
    assert learner.state = L_WAIT_B "write response the learner does not wait for";
    way := writeback.way;
    assert lines[way].state = WRITING & lines[way].held "write-back of a line not held";
    lines[way].held := false;
    if okay then
      committed[writeback.addr] := writeback.data.version;
      lines[way].state := VALID;
    else
      clear_line(way);
    end;
    undefine learner;
    learner.state := L_IDLE;
    undefine writeback;
    writeback.busy := false;
    undefine write;
    write.active := false;
  end;
end;

rule "stray B response"
  stray_write.active
==>
begin
  assert !(writeback.busy & writeback.aw_sent) "B of a write issued before reset taken for a new write";
  undefine stray_write;
  stray_write.active := false;
end;

-- RESET
-- The slave ends its own transactions at reset, a write lands then or never, while its
-- responses may still arrive later.
ruleset lands: boolean do
  rule "reset"
    resets_left > 0
  ==>
  begin
    resets_left := 0;
    for m: id_t do
      if reads[m].active then
        stray_reads[m].active := true;
        undefine reads[m];
        reads[m].active := false;
      end;
    end;
    if write.active then
      if write.aw & write.w & !write.landed & lands then
        memory[write.addr] := write.data;
      end;
      if write.aw | write.w then
        stray_write.active := true;
      end;
      undefine write;
      write.active := false;
    end;
    reset_block();
  end;
end;

-- OWNERSHIP AND DATA
invariant "one line or register per address"
  forall w: way_t do forall v: way_t do
    (w != v & lines[w].state != INVALID & lines[v].state != INVALID) -> lines[w].addr != lines[v].addr
  end end
  & forall m: id_t do forall n: id_t do
    (m != n & mshrs[m].busy & mshrs[n].busy) -> mshrs[m].addr != mshrs[n].addr
  end end;

invariant "filling line has exactly its register"
  forall w: way_t do
    lines[w].state = FILLING ->
      exists m: id_t do mshrs[m].busy & !mshrs[m].filled & mshrs[m].way = w & mshrs[m].addr = lines[w].addr end
  end;

invariant "a line holds its own address's entry"
  forall w: way_t do
    (lines[w].state = VALID | lines[w].state = WRITING) ->
      ((lines[w].data.valid -> address_of(lines[w].data.key) = lines[w].addr)
       & lines[w].data.version >= committed[lines[w].addr])
  end;

invariant "a valid line equals DRAM"
  forall w: way_t do
    (lines[w].state = VALID & !stray_write.active) -> lines[w].data = memory[lines[w].addr]
  end;

invariant "held line keeps the learner's address"
  (learner.state = L_WRITE | learner.state = L_WAIT_B
   | learner.state = L_HOLD & learner.outcome != BAD) ->
    (lines[learner.way].held & lines[learner.way].state != INVALID & lines[learner.way].state != FILLING
     & lines[learner.way].addr = address_of(learner.key));

invariant "one learner pin"
  forall w: way_t do
    lines[w].held -> (learner.state != L_IDLE & learner.state != L_SEND & learner.way = w)
  end;

-- PROGRESS
liveness "every request can complete"
  !stage.valid & !expander.busy & learner.state = L_IDLE & !writeback.busy
  & forall m: id_t do !mshrs[m].busy end
  & forall s: slot_t do slots[s].owed = 0 end;

-- REACHED SCENARIOS
cover "two lookups share one fill"
  stage.valid & stage.lookup.kind != PREFETCH & line_of(address_of(stage.lookup.key), FILLING);

cover "beats of two reads interleave"
  forall m: id_t do reads[m].active & reads[m].beats = 1 end;

cover "stale lookup in the cache"
  exists m: id_t do mshrs[m].busy & mshrs[m].owner.kind = SCHED & mshrs[m].owner.stale end;

cover "stale lookup in the expander"
  expander.busy & expander.lookup.stale;

cover "lookup waits on a write-back"
  stage.valid & line_of(address_of(stage.lookup.key), WRITING);

cover "commit waits for a reader"
  learner.state = L_HOLD & learner.outcome = PRESENT & lines[learner.way].readers > 0;

cover "learner holds another key's entry"
  learner.state = L_HOLD & learner.outcome = NONE & lines[learner.way].data.valid;

cover "reset with reads and a write outstanding"
  stray_write.active & exists m: id_t do stray_reads[m].active end;

cover "every register busy with a lookup in the tag stage"
  stage.valid & forall m: id_t do mshrs[m].busy end;
