package bs_ref_learner_pkg;
  import bs_pkg::*;
  import bs_defect_pkg::*;
  import bs_dec_model_pkg::*;

  typedef logic [AXI_DATA_W-1:0] entry_beats_t[ENTRY_BEATS];

  typedef struct {
    logic [KEY_W-1:0] key;
    bit               valid;
    int unsigned      count;
    int unsigned      overflow;
    int unsigned      next_column;
    defect_slot_t     slots[ENTRY_SLOTS];
  } learn_entry_t;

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
    learn_entry_t entry;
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
  localparam logic [31:0] RESET_LEARN_CFG = 32'h0008_0304;
  localparam logic [15:0] ADDR_LEARN_CFG = 16'h0024;

  function automatic learn_cfg_t learn_cfg(logic [31:0] value);
    learn_cfg_t cfg;
    cfg.reliability = value[3:0];
    cfg.promote = value[11:8];
    cfg.age_limit = value[19:16];
    return cfg;
  endfunction

  // ENTRY CODING
  function automatic logic [15:0] learn_crc16(entry_beats_t beats);
    logic [15:0] crc = 16'hFFFF;
    for (int b = 0; b < int'(ENTRY_BEATS); b++) begin
      for (int i = 0; i < 16; i++) begin
        logic [7:0] value = beats[b][8*i+:8];
        if (b == 0 && i >= 14) value = '0;
        crc ^= {value, 8'h00};
        for (int k = 0; k < 8; k++) crc = crc[15] ? (crc << 1) ^ 16'h1021 : crc << 1;
      end
    end
    return crc;
  endfunction

  function automatic learn_entry_t learn_empty(logic [KEY_W-1:0] key);
    learn_entry_t entry;
    entry.key = key;
    entry.valid = 1'b0;
    entry.count = 0;
    entry.overflow = 0;
    entry.next_column = 0;
    foreach (entry.slots[s]) entry.slots[s] = '0;
    return entry;
  endfunction

  // Beats of an entry with the CRC-16 filled in.
  function automatic entry_beats_t learn_encode(learn_entry_t entry);
    entry_beats_t  beats;
    entry_header_t header;
    header = '0;
    header.key = entry.key;
    header.valid = entry.valid;
    header.count = SLOT_COUNT_W'(entry.count);
    header.overflow = OVERFLOW_W'(entry.overflow);
    header.next_column = 8'(entry.next_column);
    beats[0] = header;
    for (int b = 1; b < int'(ENTRY_BEATS); b++) beats[b] = '0;
    for (int s = 0; s < int'(entry.count) && s < int'(ENTRY_SLOTS); s++)
      beats[1+s/SLOTS_PER_BEAT][32*(s%SLOTS_PER_BEAT)+:32] = entry.slots[s];
    header.crc = learn_crc16(beats);
    beats[0] = header;
    return beats;
  endfunction

  function automatic learn_entry_t learn_decode(entry_beats_t beats);
    learn_entry_t  entry;
    entry_header_t header = beats[0];
    entry.key = header.key;
    entry.valid = header.valid;
    entry.count = header.count;
    entry.overflow = header.overflow;
    entry.next_column = header.next_column;
    foreach (entry.slots[s]) entry.slots[s] = beats[1+s/SLOTS_PER_BEAT][32*(s%SLOTS_PER_BEAT)+:32];
    return entry;
  endfunction

  // Outcome of an entry read for a key.
  function automatic entry_outcome_e learn_outcome(entry_beats_t beats, logic [KEY_W-1:0] key);
    entry_header_t header = beats[0];
    learn_entry_t  entry;
    if (!header.valid) return ENTRY_ABSENT;
    if (header.crc != learn_crc16(beats) || header.count > ENTRY_SLOTS || header.next_column >= NUM_COLS)
      return ENTRY_BAD;
    entry = learn_decode(beats);
    for (int s = 0; s < int'(entry.count); s++) begin
      if (entry.slots[s].position >= CODE_BITS) return ENTRY_BAD;
      if (s > 0 && entry.slots[s].position <= entry.slots[s-1].position) return ENTRY_BAD;
    end
    return (header.key == key) ? ENTRY_PRESENT : ENTRY_ABSENT;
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
  function automatic learn_entry_t learn_promoted_entry(logic [KEY_W-1:0] key,
                                                        int unsigned position[$],
                                                        bit stuck[$], int unsigned promote,
                                                        int unsigned next_column = 0);
    learn_entry_t entry = learn_empty(key);
    defect_slot_t slots[$];
    foreach (position[i]) begin
      defect_slot_t slot = '0;
      slot.position = POSITION_W'(position[i]);
      slot.stuck = stuck[i];
      slot.count = HIT_COUNT_W'(promote);
      slots.push_back(slot);
    end
    learn_sort_positions(slots);
    entry.valid = 1'b1;
    entry.next_column = next_column;
    foreach (slots[i]) begin
      if (i >= ENTRY_SLOTS) break;
      entry.slots[i] = slots[i];
      entry.count++;
    end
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

  // Survivor order when the list overflows: promoted, higher count, lower age, lower position.
  function automatic bit learn_keeps_before(defect_slot_t a, defect_slot_t b, int unsigned promote);
    bit promoted_a = a.count >= promote;
    bit promoted_b = b.count >= promote;
    if (promoted_a != promoted_b) return promoted_a;
    if (a.count != b.count) return a.count > b.count;
    if (a.age != b.age) return a.age < b.age;
    return a.position < b.position;
  endfunction

  // LEARNER
  function automatic learn_result_t learn_run(input entry_outcome_e outcome,
                                              input learn_entry_t old, const ref learn_job_t job,
                                              input learn_cfg_t cfg);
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
    result.entry = learn_empty(job.key);
    foreach (result.beats[b]) result.beats[b] = '0;
    if (outcome == ENTRY_BAD) return result;
    if (outcome != ENTRY_PRESENT) old = learn_empty(job.key);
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
          if (slot.count != 15) slot.count++;
          slot.age = 0;
          result.hits++;
        end else begin
          slot.stuck = job.h[c][j];
          slot.count = 1;
          slot.age = 0;
          result.flips++;
        end
      end else if (slot.count < cfg.promote) begin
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
        slot = '0;
        slot.position = POSITION_W'(c * Z + j);
        slot.stuck = job.h[c][j];
        slot.count = 1;
        fresh.push_back(slot);
      end
    end
    result.added = fresh.size();
    if (outcome != ENTRY_PRESENT && fresh.size() == 0) return result;

    // survivors
    pool = {kept, fresh};
    if (pool.size() > ENTRY_SLOTS) begin
      for (int i = 1; i < pool.size(); i++) begin
        int k = i - 1;
        slot = pool[i];
        while (k >= 0 && learn_keeps_before(slot, pool[k], cfg.promote)) begin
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
    result.entry = learn_empty(job.key);
    result.entry.valid = 1'b1;
    result.entry.count = pool.size();
    result.entry.overflow = old.overflow + result.dropped_overflow;
    if (result.entry.overflow > 16'hFFFF) result.entry.overflow = 16'hFFFF;
    result.entry.next_column = (start + 1) % NUM_COLS;
    foreach (pool[i]) result.entry.slots[i] = pool[i];
    result.beats = learn_encode(result.entry);
    result.write = 1'b1;
    return result;
  endfunction

  function automatic string learn_slot_text(defect_slot_t slot);
    return $sformatf("position %0d stuck %0d count %0d age %0d", slot.position, slot.stuck,
                     slot.count, slot.age);
  endfunction

  function automatic string learn_describe(learn_entry_t entry);
    return $sformatf("key 0x%08h valid %0d slots %0d overflow %0d next column %0d", entry.key,
                     entry.valid, entry.count, entry.overflow, entry.next_column);
  endfunction

endpackage
