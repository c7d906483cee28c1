package bs_ref_learner_pkg;
  import bs_pkg::*;
  import bs_dec_model_pkg::*;
  import bs_ref_defect_pkg::*;

  typedef struct packed {
    logic [3:0] reliability;
    logic [3:0] promote;
    logic [3:0] age_limit;
  } learn_cfg_t;

  // Everything the learner reads of one job.
  typedef struct {
    logic [KEY_W-1:0] key;
    page_type_e       page_type;
    read_mode_e       mode;  // latest read
    logic [31:0]      table_word;  // LLR table of page type and latest mode
    plane_t           h;
    plane_t           s1;
    plane_t           s2;
    plane_t           d;
    plane_t           x;
  } learn_job_t;

  typedef struct {
    bit           write;  // commit, otherwise abandon
    defect_entry_t entry;
    entry_beats_t beats;
    int unsigned  evidence_count;
    int unsigned  hits;  // same-direction evidence on a used slot
    int unsigned  flips;  // opposite-direction evidence on a used slot
    int unsigned  aged;
    int unsigned  dropped_age;
    int unsigned  added;
    int unsigned  dropped_overflow;
  } learn_result_t;

  // CONFIGURATION
  function automatic learn_cfg_t learn_config(logic [31:0] value);
    learn_cfg_t cfg;
    cfg.reliability = value[3:0];
    cfg.promote = value[11:8];
    cfg.age_limit = value[19:16];
    return cfg;
  endfunction

  // ENTRIES
  function automatic entry_beats_t learn_encode(defect_entry_t entry);
    entry_beats_t beats;
    encode_entry(entry, beats);
    return beats;
  endfunction

  function automatic void learn_sort_positions(ref defect_slot_t slots[$]);
    for (int i = 1; i < slots.size(); i++) begin
      defect_slot_t slot = slots[i];
      int k = i - 1;
      while (k >= 0 && slots[k].position > slot.position) begin
        slots[k+1] = slots[k];
        k--;
      end
      slots[k+1] = slot;
    end
  endfunction

  // A promoted entry as the learner leaves it, slots given in any order.
  function automatic defect_entry_t learn_promoted_entry(
      logic [KEY_W-1:0] key, int unsigned position[$], bit stuck[$], int unsigned promote,
      int unsigned next_column = 0);
    defect_entry_t entry = empty_entry(key);
    defect_slot_t  slots[$];
    foreach (position[i]) begin
      defect_slot_t slot;
      slot.position = 16'(position[i]);
      slot.stuck = stuck[i];
      slot.hits = promote;
      slot.age = 0;
      slots.push_back(slot);
    end
    learn_sort_positions(slots);
    entry.next_column = next_column;
    foreach (slots[i])
    if (i < ENTRY_SLOTS)
      add_slot(entry, slots[i].position, slots[i].stuck, slots[i].hits, slots[i].age);
    return entry;
  endfunction

  // EVIDENCE
  function automatic int unsigned table_magnitude(logic [31:0] table_word, int unsigned index);
    logic signed [3:0] value = table_word[4*index+:4];
    return (value < 0) ? -int'(value) : int'(value);
  endfunction

  // Evidence of every position, a whole column at a time.
  function automatic void learn_evidence(const ref learn_job_t job, input learn_cfg_t cfg,
                                         ref plane_t evidence);
    int unsigned size = (job.mode == READ_HARD) ? 2 : (job.mode == READ_SOFT2) ? 4 : 8;
    for (int c = 0; c < int'(NUM_COLS); c++) begin
      logic [Z-1:0] reliable = '0;
      if (job.mode == READ_HARD) reliable = '1;
      else begin
        for (int index = 0; index < int'(size); index++) begin
          logic [Z-1:0] match;
          if (table_magnitude(job.table_word, index) < cfg.reliability) continue;
          if (job.mode == READ_SOFT2)
            match = (index[1] ? job.h[c] : ~job.h[c]) & (index[0] ? job.s1[c] : ~job.s1[c]);
          else
            match = (index[2] ? job.h[c] : ~job.h[c]) & (index[1] ? job.s1[c] : ~job.s1[c]) &
                (index[0] ? job.s2[c] : ~job.s2[c]);
          reliable |= match;
        end
      end
      evidence[c] = ~job.d[c] & (job.h[c] ^ job.x[c]) & reliable;
    end
  endfunction

  function automatic int unsigned learn_scan_rank(int unsigned position, int unsigned start);
    return (position + CODE_BITS - Z * start) % CODE_BITS;
  endfunction

  // Survivor order when the list overflows: promoted, higher count, lower age, then earlier in
  // this job's scan order from column c0.
  function automatic bit learn_keeps_before(defect_slot_t a, defect_slot_t b, int unsigned promote,
                                            int unsigned start);
    bit promoted_a = a.hits >= promote;
    bit promoted_b = b.hits >= promote;
    if (promoted_a != promoted_b) return promoted_a;
    if (a.hits != b.hits) return a.hits > b.hits;
    if (a.age != b.age) return a.age < b.age;
    return learn_scan_rank(a.position, start) < learn_scan_rank(b.position, start);
  endfunction

  // LEARNER
  // A rebuild starts like an absent entry and is written even when it gains no slot.
  function automatic learn_result_t learn_run(input lookup_e outcome, input defect_entry_t old,
                                              const ref learn_job_t job, input learn_cfg_t cfg,
                                              input bit rebuild = 1'b0);
    learn_result_t result;
    defect_slot_t  kept[$];
    defect_slot_t  fresh[$];
    defect_slot_t  pool[$];
    bit            used[int unsigned];
    int unsigned   start;
    defect_slot_t  slot;
    plane_t        evidence;

    result.write = 1'b0;
    result.evidence_count = 0;
    result.hits = 0;
    result.flips = 0;
    result.aged = 0;
    result.dropped_age = 0;
    result.added = 0;
    result.dropped_overflow = 0;
    result.entry = empty_entry(job.key);
    foreach (result.beats[b]) result.beats[b] = '0;
    if (outcome == LOOKUP_BAD) return result;
    if (outcome != LOOKUP_PRESENT) old = empty_entry(job.key);
    start = old.next_column;
    learn_evidence(job, cfg, evidence);

    // used slots
    for (int s = 0; s < int'(old.count); s++) begin
      int unsigned c = old.slots[s].position / Z;
      int unsigned j = old.slots[s].position % Z;
      slot = old.slots[s];
      used[slot.position] = 1'b1;
      if (evidence[c][j]) begin
        if (job.h[c][j] == slot.stuck) begin
          if (slot.hits != 15) slot.hits++;
          slot.age = 0;
          result.hits++;
        end else begin
          slot.stuck = job.h[c][j];
          slot.hits = 1;
          slot.age = 0;
          result.flips++;
        end
      end else if (slot.hits < cfg.promote) begin
        if (slot.age != 15) slot.age++;
        result.aged++;
        if (slot.age >= cfg.age_limit) begin
          result.dropped_age++;
          continue;
        end
      end
      kept.push_back(slot);
    end

    // new positions in scan order from the start column
    for (int step = 0; step < int'(NUM_COLS); step++) begin
      int unsigned c = (start + step) % NUM_COLS;
      if (evidence[c] == '0) continue;
      for (int j = 0; j < int'(Z); j++) begin
        if (!evidence[c][j]) continue;
        result.evidence_count++;
        if (used.exists(c * Z + j) || fresh.size() >= ENTRY_SLOTS) continue;
        slot.position = 16'(c * Z + j);
        slot.stuck = job.h[c][j];
        slot.hits = 1;
        slot.age = 0;
        fresh.push_back(slot);
      end
    end
    result.added = fresh.size();
    if (outcome != LOOKUP_PRESENT && fresh.size() == 0 && !rebuild) return result;

    // survivors
    pool = {kept, fresh};
    if (pool.size() > ENTRY_SLOTS) begin
      for (int i = 1; i < pool.size(); i++) begin
        int k = i - 1;
        slot = pool[i];
        while (k >= 0 && learn_keeps_before(
            slot, pool[k], cfg.promote, start
        )) begin
          pool[k+1] = pool[k];
          k--;
        end
        pool[k+1] = slot;
      end
      result.dropped_overflow = pool.size() - ENTRY_SLOTS;
      while (pool.size() > ENTRY_SLOTS) void'(pool.pop_back());
    end
    learn_sort_positions(pool);

    // new entry
    result.entry = empty_entry(job.key);
    result.entry.overflow = old.overflow + result.dropped_overflow;
    if (result.entry.overflow > 16'hFFFF) result.entry.overflow = 16'hFFFF;
    result.entry.next_column = (start + 1) % NUM_COLS;
    foreach (pool[i])
    add_slot(result.entry, pool[i].position, pool[i].stuck, pool[i].hits, pool[i].age);
    result.beats = learn_encode(result.entry);
    result.write = 1'b1;
    return result;
  endfunction

  function automatic string learn_slot_text(defect_slot_t slot);
    return $sformatf("position %0d stuck %0d count %0d age %0d", slot.position, slot.stuck,
                     slot.hits, slot.age);
  endfunction

  function automatic string learn_describe(defect_entry_t entry);
    return $sformatf(
        "key 0x%08h valid %0d slots %0d overflow %0d next column %0d",
        entry.key,
        entry.valid,
        entry.count,
        entry.overflow,
        entry.next_column
    );
  endfunction

endpackage
