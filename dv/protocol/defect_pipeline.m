-- SIZES
const
  ADDR_COUNT: 3;      -- one key an address, all in one set
  WAY_COUNT: 2;
  MSHR_COUNT: 2;
  SLOT_COUNT: 2;
  BEAT_COUNT: 2;      -- beats of a burst, and of a commit into the line
  WORD_COUNT: 1;      -- words of the M plane
  ANSWER_BEATS: 1;
  OFFER_NONE: 2;

type
  addr_t: 0..ADDR_COUNT-1;
  way_t: 0..WAY_COUNT-1;
  id_t: 0..MSHR_COUNT-1;
  slot_t: 0..SLOT_COUNT-1;
  beats_t: 0..BEAT_COUNT;
  words_t: 0..WORD_COUNT;
  version_t: 0..1;

  kind_t: enum {SCHED, PREFETCH, LEARN};

  lookup_t: record
    valid: boolean;
    kind: kind_t;
    addr: addr_t;
    slot: slot_t;
    stale: boolean;     -- its job has ended, not in the design
  end;

  -- Scheduler slots and the learner joined to one transaction
  owners_t: record
    slots: array[slot_t] of boolean;
    stale: array[slot_t] of boolean;
    learn: boolean;
  end;

  -- A rebuild line holds a corrupt entry for the learner's rebuild until its write-back.
  line_state_t: enum {INVALID, FILLING, VALID, WRITING, REBUILD};
  line_t: record
    state: line_state_t;
    addr: addr_t;
    source: addr_t;     -- address the data came from, not in the design
    version: version_t;
    expanding: boolean; -- pinned by the expander
    streaming: boolean; -- pinned by the answer stream
    held: boolean;      -- learner pin
  end;

  mshr_t: record
    busy: boolean;
    addr: addr_t;
    way: way_t;
    beats: beats_t;
    owners: owners_t;
    filled: boolean;    -- line valid, owners wait to be served
  end;

  expander_t: record
    busy: boolean;
    way: way_t;
    slot: slot_t;
    stale: boolean;
    words: words_t;
  end;

  stream_t: record
    busy: boolean;
    way: way_t;
    beats: beats_t;
  end;

  learner_state_t: enum {L_IDLE, L_ASK, L_WAIT, L_READ, L_HOLD, L_COMMIT, L_WRITE, L_WAIT_B};
  learner_t: record
    state: learner_state_t;
    addr: addr_t;
    way: way_t;
    again: boolean;     -- the lookup is the second fetch of a corrupt entry
  end;

  writeback_t: record
    busy: boolean;
    way: way_t;
    beats: beats_t;     -- beats written into the line
    issued: boolean;    -- AW and W sent
    owners: owners_t;
    done: boolean;      -- OKAY received, owners wait to be served
  end;

  -- R_ERROR ends a burst with an error response, R_CORRUPT with OKAY beats and a CRC-16 drop.
  event_t: enum {NOTHING, R_BEAT, R_ERROR, R_CORRUPT, B_OKAY, B_ERROR, COMMIT, ABANDON, JOB_ENDS,
                 LEARN_STARTS};

var
  -- DRAM
  memory: array[addr_t] of version_t;
  committed: array[addr_t] of version_t;  -- version of the last OKAY write

  -- CACHE
  address_stage: lookup_t;
  tag_stage: lookup_t;
  lines: array[way_t] of line_t;
  lru: way_t;
  mshrs: array[id_t] of mshr_t;
  expander: expander_t;
  stream: stream_t;
  writeback: writeback_t;
  rebuild_owners: owners_t;  -- lookups waiting on the rebuild line before its commit

  -- SCHEDULER SLOTS AND LEARNER
  live: array[slot_t] of boolean;
  learner: learner_t;
  learner_bad: boolean;  -- answer of the learner's lookup
  learner_rebuild: boolean;  -- the second fetch was corrupt too

function other_way(way: way_t): way_t;
begin
  return WAY_COUNT - 1 - way;
end;

function has_owners(owners: owners_t): boolean;
begin
  if owners.learn then return true; end;
  for s: slot_t do
    if owners.slots[s] then return true; end;
  end;
  return false;
end;

-- Owners of an ended fill or write-back still to be served from the line
function served_from(way: way_t; table: array[id_t] of mshr_t; back: writeback_t): boolean;
begin
  for m: id_t do
    if table[m].busy & table[m].filled & table[m].way = way then return true; end;
  end;
  return back.busy & back.done & back.way = way;
end;

function pinned(way: way_t; line: line_t; table: array[id_t] of mshr_t; back: writeback_t): boolean;
begin
  return line.state = FILLING | line.state = WRITING | line.state = REBUILD
       | line.expanding | line.streaming | line.held | served_from(way, table, back);
end;

procedure clear_line(var line: line_t);
begin
  line.state := INVALID;
  undefine line.addr;
  undefine line.source;
  undefine line.version;
end;

procedure clear_lookup(var lookup: lookup_t);
begin
  undefine lookup;
  lookup.valid := false;
end;

procedure clear_owners(var owners: owners_t);
begin
  undefine owners;
  owners.learn := false;
  for s: slot_t do
    owners.slots[s] := false;
  end;
end;

procedure join_slot(var owners: owners_t; slot: slot_t; stale: boolean);
begin
  assert !owners.slots[slot] "slot joined twice";
  owners.slots[slot] := true;
  owners.stale[slot] := stale;
end;

procedure leave(var owners: owners_t; slot: slot_t);
begin
  owners.slots[slot] := false;
  undefine owners.stale[slot];
end;

procedure clear_mshr(var mshr: mshr_t);
begin
  undefine mshr;
  mshr.busy := false;
end;

-- The cache reports nothing for a slot whose live bit is low, it has dropped the lookup.
procedure report(slot: slot_t; stale: boolean; slot_live: array[slot_t] of boolean;
                 var next_live: array[slot_t] of boolean);
begin
  assert slot_live[slot] "result reported for a slot whose live bit is low";
  assert !stale "slot made ready on another job's result";
  next_live[slot] := false;
end;

startstate
begin
  for a: addr_t do
    memory[a] := 0;
    committed[a] := 0;
  end;
  clear_lookup(address_stage);
  clear_lookup(tag_stage);
  for w: way_t do
    clear_line(lines[w]);
    lines[w].expanding := false;
    lines[w].streaming := false;
    lines[w].held := false;
  end;
  lru := 0;
  for m: id_t do
    clear_mshr(mshrs[m]);
  end;
  undefine expander;
  expander.busy := false;
  undefine stream;
  stream.busy := false;
  undefine writeback;
  writeback.busy := false;
  clear_owners(rebuild_owners);
  for s: slot_t do
    live[s] := false;
  end;
  undefine learner;
  learner.state := L_IDLE;
  learner_bad := false;
  learner_rebuild := false;
end;

-- CLOCK
-- One rule is one cycle. Each cycle takes at most one event from outside the cache besides the
-- scheduler's offers of a lookup and a prefetch. The expander may stall in any cycle, because its
-- plane of 144 words takes far longer than the 17 answer beats and the model shortens both.
-- Slot 0 looks up address 0, which the learner also uses, slot 1 looks up address 1, and the
-- scheduler prefetches address 2. Offer 0 or 1 is that slot's lookup, offer 2 none.
ruleset event: event_t; id: id_t; offer: 0..OFFER_NONE; prefetch: boolean; stall: boolean do
  rule "cycle"
    (event = R_BEAT | event = R_ERROR | event = R_CORRUPT | event = JOB_ENDS | id = 0)
    & (event != JOB_ENDS | live[id])
    & (event != R_BEAT | mshrs[id].busy & !mshrs[id].filled)
    & (event != R_ERROR & event != R_CORRUPT
       | mshrs[id].busy & !mshrs[id].filled & mshrs[id].beats + 1 = BEAT_COUNT)
    & (event != B_OKAY & event != B_ERROR | writeback.busy & writeback.issued & !writeback.done)
    & (event != B_ERROR | !has_owners(writeback.owners) | exists m: id_t do !mshrs[m].busy end)
    & (event != COMMIT | learner.state = L_HOLD & !learner_bad
       & (learner_rebuild | lines[learner.way].version = 0))
    & (event != ABANDON | learner.state = L_HOLD & !learner_rebuild)
    & (offer = OFFER_NONE | !live[offer])
    & (event != LEARN_STARTS | learner.state = L_IDLE)
    & (!stall | expander.busy)
  ==>
  var next_lines: array[way_t] of line_t;
      next_mshrs: array[id_t] of mshr_t;
      next_expander: expander_t;
      next_stream: stream_t;
      next_writeback: writeback_t;
      next_rebuild_owners: owners_t;
      next_learner: learner_t;
      next_tag: lookup_t;
      next_address: lookup_t;
      next_lru: way_t;
      next_live: array[slot_t] of boolean;
      advance: boolean;
      hit: boolean;
      fill: boolean;
      written: boolean;
      rebuilding: boolean;
      fill_id: id_t;
      way: way_t;
      victim: way_t;
      found: boolean;
      free_id: id_t;
      free: boolean;
      served: boolean;
      slot_live: array[slot_t] of boolean;
  begin
    next_lines := lines;
    next_mshrs := mshrs;
    next_expander := expander;
    next_stream := stream;
    next_writeback := writeback;
    next_rebuild_owners := rebuild_owners;
    next_learner := learner;
    next_tag := tag_stage;
    next_address := address_stage;
    next_lru := lru;
    next_live := live;

    -- SLOT
    -- A job that ends drops slot_live in this cycle. The stale bits are ghosts for a copy that
    -- fails to drop.
    slot_live := live;
    if event = JOB_ENDS then
      slot_live[id] := false;
      next_live[id] := false;
      if address_stage.valid & address_stage.kind = SCHED & address_stage.slot = id then
        next_address.stale := true;
      end;
      if tag_stage.valid & tag_stage.kind = SCHED & tag_stage.slot = id then
        next_tag.stale := true;
      end;
      for m: id_t do
        if mshrs[m].busy & mshrs[m].owners.slots[id] then
          next_mshrs[m].owners.stale[id] := true;
        end;
      end;
      if writeback.busy & writeback.owners.slots[id] then
        next_writeback.owners.stale[id] := true;
      end;
      if rebuild_owners.slots[id] then
        next_rebuild_owners.stale[id] := true;
      end;
      if expander.busy & expander.slot = id then next_expander.stale := true; end;
    end;

    -- DROP
    for s: slot_t do
      if !slot_live[s] then
        if next_address.valid & next_address.kind = SCHED & next_address.slot = s then
          clear_lookup(next_address);
        end;
        if next_tag.valid & next_tag.kind = SCHED & next_tag.slot = s then
          clear_lookup(next_tag);
        end;
        for m: id_t do
          if next_mshrs[m].busy & next_mshrs[m].owners.slots[s] then
            leave(next_mshrs[m].owners, s);
            if next_mshrs[m].filled & !has_owners(next_mshrs[m].owners) then
              clear_mshr(next_mshrs[m]);
            end;
          end;
        end;
        if next_writeback.busy & next_writeback.owners.slots[s] then
          leave(next_writeback.owners, s);
          if next_writeback.done & !has_owners(next_writeback.owners) then
            undefine next_writeback;
            next_writeback.busy := false;
          end;
        end;
        if next_rebuild_owners.slots[s] then
          leave(next_rebuild_owners, s);
        end;
        if next_expander.busy & next_expander.slot = s then
          next_lines[next_expander.way].expanding := false;
          undefine next_expander;
          next_expander.busy := false;
        end;
      end;
    end;

    -- FILL
    -- A corrupt entry gives the learner a second fetch, and a second corrupt one keeps the line
    -- allocated to its address for the rebuild, seen by the tag stage in this cycle.
    if event = R_BEAT | event = R_ERROR | event = R_CORRUPT then
      way := mshrs[id].way;
      assert lines[way].state = FILLING & lines[way].addr = mshrs[id].addr "beat for a line that is not filling";
      next_mshrs[id].beats := mshrs[id].beats + 1;
      if mshrs[id].beats + 1 = BEAT_COUNT then
        if event = R_CORRUPT & next_mshrs[id].owners.learn & learner.again then
          assert next_lines[way].held "rebuild line not held";
          next_lines[way].state := REBUILD;
          undefine next_lines[way].source;
          undefine next_lines[way].version;
          for s: slot_t do
            if next_mshrs[id].owners.slots[s] then
              report(s, next_mshrs[id].owners.stale[s], slot_live, next_live);
            end;
          end;
          assert learner.state = L_WAIT "answer the learner does not wait for";
          next_learner.state := L_HOLD;
          learner_bad := false;
          learner_rebuild := true;
          clear_mshr(next_mshrs[id]);
        elsif event = R_ERROR | event = R_CORRUPT then
          clear_line(next_lines[way]);
          next_lines[way].held := false;
          for s: slot_t do
            if next_mshrs[id].owners.slots[s] then
              report(s, next_mshrs[id].owners.stale[s], slot_live, next_live);
            end;
          end;
          if next_mshrs[id].owners.learn then
            assert learner.state = L_WAIT "answer the learner does not wait for";
            undefine next_learner.way;
            if event = R_CORRUPT then
              next_learner.state := L_ASK;
              next_learner.again := true;
            else
              next_learner.state := L_HOLD;
              learner_bad := true;
            end;
          end;
          clear_mshr(next_mshrs[id]);
        else
          assert memory[mshrs[id].addr] >= committed[mshrs[id].addr] "DRAM read older than a completed write";
          next_lines[way].state := VALID;
          next_lines[way].source := mshrs[id].addr;
          next_lines[way].version := memory[mshrs[id].addr];
          if has_owners(next_mshrs[id].owners) then
            next_mshrs[id].filled := true;
          else
            clear_mshr(next_mshrs[id]);
          end;
        end;
      end;
    end;

    -- WRITE RESPONSE
    -- Owners of a failed write-back miss, so the line is read again with a free register.
    if event = B_OKAY | event = B_ERROR then
      way := writeback.way;
      assert lines[way].state = WRITING & lines[way].held "write response for a line not held";
      assert learner.state = L_WAIT_B "write response the learner does not wait for";
      next_lines[way].held := false;
      if event = B_OKAY then
        committed[lines[way].addr] := lines[way].version;
        next_lines[way].state := VALID;
        if has_owners(next_writeback.owners) then
          next_writeback.done := true;
        else
          undefine next_writeback;
          next_writeback.busy := false;
        end;
      elsif has_owners(next_writeback.owners) then
        -- A failed write is taken to have landed, a torn one gives a later dropped fill.
        for m: id_t do
          if !mshrs[m].busy then free_id := m; end;
        end;
        assert !next_mshrs[free_id].busy "register for the read again taken twice";
        next_lines[way].state := FILLING;
        undefine next_lines[way].source;
        undefine next_lines[way].version;
        next_mshrs[free_id].busy := true;
        next_mshrs[free_id].addr := lines[way].addr;
        next_mshrs[free_id].way := way;
        next_mshrs[free_id].beats := 0;
        next_mshrs[free_id].owners := next_writeback.owners;
        next_mshrs[free_id].filled := false;
        undefine next_writeback;
        next_writeback.busy := false;
      else
        clear_line(next_lines[way]);
        undefine next_writeback;
        next_writeback.busy := false;
      end;
      undefine next_learner;
      next_learner.state := L_IDLE;
    end;

    -- WRITE-BACK
    if writeback.busy & !writeback.issued then
      way := writeback.way;
      if writeback.beats < BEAT_COUNT then
        next_writeback.beats := writeback.beats + 1;
      else
        memory[lines[way].addr] := lines[way].version;
        next_writeback.issued := true;
        next_learner.state := L_WAIT_B;
      end;
    end;

    -- LEARNER
    if event = COMMIT then
      next_learner.state := L_COMMIT;
    end;
    if event = ABANDON then
      if !learner_bad then
        assert lines[learner.way].held "abandon of a line the learner does not hold";
        next_lines[learner.way].held := false;
      end;
      undefine next_learner;
      next_learner.state := L_IDLE;
    end;

    -- The commit starts once no reader holds the line and every owner waiting on it has been
    -- served, and its first beat goes into the line in this cycle.
    if learner.state = L_COMMIT & !writeback.busy then
      way := learner.way;
      if !lines[way].expanding & !lines[way].streaming & !served_from(way, mshrs, writeback) then
        assert lines[way].held "commit into a line not held";
        assert (lines[way].state = REBUILD) = learner_rebuild "rebuild commit into another line";
        assert lines[way].state = VALID | lines[way].state = REBUILD "commit into a line not held";
        next_lines[way].state := WRITING;
        clear_owners(next_writeback.owners);
        if lines[way].state = REBUILD then
          -- Nothing of the corrupt entry is used, the rebuilt one takes the highest version.
          next_lines[way].source := lines[way].addr;
          next_lines[way].version := 1;
          next_writeback.owners := next_rebuild_owners;
          clear_owners(next_rebuild_owners);
        else
          next_lines[way].version := lines[way].version + 1;
        end;
        next_writeback.busy := true;
        next_writeback.way := way;
        next_writeback.beats := 1;
        next_writeback.issued := false;
        next_writeback.done := false;
        next_learner.state := L_WRITE;
      end;
    end;

    -- EXPANDER
    if next_expander.busy & !stall then
      way := next_expander.way;
      assert lines[way].state = VALID & lines[way].expanding "expander reads a line it does not pin";
      assert lines[way].source = lines[way].addr "line holds another address's data";
      if next_expander.words < WORD_COUNT then
        assert slot_live[next_expander.slot] "M plane written for a slot whose live bit is low";
        assert !next_expander.stale "stale lookup wrote another job's M plane";
        next_expander.words := next_expander.words + 1;
      else
        next_lines[way].expanding := false;
        report(next_expander.slot, next_expander.stale, slot_live, next_live);
        undefine next_expander;
        next_expander.busy := false;
      end;
    end;

    -- ANSWER STREAM
    if stream.busy then
      way := stream.way;
      assert lines[way].state = VALID & lines[way].streaming "answer stream reads a line it does not pin";
      assert lines[way].source = lines[way].addr "line holds another address's data";
      if stream.beats < ANSWER_BEATS then
        next_stream.beats := stream.beats + 1;
      else
        next_lines[way].streaming := false;
        next_learner.state := L_HOLD;
        undefine next_stream;
        next_stream.busy := false;
      end;
    end;

    -- FILL OWNERS
    -- Owners are served one a unit a cycle, ahead of a hit in the tag stage.
    for m: id_t do
      if next_mshrs[m].busy & next_mshrs[m].filled then
        way := next_mshrs[m].way;
        served := false;
        for s: slot_t do
          if !served & next_mshrs[m].owners.slots[s] & !next_expander.busy then
            next_lines[way].expanding := true;
            next_expander.busy := true;
            next_expander.way := way;
            next_expander.slot := s;
            next_expander.stale := next_mshrs[m].owners.stale[s];
            next_expander.words := 0;
            leave(next_mshrs[m].owners, s);
            served := true;
          end;
        end;
        if next_mshrs[m].owners.learn & !next_stream.busy then
          next_lines[way].streaming := true;
          next_stream.busy := true;
          next_stream.way := way;
          next_stream.beats := 0;
          assert learner.state = L_WAIT "answer the learner does not wait for";
          next_learner.state := L_READ;
          learner_bad := false;
          next_mshrs[m].owners.learn := false;
        end;
        if !has_owners(next_mshrs[m].owners) then
          clear_mshr(next_mshrs[m]);
        end;
      end;
    end;

    -- WRITE-BACK OWNERS
    if next_writeback.busy & next_writeback.done then
      way := next_writeback.way;
      served := false;
      for s: slot_t do
        if !served & next_writeback.owners.slots[s] & !next_expander.busy then
          next_lines[way].expanding := true;
          next_expander.busy := true;
          next_expander.way := way;
          next_expander.slot := s;
          next_expander.stale := next_writeback.owners.stale[s];
          next_expander.words := 0;
          leave(next_writeback.owners, s);
          served := true;
        end;
      end;
      if !has_owners(next_writeback.owners) then
        undefine next_writeback;
        next_writeback.busy := false;
      end;
    end;

    -- TAG STAGE
    -- The decision reads the tables as this cycle's events leave them. A fill in flight is found
    -- by the miss-status registers, a filling line's tag alone is no match.
    advance := !next_tag.valid;
    if next_tag.valid then
      hit := false;
      fill := false;
      written := false;
      rebuilding := false;
      for w: way_t do
        if next_lines[w].state != INVALID & next_lines[w].addr = next_tag.addr then
          way := w;
          hit := next_lines[w].state = VALID;
          written := next_lines[w].state = WRITING;
          rebuilding := next_lines[w].state = REBUILD;
        end;
      end;
      for m: id_t do
        if next_mshrs[m].busy & next_mshrs[m].addr = next_tag.addr & !next_mshrs[m].filled then
          fill_id := m;
          fill := true;
        end;
      end;

      if next_tag.kind = PREFETCH & (hit | fill | written | rebuilding) then
        advance := true;

      -- join
      elsif fill then
        if next_tag.kind = SCHED then
          join_slot(next_mshrs[fill_id].owners, next_tag.slot, next_tag.stale);
        else
          assert !next_mshrs[fill_id].owners.learn "learner joined twice";
          next_mshrs[fill_id].owners.learn := true;
          next_lines[next_mshrs[fill_id].way].held := true;
          next_learner.way := next_mshrs[fill_id].way;
        end;
        advance := true;
      elsif written then
        assert next_tag.kind = SCHED "learner lookup of its own write-back";
        assert next_writeback.busy & next_writeback.way = way "line written without its write-back";
        join_slot(next_writeback.owners, next_tag.slot, next_tag.stale);
        advance := true;
      elsif rebuilding then
        assert next_tag.kind = SCHED "learner lookup of its own rebuild";
        join_slot(next_rebuild_owners, next_tag.slot, next_tag.stale);
        advance := true;

      -- hit
      elsif hit & next_tag.kind = SCHED then
        if !next_expander.busy then
          next_lines[way].expanding := true;
          next_expander.busy := true;
          next_expander.way := way;
          next_expander.slot := next_tag.slot;
          next_expander.stale := next_tag.stale;
          next_expander.words := 0;
          next_lru := other_way(way);
          advance := true;
        end;
      elsif hit & next_tag.kind = LEARN then
        if !next_stream.busy then
          next_lines[way].streaming := true;
          next_lines[way].held := true;
          next_stream.busy := true;
          next_stream.way := way;
          next_stream.beats := 0;
          assert learner.state = L_WAIT "answer the learner does not wait for";
          next_learner.state := L_READ;
          next_learner.way := way;
          learner_bad := false;
          next_lru := other_way(way);
          advance := true;
        end;

      -- miss
      else
        found := false;
        for w: way_t do
          if !found & next_lines[w].state = INVALID & !pinned(w, next_lines[w], next_mshrs, next_writeback) then
            victim := w;
            found := true;
          end;
        end;
        if !found & !pinned(next_lru, next_lines[next_lru], next_mshrs, next_writeback) then
          victim := next_lru;
          found := true;
        end;
        if !found & !pinned(other_way(next_lru), next_lines[other_way(next_lru)], next_mshrs, next_writeback) then
          victim := other_way(next_lru);
          found := true;
        end;
        free := false;
        for m: id_t do
          if !free & !next_mshrs[m].busy then
            free_id := m;
            free := true;
          end;
        end;
        if found & free then
          clear_line(next_lines[victim]);
          next_lines[victim].state := FILLING;
          next_lines[victim].addr := next_tag.addr;
          next_lru := other_way(victim);
          next_mshrs[free_id].busy := true;
          next_mshrs[free_id].addr := next_tag.addr;
          next_mshrs[free_id].way := victim;
          next_mshrs[free_id].beats := 0;
          next_mshrs[free_id].filled := false;
          clear_owners(next_mshrs[free_id].owners);
          if next_tag.kind = SCHED then
            join_slot(next_mshrs[free_id].owners, next_tag.slot, next_tag.stale);
          elsif next_tag.kind = LEARN then
            next_mshrs[free_id].owners.learn := true;
            next_lines[victim].held := true;
            next_learner.way := victim;
          end;
          advance := true;
        elsif next_tag.kind = PREFETCH then
          advance := true;
        end;
      end;
    end;

    -- ADDRESS STAGE
    -- Learner lookup first, then a scheduler lookup, then a prefetch, which is dropped when not
    -- taken.
    if advance then
      next_tag := next_address;
      clear_lookup(next_address);
    end;
    if !next_address.valid then
      if learner.state = L_ASK then
        next_address.valid := true;
        next_address.kind := LEARN;
        next_address.addr := learner.addr;
        next_learner.state := L_WAIT;
      elsif offer != OFFER_NONE then
        next_address.valid := true;
        next_address.kind := SCHED;
        next_address.addr := offer;
        next_address.slot := offer;
        next_address.stale := false;
        next_live[offer] := true;
      elsif prefetch then
        next_address.valid := true;
        next_address.kind := PREFETCH;
        next_address.addr := 2;
      end;
    end;

    -- LEARNER START
    -- Addresses are alike, so the learner works on address 0 alone.
    if event = LEARN_STARTS then
      next_learner.state := L_ASK;
      next_learner.addr := 0;
      next_learner.again := false;
      learner_rebuild := false;
    end;

    lines := next_lines;
    mshrs := next_mshrs;
    expander := next_expander;
    stream := next_stream;
    writeback := next_writeback;
    rebuild_owners := next_rebuild_owners;
    learner := next_learner;
    tag_stage := next_tag;
    address_stage := next_address;
    lru := next_lru;
    live := next_live;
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
      (lines[w].source = lines[w].addr & lines[w].version >= committed[lines[w].addr])
  end;

invariant "a valid line equals DRAM"
  forall w: way_t do
    lines[w].state = VALID -> lines[w].version = memory[lines[w].addr]
  end;

invariant "readers never share a line with a write"
  forall w: way_t do
    lines[w].state = WRITING ->
      !(lines[w].expanding | lines[w].streaming | served_from(w, mshrs, writeback))
  end;

invariant "held line keeps the learner's address"
  (learner.state = L_READ | learner.state = L_COMMIT | learner.state = L_WRITE
   | learner.state = L_WAIT_B | learner.state = L_HOLD & !learner_bad) ->
    (lines[learner.way].held & (lines[learner.way].state = VALID | lines[learner.way].state = WRITING
                                | lines[learner.way].state = REBUILD)
     & lines[learner.way].addr = learner.addr);

invariant "a rebuild line is the learner's"
  forall w: way_t do
    lines[w].state = REBUILD ->
      (lines[w].held & learner_rebuild & learner.way = w
       & (learner.state = L_HOLD | learner.state = L_COMMIT))
  end
  & (has_owners(rebuild_owners) -> exists w: way_t do lines[w].state = REBUILD end);

-- A live lookup is somewhere in the cache, so that a lost one is not hidden by its job ending.
invariant "a live lookup is held"
  forall s: slot_t do
    live[s] ->
      (address_stage.valid & address_stage.kind = SCHED & address_stage.slot = s
       | tag_stage.valid & tag_stage.kind = SCHED & tag_stage.slot = s
       | exists m: id_t do mshrs[m].busy & mshrs[m].owners.slots[s] end
       | writeback.busy & writeback.owners.slots[s]
       | rebuild_owners.slots[s]
       | expander.busy & expander.slot = s)
  end;

-- PROGRESS
liveness "every request can complete"
  !address_stage.valid & !tag_stage.valid & !expander.busy & !stream.busy & !writeback.busy
  & learner.state = L_IDLE & forall s: slot_t do !live[s] end & forall m: id_t do !mshrs[m].busy end;

-- REACHED SCENARIOS
cover "a lookup joins a fill"
  exists m: id_t do mshrs[m].busy & !mshrs[m].filled & exists s: slot_t do mshrs[m].owners.slots[s] end end;

cover "two owners join one fill"
  exists m: id_t do mshrs[m].busy & !mshrs[m].filled & mshrs[m].owners.learn & mshrs[m].owners.slots[0] end;

cover "a lookup joins a write-back"
  writeback.busy & has_owners(writeback.owners);

cover "a failed write-back is read again for its owners"
  exists m: id_t do mshrs[m].busy & mshrs[m].addr = 0 & has_owners(mshrs[m].owners) end
  & committed[0] = 0 & memory[0] = 1;

cover "fill owner waits for the expander"
  expander.busy & exists m: id_t do mshrs[m].busy & mshrs[m].filled & exists s: slot_t do mshrs[m].owners.slots[s] end end;

cover "commit waits for a fill owner"
  learner.state = L_COMMIT & served_from(learner.way, mshrs, writeback);

cover "every way pinned with a lookup in the tag stage"
  tag_stage.valid & forall w: way_t do pinned(w, lines[w], mshrs, writeback) end;

cover "prefetch into a full set beside the learner's line"
  tag_stage.valid & tag_stage.kind = PREFETCH & learner.state = L_HOLD & !learner_bad
  & forall w: way_t do lines[w].state = VALID & lines[w].addr != tag_stage.addr end;

cover "lookup held behind a busy expander"
  tag_stage.valid & tag_stage.kind = SCHED & expander.busy
  & exists w: way_t do lines[w].state = VALID & lines[w].addr = tag_stage.addr end;

cover "the learner reads a corrupt entry again"
  learner.state = L_WAIT & learner.again;

cover "a lookup waits on a rebuild line"
  has_owners(rebuild_owners);

cover "a rebuild is written back with a lookup joined"
  writeback.busy & has_owners(writeback.owners) & learner_rebuild;

cover "every register busy with a lookup in the tag stage"
  tag_stage.valid & forall m: id_t do mshrs[m].busy end;
