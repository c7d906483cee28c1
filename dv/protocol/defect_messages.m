-- SIZES
const
  SLOT_COUNT: 1;
  GEN_COUNT: 2;       -- generation numbers, wrapping
  KEY_COUNT: 3;       -- keys 0 and 1 share address 0
  ADDR_COUNT: 2;
  WAY_COUNT: 2;       -- one set
  MSHR_COUNT: 2;
  BEAT_COUNT: 2;      -- beats of a burst
  WORD_COUNT: 1;      -- words of the M plane
  VERSION_MAX: 1;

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

  -- An entry is abstracted to its header and a version that every commit steps.
  entry_t: record
    valid: boolean;
    key: key_t;
    version: version_t;
  end;

  kind_t: enum {SCHED, PREFETCH, LEARN};
  outcome_t: enum {NONE, PRESENT, BAD, CORRUPT};

  lookup_t: record
    kind: kind_t;
    key: key_t;
    slot: slot_t;
    gen: gen_t;
    stale: boolean;     -- its job has left the slot, not seen by the design
  end;

  member_t: record
    joined: boolean;
    key: key_t;
    gen: gen_t;
    stale: boolean;
  end;

  -- Scheduler slots and the learner waiting on one transaction
  owners_t: record
    slots: array[slot_t] of member_t;
    learn: boolean;
  end;

  -- A rebuild line holds a corrupt entry for the learner's rebuild until its write-back.
  line_state_t: enum {INVALID, FILLING, VALID, WRITING, REBUILD};
  line_t: record
    state: line_state_t;
    addr: addr_t;
    data: entry_t;
    expanding: boolean; -- pinned by the expander
    held: boolean;      -- learner pin
    waiting: owners_t;  -- owners of an ended transaction still to be served
  end;

  mshr_t: record
    busy: boolean;
    addr: addr_t;
    way: way_t;
    ar_sent: boolean;
    beats: beats_t;
    owners: owners_t;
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
    dropped: boolean;   -- a lookup of an earlier job was dropped, not in the design
    dropped_gen: gen_t;
    reused: boolean;    -- the live lookup has the generation of that one, not in the design
  end;

  learner_state_t: enum {L_IDLE, L_SEND, L_WAIT, L_HOLD, L_WAIT_B};
  learner_t: record
    state: learner_state_t;
    key: key_t;
    way: way_t;
    outcome: outcome_t;
    again: boolean;     -- the lookup is the second fetch of a corrupt entry
  end;

  writeback_t: record
    busy: boolean;
    way: way_t;
    addr: addr_t;
    data: entry_t;
    aw_sent: boolean;
    w_sent: boolean;
    owners: owners_t;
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
  rebuild_owners: owners_t;  -- lookups waiting on the rebuild line before its commit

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

function has_owners(owners: owners_t): boolean;
begin
  if owners.learn then return true; end;
  for s: slot_t do
    if owners.slots[s].joined then return true; end;
  end;
  return false;
end;

function pinned(way: way_t): boolean;
begin
  return lines[way].state = FILLING | lines[way].state = WRITING | lines[way].state = REBUILD
       | lines[way].expanding | lines[way].held | has_owners(lines[way].waiting);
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

function mshr_of(addr: addr_t): id_t;
begin
  for m: id_t do
    if mshrs[m].busy & mshrs[m].addr = addr then return m; end;
  end;
  error "no register for address";
end;

function outcome_for(data: entry_t; key: key_t): outcome_t;
begin
  if data.valid & data.key = key then return PRESENT; end;
  return NONE;
end;

procedure clear_owners(var owners: owners_t);
begin
  undefine owners;
  owners.learn := false;
  for s: slot_t do
    owners.slots[s].joined := false;
  end;
end;

procedure join(var owners: owners_t; lookup: lookup_t);
begin
  if lookup.kind = LEARN then
    assert !owners.learn "learner joined twice";
    owners.learn := true;
  else
    assert !owners.slots[lookup.slot].joined "slot joined twice";
    owners.slots[lookup.slot].joined := true;
    owners.slots[lookup.slot].key := lookup.key;
    owners.slots[lookup.slot].gen := lookup.gen;
    owners.slots[lookup.slot].stale := lookup.stale;
  end;
end;

function member_lookup(owners: owners_t; slot: slot_t): lookup_t;
var lookup: lookup_t;
begin
  lookup.kind := SCHED;
  lookup.key := owners.slots[slot].key;
  lookup.slot := slot;
  lookup.gen := owners.slots[slot].gen;
  lookup.stale := owners.slots[slot].stale;
  return lookup;
end;

procedure leave(var owners: owners_t; slot: slot_t);
begin
  undefine owners.slots[slot];
  owners.slots[slot].joined := false;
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

procedure clear_expander();
begin
  undefine expander;
  expander.busy := false;
end;

-- A result reaches the scheduler, which keeps it only for a live lookup of the slot's current
-- generation.
procedure deliver_result(lookup: lookup_t);
var slot: slot_t;
begin
  slot := lookup.slot;
  assert slots[slot].live "result reported for a slot whose live bit is low";
  if slots[slot].phase = RUN & slots[slot].gen = lookup.gen then
    assert !lookup.stale "slot made ready on another job's result";
    slots[slot].live := false;
    slots[slot].reused := false;
  end;
end;

-- A first corrupt answer sends the lookup again, a second one starts the rebuild.
procedure deliver_answer(outcome: outcome_t);
begin
  assert learner.state = L_WAIT "answer the learner does not wait for";
  learner.outcome := outcome;
  learner.state := L_HOLD;
  if outcome = BAD | outcome = CORRUPT & !learner.again then
    undefine learner.way;
  end;
  if outcome = CORRUPT & !learner.again then
    learner.state := L_SEND;
    learner.again := true;
    undefine learner.outcome;
  end;
end;

procedure start_expander(way: way_t; lookup: lookup_t);
begin
  assert !lines[way].expanding "expander started twice on a line";
  lines[way].expanding := true;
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

procedure finish_bad(owners: owners_t; outcome: outcome_t);
begin
  for s: slot_t do
    if owners.slots[s].joined then
      deliver_result(member_lookup(owners, s));
    end;
  end;
  if owners.learn then
    deliver_answer(outcome);
  end;
end;

-- The live bit of the slot is low for this step, and the cache forgets every lookup it holds for
-- the slot. The ghost stale bit stays for a copy that keeps one.
procedure drop_slot(slot: slot_t);
begin
  if stage.valid & stage.lookup.kind = SCHED & stage.lookup.slot = slot then
    stage.lookup.stale := true;
    slots[slot].dropped := true;
    slots[slot].dropped_gen := stage.lookup.gen;
    clear_stage();
  end;
  for m: id_t do
    if mshrs[m].busy & mshrs[m].owners.slots[slot].joined then
      mshrs[m].owners.slots[slot].stale := true;
      slots[slot].dropped := true;
      slots[slot].dropped_gen := mshrs[m].owners.slots[slot].gen;
      leave(mshrs[m].owners, slot);
    end;
  end;
  if writeback.busy & writeback.owners.slots[slot].joined then
    writeback.owners.slots[slot].stale := true;
    slots[slot].dropped := true;
    slots[slot].dropped_gen := writeback.owners.slots[slot].gen;
    leave(writeback.owners, slot);
  end;
  if rebuild_owners.slots[slot].joined then
    rebuild_owners.slots[slot].stale := true;
    slots[slot].dropped := true;
    slots[slot].dropped_gen := rebuild_owners.slots[slot].gen;
    leave(rebuild_owners, slot);
  end;
  for w: way_t do
    if lines[w].waiting.slots[slot].joined then
      lines[w].waiting.slots[slot].stale := true;
      slots[slot].dropped := true;
      slots[slot].dropped_gen := lines[w].waiting.slots[slot].gen;
      leave(lines[w].waiting, slot);
    end;
  end;
  if expander.busy & expander.lookup.slot = slot then
    expander.lookup.stale := true;
    slots[slot].dropped := true;
    slots[slot].dropped_gen := expander.lookup.gen;
    lines[expander.way].expanding := false;
    clear_expander();
  end;
end;

procedure end_job(slot: slot_t);
begin
  slots[slot].live := false;
  drop_slot(slot);
  undefine slots[slot].key;
  slots[slot].phase := FREE;
  undefine slots[slot].lookup_pending;
  undefine slots[slot].prefetch_pending;
  undefine slots[slot].looked_up;
  slots[slot].reused := false;
end;

procedure reset_block();
begin
  for m: id_t do
    clear_mshr(m);
  end;
  for w: way_t do
    clear_line(w);
    lines[w].expanding := false;
    lines[w].held := false;
    clear_owners(lines[w].waiting);
  end;
  lru := 0;
  clear_stage();
  clear_expander();
  undefine writeback;
  writeback.busy := false;
  clear_owners(rebuild_owners);
  for s: slot_t do
    undefine slots[s];
    slots[s].phase := FREE;
    slots[s].gen := 0;
    slots[s].live := false;
    slots[s].dropped := false;
    slots[s].reused := false;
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
  rule "plain read"
    slots[s].phase = RUN & !slots[s].looked_up
  ==>
  begin
    slots[s].gen := (slots[s].gen + 1) % GEN_COUNT;
  end;

  rule "3-bit read with lookup"
    slots[s].phase = RUN & !slots[s].looked_up
  ==>
  begin
    slots[s].gen := (slots[s].gen + 1) % GEN_COUNT;
    slots[s].looked_up := true;
    slots[s].lookup_pending := true;
  end;

  rule "lookup sent"
    slots[s].phase = RUN & slots[s].lookup_pending & !stage.valid
  ==>
  begin
    slots[s].lookup_pending := false;
    slots[s].live := true;
    slots[s].reused := slots[s].dropped & slots[s].dropped_gen = slots[s].gen;
    slots[s].dropped := false;
    undefine slots[s].dropped_gen;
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

  rule "prefetch not taken"
    slots[s].phase = RUN & slots[s].prefetch_pending & stage.valid
  ==>
  begin
    slots[s].prefetch_pending := false;
  end;

  rule "job ends"
    slots[s].phase = RUN
  ==>
  begin
    end_job(s);
  end;

  rule "job ends OK and learns"
    slots[s].phase = RUN & learner.state = L_IDLE
  ==>
  begin
    learner.state := L_SEND;
    learner.key := 1;
    learner.again := false;
    end_job(s);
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

-- A rebuild is never abandoned.
rule "learner abandons"
  learner.state = L_HOLD & learner.outcome != CORRUPT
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

-- The commit waits for the expander and for every fill owner still to be served from the line.
-- The rebuilt entry takes the highest version, as nothing of the corrupt one is used, and the
-- lookups that waited on the rebuild line join the write-back.
rule "learner commit starts"
  learner.state = L_HOLD & learner.outcome != BAD
  & !lines[learner.way].expanding & !has_owners(lines[learner.way].waiting)
  & (learner.outcome = CORRUPT | lines[learner.way].data.version < VERSION_MAX)
==>
var way: way_t;
begin
  way := learner.way;
  assert lines[way].held "commit into a line not held";
  assert (learner.outcome = CORRUPT) = (lines[way].state = REBUILD) "rebuild commit into another line";
  assert lines[way].state = VALID | lines[way].state = REBUILD "commit into a line not held";
  assert lines[way].addr = address_of(learner.key) "commit into another address";
  assert !writeback.busy "second write-back";
  clear_owners(writeback.owners);
  if lines[way].state = REBUILD then
    lines[way].data.version := VERSION_MAX;
    writeback.owners := rebuild_owners;
    clear_owners(rebuild_owners);
  else
    lines[way].data.version := lines[way].data.version + 1;
  end;
  lines[way].state := WRITING;
  lines[way].data.valid := true;
  lines[way].data.key := learner.key;
  writeback.busy := true;
  writeback.way := way;
  writeback.addr := lines[way].addr;
  writeback.data := lines[way].data;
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

  -- hit
  if line_of(addr, VALID) then
    way := way_of(addr);
    if lookup.kind = PREFETCH then
      clear_stage();
    elsif lookup.kind = SCHED & !expander.busy then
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

  -- join a fill or a write-back
  elsif line_of(addr, FILLING) then
    if lookup.kind != PREFETCH then
      id := mshr_of(addr);
      join(mshrs[id].owners, lookup);
      if lookup.kind = LEARN then
        lines[mshrs[id].way].held := true;
        learner.way := mshrs[id].way;
      end;
    end;
    clear_stage();
  elsif line_of(addr, WRITING) then
    if lookup.kind != PREFETCH then
      assert writeback.busy & writeback.addr = addr "line written without its write-back";
      join(writeback.owners, lookup);
    end;
    clear_stage();
  elsif line_of(addr, REBUILD) then
    assert lookup.kind != LEARN "learner lookup of its own rebuild";
    if lookup.kind = SCHED then
      join(rebuild_owners, lookup);
    end;
    clear_stage();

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
      clear_owners(mshrs[id].owners);
      if lookup.kind != PREFETCH then
        join(mshrs[id].owners, lookup);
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

  -- The last beat brings the verdict of the burst, OKAY, an error response or a CRC-16 drop on
  -- OKAY beats. A second CRC-16 drop of the learner's entry keeps the line for the rebuild.
  ruleset verdict: 0..2 do
    rule "R beat"
      reads[m].active
    ==>
    var last: boolean;
        way: way_t;
        owners: owners_t;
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
        owners := mshrs[m].owners;
        if verdict = 2 & owners.learn & learner.again then
          lines[way].state := REBUILD;
          undefine lines[way].data;
          clear_mshr(m);
          owners.learn := false;
          finish_bad(owners, BAD);
          deliver_answer(CORRUPT);
        elsif verdict != 0 then
          -- A dropped fill releases the learner's pin at once, the line holds nothing to protect.
          clear_line(way);
          lines[way].held := false;
          clear_mshr(m);
          finish_bad(owners, verdict = 2 ? CORRUPT : BAD);
        else
          assert memory[reads[m].addr].version >= committed[reads[m].addr] "DRAM read older than a completed write";
          lines[way].state := VALID;
          lines[way].data := memory[reads[m].addr];
          lines[way].waiting := owners;
          clear_mshr(m);
        end;
        undefine reads[m];
        reads[m].active := false;
      end;
    end;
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

-- OWNERS SERVED IN TURN
ruleset w: way_t do
  rule "learner owner answered"
    lines[w].waiting.learn
  ==>
  begin
    assert lines[w].state = VALID & lines[w].held "learner answered from a line it does not hold";
    lines[w].waiting.learn := false;
    start_answer(w);
  end;

  ruleset s: slot_t do
    rule "slot owner expanded"
      lines[w].waiting.slots[s].joined & !expander.busy
    ==>
    begin
      assert lines[w].state = VALID "owner served from an invalid line";
      start_expander(w, member_lookup(lines[w].waiting, s));
      leave(lines[w].waiting, s);
    end;
  end;
end;

-- MASK EXPANDER
rule "expander writes a word"
  expander.busy & expander.words < WORD_COUNT
==>
var slot: slot_t;
begin
  slot := expander.lookup.slot;
  assert slots[slot].live "M plane written for a slot whose live bit is low";
  if slots[slot].phase = RUN & slots[slot].gen = expander.lookup.gen then
    assert !expander.lookup.stale "stale lookup wrote another job's M plane";
    assert lines[expander.way].state = VALID & lines[expander.way].addr = address_of(expander.lookup.key) "M plane built from another line";
  end;
  expander.words := expander.words + 1;
end;

rule "expander reports"
  expander.busy & expander.words = WORD_COUNT
==>
begin
  assert lines[expander.way].expanding "expander read an unpinned line";
  lines[expander.way].expanding := false;
  deliver_result(expander.lookup);
  clear_expander();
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

-- A write that failed is taken to have landed, a torn one gives a later CRC-16 drop. Owners that
-- joined a failed write-back miss, so the line is read again with a free register, and the
-- response is held (BREADY low) until one is free.
ruleset okay: boolean do
  rule "B response"
    write.active & write.landed
    & (okay | !has_owners(writeback.owners) | exists m: id_t do !mshrs[m].busy end)
  ==>
  var way: way_t;
      id: id_t;
  begin
    assert writeback.busy & writeback.aw_sent & writeback.w_sent "B before AW and W";
    assert learner.state = L_WAIT_B "write response the learner does not wait for";
    way := writeback.way;
    assert lines[way].state = WRITING & lines[way].held "write-back of a line not held";
    lines[way].held := false;
    if okay then
      committed[writeback.addr] := writeback.data.version;
      lines[way].state := VALID;
      lines[way].waiting := writeback.owners;
    elsif has_owners(writeback.owners) then
      for m: id_t do
        if !mshrs[m].busy then id := m; end;
      end;
      lines[way].state := FILLING;
      undefine lines[way].data;
      mshrs[id].busy := true;
      mshrs[id].addr := writeback.addr;
      mshrs[id].way := way;
      mshrs[id].ar_sent := false;
      mshrs[id].beats := 0;
      mshrs[id].owners := writeback.owners;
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
      exists m: id_t do mshrs[m].busy & mshrs[m].way = w & mshrs[m].addr = lines[w].addr end
  end
  & forall m: id_t do
    mshrs[m].busy -> (lines[mshrs[m].way].state = FILLING & lines[mshrs[m].way].addr = mshrs[m].addr)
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

invariant "waiting owners sit on a valid line"
  forall w: way_t do
    has_owners(lines[w].waiting) -> lines[w].state = VALID
  end;

invariant "a rebuild line is the learner's"
  forall w: way_t do
    lines[w].state = REBUILD ->
      (lines[w].held & learner.state = L_HOLD & learner.outcome = CORRUPT & learner.way = w)
  end
  & (has_owners(rebuild_owners) -> exists w: way_t do lines[w].state = REBUILD end);

invariant "held line keeps the learner's address"
  (learner.state = L_WAIT_B | learner.state = L_HOLD & learner.outcome != BAD) ->
    (lines[learner.way].held & lines[learner.way].state != INVALID & lines[learner.way].state != FILLING
     & lines[learner.way].addr = address_of(learner.key));

invariant "one learner pin"
  forall w: way_t do
    lines[w].held -> (learner.state != L_IDLE & learner.state != L_SEND & learner.way = w)
  end;

-- A live lookup is somewhere in the cache, so that a lost one is not hidden by its job ending.
invariant "a live lookup is held"
  forall s: slot_t do
    (slots[s].live & !slots[s].lookup_pending) ->
      (stage.valid & stage.lookup.kind = SCHED & stage.lookup.slot = s
       | exists m: id_t do mshrs[m].busy & mshrs[m].owners.slots[s].joined end
       | writeback.busy & writeback.owners.slots[s].joined
       | rebuild_owners.slots[s].joined
       | exists w: way_t do lines[w].waiting.slots[s].joined end
       | expander.busy & expander.lookup.slot = s)
  end;

-- PROGRESS
liveness "every request can complete"
  !stage.valid & !expander.busy & learner.state = L_IDLE & !writeback.busy
  & forall m: id_t do !mshrs[m].busy end
  & forall w: way_t do !has_owners(lines[w].waiting) end;

-- REACHED SCENARIOS
cover "a lookup joins a fill"
  exists m: id_t do mshrs[m].busy & exists s: slot_t do mshrs[m].owners.slots[s].joined end end;

cover "the learner and a slot own one fill"
  exists m: id_t do mshrs[m].busy & mshrs[m].owners.learn
    & exists s: slot_t do mshrs[m].owners.slots[s].joined end end;

cover "a lookup joins a write-back"
  writeback.busy & has_owners(writeback.owners);

cover "owners of a fill wait for the expander"
  expander.busy & exists w: way_t do has_owners(lines[w].waiting) end;

cover "commit waits for a fill owner"
  learner.state = L_HOLD & learner.outcome = PRESENT & has_owners(lines[learner.way].waiting);

cover "a failed write-back is read again for its owners"
  exists m: id_t do mshrs[m].busy & mshrs[m].addr = 0 & has_owners(mshrs[m].owners) end
  & committed[0] = 0 & memory[0].version = 1;

cover "a lookup reuses the generation of a dropped one"
  exists s: slot_t do slots[s].live & slots[s].reused end;

cover "beats of two reads interleave"
  forall m: id_t do reads[m].active & reads[m].beats = 1 end;

cover "learner holds another key's entry"
  learner.state = L_HOLD & learner.outcome = NONE & lines[learner.way].data.valid;

cover "the learner reads a corrupt entry again"
  learner.state = L_WAIT & learner.again;

cover "a lookup waits on a rebuild line"
  has_owners(rebuild_owners);

cover "a rebuild is written back with a lookup joined"
  writeback.busy & has_owners(writeback.owners) & writeback.data.version = VERSION_MAX
  & learner.outcome = CORRUPT;

cover "reset with reads and a write outstanding"
  stray_write.active & exists m: id_t do stray_reads[m].active end;

cover "every register busy with a lookup in the tag stage"
  stage.valid & forall m: id_t do mshrs[m].busy end;
