-- SIZES
const
  ADDR_COUNT: 3;      -- one key an address, all in one set
  WAY_COUNT: 2;
  MSHR_COUNT: 2;
  SLOT_COUNT: 2;
  BEAT_COUNT: 2;      -- beats of a burst, and of a commit into the line
  WORD_COUNT: 1;      -- words of the M plane
  ANSWER_BEATS: 1;
  SLOT1_LOOKUP: 1;
  OFFER_NONE: 3;

type
  addr_t: 0..ADDR_COUNT-1;
  way_t: 0..WAY_COUNT-1;
  id_t: 0..MSHR_COUNT-1;
  slot_t: 0..SLOT_COUNT-1;
  beats_t: 0..BEAT_COUNT;
  words_t: 0..WORD_COUNT;
  version_t: 0..1;

  kind_t: enum {SCHED, PREFETCH, LEARN};
  outcome_t: enum {GOOD, BAD};

  lookup_t: record
    valid: boolean;
    kind: kind_t;
    addr: addr_t;
    slot: slot_t;
    stale: boolean;     -- its job has ended, not in the design
  end;

  line_state_t: enum {INVALID, FILLING, VALID, WRITING};
  line_t: record
    state: line_state_t;
    addr: addr_t;
    source: addr_t;     -- address the data came from, not in the design
    version: version_t;
    expanding: boolean; -- pinned by the expander
    streaming: boolean; -- pinned by the answer stream
    reserved: boolean;  -- filled, its owner waits for the expander or answer stream
    held: boolean;      -- learner pin
  end;

  mshr_t: record
    busy: boolean;
    addr: addr_t;
    way: way_t;
    beats: beats_t;
    owner: kind_t;
    slot: slot_t;
    stale: boolean;
    filled: boolean;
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
  end;

  writeback_t: record
    busy: boolean;
    way: way_t;
    beats: beats_t;     -- beats written into the line
    issued: boolean;    -- AW and W sent
  end;

  event_t: enum {NOTHING, R_BEAT, R_ERROR, B_OKAY, B_ERROR, COMMIT, ABANDON, JOB_ENDS, LEARN_STARTS};

var
  -- DRAM
  memory: array[addr_t] of version_t;
  committed: array[addr_t] of version_t;  -- version of the last OKAY write

  -- CACHE
  address_stage: lookup_t;
  tag_stage: lookup_t;
  waited_on: boolean;   -- tag stage lookup waits on a fill, not in the design
  lines: array[way_t] of line_t;
  lru: way_t;
  mshrs: array[id_t] of mshr_t;
  expander: expander_t;
  stream: stream_t;
  writeback: writeback_t;

  -- SCHEDULER SLOTS AND LEARNER
  live: array[slot_t] of boolean;
  owed: array[slot_t] of boolean;  -- a result is still to come
  learner: learner_t;
  learner_bad: boolean;  -- answer of the learner's lookup

function other_way(way: way_t): way_t;
begin
  return WAY_COUNT - 1 - way;
end;

function pinned(line: line_t): boolean;
begin
  return line.state = FILLING | line.state = WRITING
       | line.expanding | line.streaming | line.reserved | line.held;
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

procedure clear_mshr(var mshr: mshr_t);
begin
  undefine mshr;
  mshr.busy := false;
end;

startstate
begin
  for a: addr_t do
    memory[a] := 0;
    committed[a] := 0;
  end;
  clear_lookup(address_stage);
  clear_lookup(tag_stage);
  waited_on := false;
  for w: way_t do
    clear_line(lines[w]);
    lines[w].expanding := false;
    lines[w].streaming := false;
    lines[w].reserved := false;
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
  for s: slot_t do
    live[s] := false;
    owed[s] := false;
  end;
  undefine learner;
  learner.state := L_IDLE;
  learner_bad := false;
end;

-- CLOCK
-- One rule is one cycle. Each cycle takes at most one event from outside the cache besides the
-- lookup that the scheduler offers.
-- Slot 0 looks up address 0, which the learner also uses, slot 1 looks up address 1, and the
-- scheduler prefetches address 2. Offer 1 is slot 1's lookup, offer 3 none.
ruleset event: event_t; id: id_t; offer: 0..OFFER_NONE do
  rule "cycle"
    (event = R_BEAT | event = R_ERROR | event = JOB_ENDS | id = 0)
    & (event != JOB_ENDS | live[id])
    & (event != R_BEAT | mshrs[id].busy & !mshrs[id].filled)
    & (event != R_ERROR | mshrs[id].busy & !mshrs[id].filled & mshrs[id].beats + 1 = BEAT_COUNT)
    & (event != B_OKAY & event != B_ERROR | writeback.busy & writeback.issued)
    & (event != COMMIT | learner.state = L_HOLD & !learner_bad & lines[learner.way].version = 0)
    & (event != ABANDON | learner.state = L_HOLD)
    & (offer != 0 | !owed[0] & !live[0])
    & (offer != SLOT1_LOOKUP | !owed[1] & !live[1])
    & (event != LEARN_STARTS | learner.state = L_IDLE)
  ==>
  var next_lines: array[way_t] of line_t;
      next_mshrs: array[id_t] of mshr_t;
      next_expander: expander_t;
      next_stream: stream_t;
      next_writeback: writeback_t;
      next_learner: learner_t;
      next_tag: lookup_t;
      next_address: lookup_t;
      next_lru: way_t;
      next_live: array[slot_t] of boolean;
      next_owed: array[slot_t] of boolean;
      next_waited: boolean;
      result_bad_for_tag: boolean;
      advance: boolean;
      hit: boolean;
      wait: boolean;
      way: way_t;
      victim: way_t;
      found: boolean;
      free_id: id_t;
      free: boolean;
      slot_live: array[slot_t] of boolean;
      slot: slot_t;
  begin
    next_lines := lines;
    next_mshrs := mshrs;
    next_expander := expander;
    next_stream := stream;
    next_writeback := writeback;
    next_learner := learner;
    next_tag := tag_stage;
    next_address := address_stage;
    next_lru := lru;
    next_live := live;
    next_owed := owed;
    next_waited := waited_on;
    result_bad_for_tag := false;

    -- SLOT
    -- A job that ends drops slot_live in this cycle, and a result or M plane word of that cycle
    -- is ignored.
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
        if mshrs[m].busy & mshrs[m].owner = SCHED & mshrs[m].slot = id then
          next_mshrs[m].stale := true;
        end;
      end;
      if expander.busy & expander.slot = id then next_expander.stale := true; end;
    end;

    -- FILL
    if event = R_BEAT | event = R_ERROR then
      way := mshrs[id].way;
      assert lines[way].state = FILLING & lines[way].addr = mshrs[id].addr "beat for a line that is not filling";
      next_mshrs[id].beats := mshrs[id].beats + 1;
      if mshrs[id].beats + 1 = BEAT_COUNT then
        if event = R_ERROR then
          clear_line(next_lines[way]);
          next_lines[way].held := false;
          if mshrs[id].owner = LEARN then
            assert learner.state = L_WAIT "answer the learner does not wait for";
            next_learner.state := L_HOLD;
            undefine next_learner.way;
            learner_bad := true;
          end;
          if mshrs[id].owner = SCHED then
            if slot_live[mshrs[id].slot] then
              assert !next_mshrs[id].stale "slot made ready on another job's result";
              next_live[mshrs[id].slot] := false;
            end;
            next_owed[mshrs[id].slot] := false;
          end;
          clear_mshr(next_mshrs[id]);
          if tag_stage.valid & tag_stage.addr = mshrs[id].addr then
            result_bad_for_tag := true;
          end;
        else
          assert memory[mshrs[id].addr] >= committed[mshrs[id].addr] "DRAM read older than a completed write";
          next_lines[way].state := VALID;
          next_lines[way].source := mshrs[id].addr;
          next_lines[way].version := memory[mshrs[id].addr];
          if mshrs[id].owner = PREFETCH then
            clear_mshr(next_mshrs[id]);
          else
            next_lines[way].reserved := true;
            next_mshrs[id].filled := true;
          end;
        end;
      end;
    end;

    -- WRITE RESPONSE
    if event = B_OKAY | event = B_ERROR then
      way := writeback.way;
      assert lines[way].state = WRITING & lines[way].held "write response for a line not held";
      assert learner.state = L_WAIT_B "write response the learner does not wait for";
      next_lines[way].held := false;
      if event = B_OKAY then
        committed[lines[way].addr] := lines[way].version;
        next_lines[way].state := VALID;
      else
        -- A failed write is taken to have landed, a torn one gives a later dropped fill.
        clear_line(next_lines[way]);
      end;
      undefine next_writeback;
      next_writeback.busy := false;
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

    -- The commit starts once no reader holds the line, and its first beat goes into the line in
    -- this cycle.
    if learner.state = L_COMMIT & !writeback.busy then
      way := learner.way;
      if !lines[way].expanding & !lines[way].streaming & !lines[way].reserved then
        assert lines[way].state = VALID & lines[way].held "commit into a line not held";
        next_lines[way].state := WRITING;
        next_lines[way].version := lines[way].version + 1;
        next_writeback.busy := true;
        next_writeback.way := way;
        next_writeback.beats := 1;
        next_writeback.issued := false;
        next_learner.state := L_WRITE;
      end;
    end;

    -- EXPANDER
    if expander.busy then
      way := expander.way;
      assert lines[way].state = VALID & lines[way].expanding "expander reads a line it does not pin";
      assert lines[way].source = lines[way].addr "line holds another address's data";
      if expander.words < WORD_COUNT then
        if slot_live[expander.slot] then
          assert !next_expander.stale "stale lookup wrote another job's M plane";
        end;
        next_expander.words := expander.words + 1;
      else
        next_lines[way].expanding := false;
        if slot_live[expander.slot] then
          assert !next_expander.stale "slot made ready on another job's result";
          next_live[expander.slot] := false;
        end;
        next_owed[expander.slot] := false;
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
    for m: id_t do
      if mshrs[m].busy & mshrs[m].filled then
        way := mshrs[m].way;
        if mshrs[m].owner = SCHED & !next_expander.busy then
          next_lines[way].reserved := false;
          next_lines[way].expanding := true;
          next_expander.busy := true;
          next_expander.way := way;
          next_expander.slot := mshrs[m].slot;
          next_expander.stale := next_mshrs[m].stale;
          next_expander.words := 0;
          clear_mshr(next_mshrs[m]);
        elsif mshrs[m].owner = LEARN & !next_stream.busy then
          next_lines[way].reserved := false;
          next_lines[way].streaming := true;
          next_stream.busy := true;
          next_stream.way := way;
          next_stream.beats := 0;
          assert learner.state = L_WAIT "answer the learner does not wait for";
          next_learner.state := L_READ;
          learner_bad := false;
          clear_mshr(next_mshrs[m]);
        end;
      end;
    end;

    -- TAG STAGE
    -- The decision reads the tables as this cycle's events leave them. A fill in flight is found
    -- by the miss-status registers, a filling line's tag alone is no match.
    advance := !tag_stage.valid;
    if tag_stage.valid & result_bad_for_tag & waited_on then
      if tag_stage.kind = SCHED then
        if slot_live[tag_stage.slot] then
          assert !next_tag.stale "slot made ready on another job's result";
          next_live[tag_stage.slot] := false;
        end;
        next_owed[tag_stage.slot] := false;
      elsif tag_stage.kind = LEARN then
        assert learner.state = L_WAIT "answer the learner does not wait for";
        next_learner.state := L_HOLD;
        undefine next_learner.way;
        learner_bad := true;
      end;
      advance := true;
    elsif tag_stage.valid then
      hit := false;
      wait := false;
      for w: way_t do
        if next_lines[w].state != INVALID & next_lines[w].addr = tag_stage.addr then
          way := w;
          hit := next_lines[w].state = VALID;
          wait := next_lines[w].state = WRITING;
        end;
      end;
      for m: id_t do
        if next_mshrs[m].busy & next_mshrs[m].addr = tag_stage.addr & !next_mshrs[m].filled then
          wait := true;
        end;
      end;

      if tag_stage.kind = PREFETCH & (hit | wait) then
        advance := true;
      elsif hit & tag_stage.kind = SCHED then
        if !next_expander.busy then
          next_lines[way].expanding := true;
          next_expander.busy := true;
          next_expander.way := way;
          next_expander.slot := tag_stage.slot;
          next_expander.stale := next_tag.stale;
          next_expander.words := 0;
          next_lru := other_way(way);
          advance := true;
        end;
      elsif hit & tag_stage.kind = LEARN then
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
      elsif wait then
        next_waited := true;

      -- miss
      else
        found := false;
        for w: way_t do
          if !found & next_lines[w].state = INVALID & !pinned(next_lines[w]) then
            victim := w;
            found := true;
          end;
        end;
        if !found & !pinned(next_lines[next_lru]) then
          victim := next_lru;
          found := true;
        end;
        if !found & !pinned(next_lines[other_way(next_lru)]) then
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
          next_lines[victim].addr := tag_stage.addr;
          if tag_stage.kind = LEARN then
            next_lines[victim].held := true;
            next_learner.way := victim;
          end;
          next_lru := other_way(victim);
          next_mshrs[free_id].busy := true;
          next_mshrs[free_id].addr := tag_stage.addr;
          next_mshrs[free_id].way := victim;
          next_mshrs[free_id].beats := 0;
          next_mshrs[free_id].owner := tag_stage.kind;
          if tag_stage.kind = SCHED then
            next_mshrs[free_id].slot := tag_stage.slot;
            next_mshrs[free_id].stale := next_tag.stale;
          end;
          next_mshrs[free_id].filled := false;
          advance := true;
        elsif tag_stage.kind = PREFETCH then
          advance := true;
        end;
      end;
    end;

    -- ADDRESS STAGE
    -- The learner's lookup goes ahead of the scheduler's.
    if advance then
      next_tag := next_address;
      next_waited := false;
      clear_lookup(next_address);
      if learner.state = L_ASK then
        next_address.valid := true;
        next_address.kind := LEARN;
        next_address.addr := learner.addr;
        next_learner.state := L_WAIT;
      elsif offer = 2 then
        next_address.valid := true;
        next_address.kind := PREFETCH;
        next_address.addr := offer;
      elsif offer = 0 | offer = SLOT1_LOOKUP then
        slot := offer = 0 ? 0 : 1;
        next_address.valid := true;
        next_address.kind := SCHED;
        next_address.addr := slot;
        next_address.slot := slot;
        next_address.stale := false;
        next_live[slot] := true;
        next_owed[slot] := true;
      end;
    end;

    -- LEARNER START
    -- Addresses are alike, so the learner works on address 0 alone.
    if event = LEARN_STARTS then
      next_learner.state := L_ASK;
      next_learner.addr := 0;
    end;

    lines := next_lines;
    mshrs := next_mshrs;
    expander := next_expander;
    stream := next_stream;
    writeback := next_writeback;
    learner := next_learner;
    tag_stage := next_tag;
    address_stage := next_address;
    lru := next_lru;
    live := next_live;
    owed := next_owed;
    waited_on := next_waited;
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
    lines[w].state = WRITING -> !(lines[w].expanding | lines[w].streaming | lines[w].reserved)
  end;

invariant "held line keeps the learner's address"
  (learner.state = L_READ | learner.state = L_COMMIT | learner.state = L_WRITE
   | learner.state = L_WAIT_B | learner.state = L_HOLD & !learner_bad) ->
    (lines[learner.way].held & (lines[learner.way].state = VALID | lines[learner.way].state = WRITING)
     & lines[learner.way].addr = learner.addr);

-- PROGRESS
liveness "every request can complete"
  !address_stage.valid & !tag_stage.valid & !expander.busy & !stream.busy & !writeback.busy
  & learner.state = L_IDLE & forall s: slot_t do !owed[s] end & forall m: id_t do !mshrs[m].busy end;

-- REACHED SCENARIOS
cover "lookup waits on a fill"
  tag_stage.valid & waited_on & exists m: id_t do mshrs[m].busy & mshrs[m].addr = tag_stage.addr end;

cover "every way pinned with a lookup in the tag stage"
  tag_stage.valid & forall w: way_t do pinned(lines[w]) end;

cover "prefetch into a full set beside the learner's line"
  tag_stage.valid & tag_stage.kind = PREFETCH & learner.state = L_HOLD & !learner_bad
  & forall w: way_t do lines[w].state = VALID & lines[w].addr != tag_stage.addr end;

cover "commit waits for a reader"
  learner.state = L_COMMIT & (lines[learner.way].expanding | lines[learner.way].reserved);

cover "lookup waits on a write-back"
  tag_stage.valid & exists w: way_t do lines[w].state = WRITING & lines[w].addr = tag_stage.addr end;

cover "stale lookup in the expander"
  expander.busy & expander.stale;

cover "fill owner waits for the expander"
  expander.busy & exists m: id_t do mshrs[m].busy & mshrs[m].filled & mshrs[m].owner = SCHED end;

cover "every register busy with a lookup in the tag stage"
  tag_stage.valid & forall m: id_t do mshrs[m].busy end;
