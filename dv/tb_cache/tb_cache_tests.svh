// HIT AND MISS
task automatic test_hit();
  int unsigned keys[$];
  for (int index = 0; index < 6; index++) begin
    int unsigned key = key_in_set(index % 3, keys);
    keys.push_back(key);
    store(key, promoted_entry(key, 1 + 11 * index));
  end
  foreach (keys[index]) begin
    lookup(index % NUM_SLOTS, keys[index]);
    wait_results();
  end
  if (u_dram.read_log.size() != keys.size()) fail("first lookups did not read each entry once");
  // Each entry again, in another order, without a DRAM read.
  for (int index = keys.size() - 1; index >= 0; index--) lookup(index % NUM_SLOTS, keys[index]);
  wait_results();
  if (u_dram.read_log.size() != keys.size()) fail("a hit read DRAM");
  check_statistics(0, 0);
endtask

task automatic test_miss();
  int unsigned keys[$];
  entry_fields_t fields;
  // A cleared table, an invalid header, another key, no promoted slot, threshold 0 and 15.
  for (int index = 0; index < 5; index++) keys.push_back(key_in_set(index, keys));
  fields = random_fields(keys[1], 5);
  fields.valid = 1'b0;
  store(keys[1], encode(fields));
  store(keys[2], promoted_entry(keys[2] ^ 32'h0010_0000, 7));
  fields = random_fields(keys[3], 9);
  foreach (fields.slots[index]) fields.slots[index].count = 2;
  store(keys[3], encode(fields));
  fields = random_fields(keys[4], 12);
  foreach (fields.slots[index]) fields.slots[index].count = index;
  store(keys[4], encode(fields));
  foreach (keys[index]) lookup(index % NUM_SLOTS, keys[index]);
  wait_results();
  cfg.promote_threshold = 0;
  foreach (keys[index]) lookup(index % NUM_SLOTS, keys[index]);
  wait_results();
  cfg.promote_threshold = 15;
  foreach (keys[index]) lookup(index % NUM_SLOTS, keys[index]);
  wait_results();
  if (u_dram.read_log.size() != keys.size()) fail("entries read more than once");
  check_statistics(0, 0);
endtask

// A lookup behind a prefetch of the same entry waits on its fill.
task automatic test_pending();
  int unsigned keys[$];
  u_dram.latency_min = 40;
  u_dram.latency_max = 80;
  for (int index = 0; index < 4; index++) begin
    keys.push_back(key_in_set(index, keys));
    store(keys[index], promoted_entry(keys[index], 20));
  end
  foreach (keys[index]) prefetch(keys[index]);
  foreach (keys[index]) lookup(index % NUM_SLOTS, keys[index]);
  wait_results();
  // Two lookups of one entry while the fill is in flight.
  keys.push_back(key_in_set(7, keys));
  store(keys[4], promoted_entry(keys[4], 3));
  lookup(0, keys[4]);
  lookup(1, keys[4]);
  wait_results();
  if (u_dram.read_log.size() != keys.size()) fail("a pending fill was read twice");
  check_statistics(0, 0);
endtask

// Eight reads in flight with interleaved data.
task automatic test_inflight();
  int unsigned keys[$];
  u_dram.latency_min = 20;
  u_dram.latency_max = 40;
  u_dram.r_gap_pct = 5;
  for (int index = 0; index < 8; index++) begin
    keys.push_back(key_in_set(index, keys));
    store(keys[index], promoted_entry(keys[index], 8 * index + 1));
  end
  u_dram.hold_reads = 1'b1;
  foreach (keys[index]) prefetch(keys[index]);
  repeat (60) @(posedge clk);
  if (u_dram.outstanding != 8)
    fail($sformatf("%0d reads in flight, expected 8", u_dram.outstanding));
  u_dram.hold_reads = 1'b0;
  wait_quiet();
  if (u_dram.max_outstanding != 8) fail("never eight reads in flight");
  if (u_dram.interleaves == 0) fail("read data never interleaved");
  foreach (keys[index]) lookup(index % NUM_SLOTS, keys[index]);
  wait_results();
  if (u_dram.read_log.size() != 8) fail("prefetched entries read again");
  // Eight fills in flight: a lookup waits for a register, a prefetch is dropped.
  u_dram.hold_reads = 1'b1;
  for (int index = 0; index < 9; index++) begin
    keys.push_back(key_in_set(8 + index % 8, keys));
    store(keys[$], present_entry(keys[$], index));
  end
  for (int index = 8; index < 16; index++) prefetch(keys[index]);
  repeat (20) @(posedge clk);
  prefetch(keys[16]);
  repeat (10) @(posedge clk);
  lookup(0, keys[16]);
  repeat (80) @(posedge clk);
  if (u_dram.read_log.size() != 16) fail("a miss issued a read with every register busy");
  if (expected.size() != 1) fail("the lookup did not wait for a register");
  u_dram.hold_reads = 1'b0;
  wait_results();
  wait_quiet();
  if (u_dram.read_log.size() != 17) fail("the waiting lookup never read its entry");
  check_statistics(1, 0);
endtask

// Every way of a set pinned by a fill, then LRU replacement.
task automatic test_pinned();
  int unsigned keys[$];
  int unsigned reads;
  for (int index = 0; index < 6; index++) begin
    keys.push_back(key_in_set(5, keys));
    store(keys[index], promoted_entry(keys[index], 10));
  end
  u_dram.hold_reads = 1'b1;
  for (int index = 0; index < 4; index++) prefetch(keys[index]);
  repeat (30) @(posedge clk);
  // A prefetch into the full set is dropped, a lookup waits.
  prefetch(keys[4]);
  repeat (30) @(posedge clk);
  if (u_dram.read_log.size() != 4) fail("a prefetch into a pinned set was not dropped");
  lookup(0, keys[4]);
  repeat (100) @(posedge clk);
  if (u_dram.read_log.size() != 4) fail("a lookup replaced a pinned line");
  if (expected.size() != 1) fail("the lookup into a pinned set did not wait");
  u_dram.hold_reads = 1'b0;
  wait_results();
  wait_quiet();
  // LRU order in another set, filled in key order.
  keys.delete();
  for (int index = 0; index < 6; index++) begin
    keys.push_back(key_in_set(6, keys));
    store(keys[index], promoted_entry(keys[index], 10));
  end
  for (int index = 0; index < 4; index++) prefetch(keys[index]);
  wait_quiet();
  lookup(0, keys[4]);
  wait_results();
  reads = u_dram.read_log.size();
  for (int index = 1; index < 5; index++) lookup(index % NUM_SLOTS, keys[index]);
  wait_results();
  if (u_dram.read_log.size() != reads) fail("a recently used line was replaced");
  lookup(0, keys[0]);
  wait_results();
  if (u_dram.read_log.size() != reads + 1) fail("the replaced line was still cached");
  // From the oldest: keys 2, 3, 4 and 0.
  lookup(1, keys[5]);
  wait_results();
  lookup(2, keys[4]);
  wait_results();
  if (u_dram.read_log.size() != reads + 2) fail("LRU order broken");
  lookup(0, keys[2]);
  wait_results();
  lookup(1, keys[0]);
  wait_results();
  if (u_dram.read_log.size() != reads + 3) fail("LRU victim not the oldest way");
  lookup(2, keys[3]);
  wait_results();
  if (u_dram.read_log.size() != reads + 4) fail("replaced line still cached");
  check_statistics(1, 0);
endtask

// CORRUPTED ENTRIES
task automatic test_corrupt();
  int unsigned keys[$];
  int unsigned bad = 0;
  entry_fields_t fields;
  entry_t entry;
  entry_outcome_e outcome;
  entry_t beats;
  // A flipped bit in each beat position.
  for (int beat = 0; beat < ENTRY_BEATS; beat++) begin
    int unsigned bit_index;
    keys.push_back(key_in_set(beat % 16, keys));
    entry = promoted_entry(keys[$], 64);
    do bit_index = $urandom_range(0, AXI_DATA_W - 1); while (beat == 0 && bit_index == 31);
    entry[beat][bit_index] = ~entry[beat][bit_index];
    store(keys[$], entry);
    lookup_expect(beat % NUM_SLOTS, keys[$], MASK_BAD);
    bad++;
  end
  wait_results();
  // Structure errors with a good CRC-16.
  for (int kind = 0; kind < 6; kind++) begin
    keys.push_back(key_in_set(kind, keys));
    fields = random_fields(keys[$], 40);
    fields.slots[0].count = 15;
    entry = encode(fields);
    case (kind)
      0: entry[0][38:32] = 7'd65;
      1: entry[0][38:32] = 7'd127;
      2: begin  // two slots swapped
        logic [31:0] word = entry[3][31:0];
        entry[3][31:0] = entry[3][63:32];
        entry[3][63:32] = word;
      end
      3: entry[5][47:32] = entry[5][15:0];  // a repeated position
      4: entry[16][127:96] = 32'h0000_9000;  // last slot at 36,864
      default: entry[0][71:64] = 8'd144;
    endcase
    if (kind == 4) entry[0][38:32] = 7'd64;
    entry[0][127:112] = crc16(entry);
    store(keys[$], entry);
    if (!entry_bad(entry)) fail($sformatf("model: structure case %0d is not bad", kind));
    lookup_expect(kind % NUM_SLOTS, keys[$], MASK_BAD);
    bad++;
  end
  wait_results();
  // Next column 143 and a bad field under a clear valid bit are fine.
  keys.push_back(key_in_set(9, keys));
  fields = random_fields(keys[$], 10);
  fields.next_column = 143;
  fields.slots[3].count = 15;
  store(keys[$], encode(fields));
  lookup(0, keys[$]);
  keys.push_back(key_in_set(10, keys));
  entry = promoted_entry(keys[$], 10);
  entry[0][31] = 1'b0;
  entry[0][71:64] = 8'd200;
  store(keys[$], entry);
  lookup(1, keys[$]);
  wait_results();
  // A dropped entry is read again, and the learner sees it bad.
  lookup_expect(2, keys[0], MASK_BAD);
  wait_results();
  bad++;
  learn_lookup(keys[1], outcome, beats);
  if (outcome != ENTRY_CORRUPT) fail("learner lookup of a bad entry not corrupt");
  learn_abandon();
  bad++;
  check_statistics(0, bad, 1);
  if (u_dram.read_log.size() != keys.size() + 2) fail("bad entries kept in the cache");
endtask

task automatic test_error();
  int unsigned keys[$];
  logic [39:0] addr;
  entry_outcome_e outcome;
  entry_t beats;
  for (int index = 0; index < 17; index++) begin
    keys.push_back(key_in_set(index % 16, keys));
    store(keys[index], promoted_entry(keys[index], 30));
    addr = table_address(cfg.defect_base, cfg.defect_size_log2, keys[index]);
    u_dram.error_beat_of[addr] = index;
  end
  // Two lookups of one entry share its failed fill and are both told bad.
  lookup_expect(0, keys[0], MASK_BAD);
  lookup_expect(1, keys[0], MASK_BAD);
  for (int index = 1; index < 17; index++) lookup_expect(index % NUM_SLOTS, keys[index], MASK_BAD);
  wait_results();
  if (u_dram.read_log.size() != 17) fail("a failed fill was read twice");
  // The next read succeeds.
  foreach (keys[index]) lookup(index % NUM_SLOTS, keys[index]);
  wait_results();
  if (u_dram.read_log.size() != 34) fail("dropped entries kept in the cache");
  addr = table_address(cfg.defect_base, cfg.defect_size_log2, keys[3]);
  u_dram.error_beat_of[addr] = 16;
  keys.push_back(key_in_set(3, keys));
  store(keys[$], present_entry(keys[$], 2));
  addr = table_address(cfg.defect_base, cfg.defect_size_log2, keys[$]);
  u_dram.error_beat_of[addr] = 0;
  learn_lookup(keys[$], outcome, beats);
  if (outcome != ENTRY_BAD) fail("learner lookup after an error response not bad");
  learn_abandon();
  // A lookup that waited on a failed fill keeps its verdict while the expander is busy.
  keys.push_back(key_in_set(4, keys));
  store(keys[$], promoted_entry(keys[$], 64));
  lookup(0, keys[$]);
  wait_results();
  keys.push_back(key_in_set(5, keys));
  store(keys[$], promoted_entry(keys[$], 4));
  addr = table_address(cfg.defect_base, cfg.defect_size_log2, keys[$]);
  u_dram.error_beat_of[addr] = 2;
  u_dram.latency_min = 1;
  u_dram.latency_max = 2;
  u_dram.r_gap_pct = 0;
  lookup(0, keys[$-1]);
  prefetch(keys[$]);
  lookup_expect(1, keys[$], MASK_BAD);
  wait_results();
  check_statistics(0, 19, 1);
endtask

// A full entry, with promoted slots sharing columns and both ends of the codeword.
task automatic test_full64();
  int unsigned key;
  entry_fields_t fields;
  int unsigned positions[$];
  for (int round = 0; round < 4; round++) begin
    key = key_in_set(round);
    fields.valid = 1'b1;
    fields.key = key;
    fields.overflow = 16'hFFFF;
    fields.next_column = 0;
    fields.slots.delete();
    positions.delete();
    positions.push_back(0);
    positions.push_back(CODE_BITS - 1);
    for (int index = 0; index < 20; index++) positions.push_back(7 * Z + 3 * index);
    while (positions.size() < 64) begin
      int unsigned position = $urandom_range(0, CODE_BITS - 1);
      if (!(position inside {positions})) positions.push_back(position);
    end
    positions.sort();
    foreach (positions[index]) begin
      slot_t slot;
      slot.position = positions[index];
      slot.stuck = index % 2;
      slot.count = round == 0 ? 15 : $urandom_range(0, 15);
      slot.age = 0;
      fields.slots.push_back(slot);
    end
    store(key, encode(fields));
    lookup(round % NUM_SLOTS, key);
    wait_results();
  end
  check_statistics(0, 0);
endtask

// STALE LOOKUPS
task automatic test_stale();
  int unsigned keys[$];
  int unsigned writes;
  for (int index = 0; index < 6; index++) begin
    keys.push_back(key_in_set(index, keys));
    store(keys[index], promoted_entry(keys[index], 40));
  end
  stale_test = 1'b1;
  // The slot leaves mid-expansion: no word after that and no result.
  lookup(1, keys[0]);
  while (!(plane_writes[1] >= 50)) @(posedge clk);
  leave_slot(1);
  @(posedge clk);
  writes = plane_writes[1];
  repeat (300) @(posedge clk);
  if (plane_writes[1] != writes) fail("M plane written after the slot went stale");
  // The slot leaves while its own fill is in flight.
  u_dram.latency_min = 60;
  u_dram.latency_max = 60;
  lookup(2, keys[1]);
  repeat (20) @(posedge clk);
  leave_slot(2);
  // The slot leaves while its lookup waits on a prefetch's fill.
  prefetch(keys[2]);
  lookup(0, keys[2]);
  repeat (20) @(posedge clk);
  leave_slot(0);
  wait_quiet();
  repeat (100) @(posedge clk);
  if (plane_writes[2] != 0 || plane_writes[0] != 0) fail("M plane written for a stale lookup");
  // Live again for the next lookups of the same slots.
  stale_test = 1'b0;
  lookup(2, keys[1]);
  lookup(0, keys[2]);
  lookup(1, keys[3]);
  wait_results();
  check_statistics(0, 0);
endtask

// STALE SWEEP
// Expander states by their codes in the RTL's enum
localparam logic [2:0] EXPANDER_LOAD = 3'd1;
localparam logic [2:0] EXPANDER_FLUSH = 3'd3;

int unsigned stale_in_stage = 0;
int unsigned stale_in_load = 0;
int unsigned stale_in_flush = 0;

always @(posedge clk) begin
  if (rst_n && u_dut.u_tags.stage_valid_q && u_dut.u_tags.stage_stale) stale_in_stage++;
  if (rst_n && u_dut.u_expander.stale_q && u_dut.u_expander.state_q == EXPANDER_LOAD)
    stale_in_load++;
  if (rst_n && !u_dut.u_expander.live && u_dut.u_expander.state_q == EXPANDER_FLUSH)
    stale_in_flush++;
end

// The slot leaves one cycle later on every pass, from before its lookup is taken to after its
// result, so the lookup goes stale in the tag stage and in each state of the expander.
task automatic test_stale_sweep();
  int unsigned keys[$];
  int unsigned sent;
  int unsigned writes;
  for (int index = 0; index < 2; index++) begin
    keys.push_back(key_in_set(index, keys));
    store(keys[index], promoted_entry(keys[index], 40));
  end
  stale_test = 1'b1;
  for (int delay = 0; delay < 240; delay++) begin
    sent = lookups_sent;
    lookup(1, keys[delay%2]);
    while (!(lookups_sent != sent)) @(posedge clk);
    repeat (delay) @(posedge clk);
    // Leave between edges, because a result taken at the same edge was still delivered live.
    @(negedge clk);
    leave_slot(1);
    @(posedge clk);
    writes = plane_writes[1];
    wait_quiet();
    repeat (300) @(posedge clk);
    if (plane_writes[1] != writes)
      fail($sformatf("M plane written after the slot left, %0d cycles after the lookup", delay));
  end

  // Live again
  stale_test = 1'b0;
  lookup(1, keys[0]);
  lookup(1, keys[1]);
  wait_results();
  if (stale_in_stage == 0) fail("no lookup went stale in the tag stage");
  if (stale_in_load == 0) fail("no lookup went stale while its entry loaded");
  if (stale_in_flush == 0) fail("no lookup went stale in the expander's last cycle");
endtask

// TABLE SIZES
task automatic test_sizes();
  for (int size = 0; size <= 22; size++) begin
    int unsigned keys[$];
    logic [39:0] want[$];
    cfg.defect_size_log2 = 5'(size);
    cfg.defect_base = (size % 2) ? 40'hFF_FFFF_0000 : 40'(64'h00_4000_0000 + 512 * size);
    reset_dut();
    clear_counts();
    @(posedge clk);
    for (int index = 0; index < 4; index++) begin
      int unsigned key = $urandom() & 32'h3FFF_FFFF;
      logic [39:0] addr = table_address(cfg.defect_base, cfg.defect_size_log2, key);
      keys.push_back(key);
      if (!(addr inside {want})) want.push_back(addr);
      store(key, promoted_entry(key, index + 1));
    end
    foreach (keys[index]) begin
      lookup(index % NUM_SLOTS, keys[index]);
      wait_results();
    end
    if (u_dram.read_log.size() != want.size()) begin
      fail($sformatf("size %0d: %0d reads, expected %0d", size, u_dram.read_log.size(), want.size()
           ));
    end else begin
      foreach (want[index]) begin
        if (u_dram.read_log[index].addr != want[index]) begin
          fail(
              $sformatf(
              "size %0d: AR address %h, expected %h", size, u_dram.read_log[index].addr, want[index]
              ));
        end
      end
    end
    check_statistics(0, 0);
  end
endtask

// LEARNER
task automatic test_learn();
  int unsigned keys[$];
  entry_outcome_e outcome;
  entry_t beats;
  entry_t old_entry;
  entry_t next;
  bit error;
  int unsigned reads;
  int unsigned learner = 0;
  for (int index = 0; index < 6; index++) keys.push_back(key_in_set(index, keys));
  store(keys[0], promoted_entry(keys[0], 12));
  // Present, commit, then the scheduler hits on the written entry.
  learn_lookup(keys[0], outcome, beats);
  learner++;
  if (outcome != ENTRY_PRESENT) fail("present entry not present to the learner");
  next = promoted_entry(keys[0], 20);
  learn_commit(next, error);
  if (error) fail("commit error on an OKAY response");
  if (table_entry(keys[0]) != next) fail("write-back did not reach DRAM");
  reads = u_dram.read_log.size();
  lookup(0, keys[0]);
  wait_results();
  if (u_dram.read_log.size() != reads) fail("committed line not kept");
  // Absent, abandoned.
  learn_lookup(keys[1], outcome, beats);
  learner++;
  if (outcome != ENTRY_ABSENT) fail("cleared entry not absent");
  learn_abandon();
  lookup(1, keys[1]);
  wait_results();
  // Absent because another key holds the entry, and the commit replaces it.
  store(keys[2], promoted_entry(keys[2] ^ 32'h0010_0000, 5));
  learn_lookup(keys[2], outcome, beats);
  learner++;
  if (outcome != ENTRY_ABSENT) fail("entry of another key not absent");
  next = promoted_entry(keys[2], 3);
  learn_commit(next, error);
  if (error) fail("commit error on an OKAY response");
  lookup(2, keys[2]);
  lookup(0, keys[2] ^ 32'h0010_0000);
  wait_results();
  // A write error invalidates the line, the next lookup reads DRAM again.
  store(keys[3], promoted_entry(keys[3], 9));
  old_entry = table_entry(keys[3]);
  learn_lookup(keys[3], outcome, beats);
  learner++;
  u_dram.write_error_next = 1'b1;
  learn_commit(promoted_entry(keys[3], 30), error);
  if (!error) fail("write error not reported");
  if (table_entry(keys[3]) != old_entry) fail("failed write changed DRAM");
  reads = u_dram.read_log.size();
  lookup(1, keys[3]);
  wait_results();
  if (u_dram.read_log.size() != reads + 1) fail("line kept after a write error");
  // A lookup during the write-back waits and sees the new entry.
  store(keys[4], promoted_entry(keys[4], 9));
  learn_lookup(keys[4], outcome, beats);
  learner++;
  old_entry = table_entry(keys[4]);
  next = promoted_entry(keys[4], 33);
  u_dram.aw_ready_pct = 5;
  fork
    learn_commit(next, error);
    begin
      while (!(learn_if.commit_valid && learn_if.commit_ready)) @(posedge clk);
      @(posedge clk);
      lookup_also(2, keys[4], next);
    end
  join
  wait_results();
  u_dram.aw_ready_pct = 60;
  // The expander holds the line, the commit waits for it.
  store(keys[5], promoted_entry(keys[5], 50));
  learn_lookup(keys[5], outcome, beats);
  learner++;
  next = promoted_entry(keys[5], 2);
  old_entry = table_entry(keys[5]);
  lookup_also(0, keys[5], next);
  learn_commit(next, error);
  wait_results();
  if (table_entry(keys[5]) != next) fail("commit after the expander did not reach DRAM");
  // A fill owner still waiting for the expander holds off the commit of its line.
  keys.push_back(key_in_set(7, keys));
  keys.push_back(key_in_set(8, keys));
  store(keys[6], promoted_entry(keys[6], 64));
  store(keys[7], promoted_entry(keys[7], 20));
  lookup(0, keys[6]);
  wait_results();
  u_dram.latency_min = 2;
  u_dram.latency_max = 4;
  lookup(0, keys[6]);
  lookup(1, keys[7]);
  learn_lookup(keys[7], outcome, beats);
  learner++;
  next = promoted_entry(keys[7], 40);
  learn_commit(next, error);
  wait_results();
  if (error || table_entry(keys[7]) != next) fail("commit behind a fill owner failed");
  // A lookup that joined a failed write-back looks the entry up again in DRAM.
  keys.push_back(key_in_set(9, keys));
  store(keys[8], promoted_entry(keys[8], 12));
  learn_lookup(keys[8], outcome, beats);
  learner++;
  reads = u_dram.read_log.size();
  u_dram.write_error_next = 1'b1;
  u_dram.aw_ready_pct = 5;
  fork
    learn_commit(promoted_entry(keys[8], 50), error);
    begin
      while (!(learn_if.commit_valid && learn_if.commit_ready)) @(posedge clk);
      @(posedge clk);
      lookup(2, keys[8]);
    end
  join
  wait_results();
  u_dram.aw_ready_pct = 60;
  if (!error) fail("write error not reported");
  if (u_dram.read_log.size() != reads + 1)
    fail("the lookup behind a failed write-back read no entry");
  // That lookup counted a hit when it joined and a miss when it read again.
  learner++;
  check_statistics(0, 0, learner);
endtask

// A learner lookup races prefetches into its set, and its line is never replaced.
task automatic test_race();
  int unsigned keys[$];
  entry_outcome_e outcome;
  entry_t beats;
  entry_t next;
  bit error;
  int unsigned reads;
  int unsigned dropped;
  for (int index = 0; index < 10; index++) begin
    keys.push_back(key_in_set(11, keys));
    store(keys[index], promoted_entry(keys[index], index + 1));
  end
  u_dram.latency_min = 30;
  u_dram.latency_max = 50;
  fork
    learn_lookup(keys[0], outcome, beats);
    prefetch(keys[1]);
  join_none
  @(posedge clk);
  for (int index = 2; index < 9; index++) prefetch(keys[index]);
  wait fork;
  wait_quiet();
  // Three ways are left beside the learner's line.
  reads = u_dram.read_log.size();
  if (reads != 4)
    fail($sformatf("%0d reads into a set with the learner's line, expected 4", reads));
  dropped = 8 - (reads - 1);
  for (int index = 1; index < 10; index++) begin
    prefetch(keys[index]);
    wait_quiet();
  end
  next = promoted_entry(keys[0], 25);
  learn_commit(next, error);
  if (error) fail("commit error");
  reads = u_dram.read_log.size();
  lookup(0, keys[0]);
  wait_results();
  if (u_dram.read_log.size() != reads) fail("the learner's line was replaced");
  check_statistics(dropped, 0, 1);
endtask

function automatic int unsigned reads_of(int unsigned key);
  logic [39:0] addr = table_address(cfg.defect_base, cfg.defect_size_log2, key);
  int unsigned count = 0;
  foreach (u_dram.read_log[index]) if (u_dram.read_log[index].addr == addr) count++;
  return count;
endfunction

// Two lookups join a write-back that ends in an error while every register is busy.
task automatic test_wb_error();
  int unsigned keys[$];
  entry_outcome_e outcome;
  entry_t beats;
  entry_t old_entry;
  bit error;
  bit response_held = 1'b0;
  int unsigned writes;
  int unsigned guard;
  int unsigned learner = 0;
  keys.push_back(key_in_set(0));
  for (int set = 1; set <= NUM_MSHRS; set++) keys.push_back(key_in_set(set, keys));
  foreach (keys[index]) store(keys[index], promoted_entry(keys[index], 10 + index));
  old_entry = table_entry(keys[0]);
  learn_lookup(keys[0], outcome, beats);
  learner++;
  if (outcome != ENTRY_PRESENT) fail("present entry not present to the learner");
  writes = u_dram.writes_done;
  u_dram.write_error_next = 1'b1;
  u_dram.hold_writes = 1'b1;
  fork
    learn_commit(promoted_entry(keys[0], 40), error);
    begin
      // Join once the burst is in DRAM, so the table shows what the failed write left.
      while (u_dram.writes_done == writes) @(posedge clk);
      lookup(0, keys[0]);
      lookup(1, keys[0]);
      repeat (8) @(posedge clk);

      // Busy registers
      u_dram.hold_reads = 1'b1;
      for (int index = 1; index <= NUM_MSHRS; index++) prefetch(keys[index]);
      guard = 0;
      while (u_dram.outstanding != NUM_MSHRS && guard < 1000) begin
        @(posedge clk);
        guard++;
      end
      if (u_dram.outstanding != NUM_MSHRS) fail("prefetches did not take every register");

      // The error response waits for a register
      u_dram.hold_writes = 1'b0;
      guard = 0;
      while (!axi_if.bvalid && guard < 1000) begin
        @(posedge clk);
        guard++;
      end
      repeat (40) @(posedge clk);
      response_held = axi_if.bvalid && !axi_if.bready;
      if (!response_held) fail("error response taken with every register busy");
      if (expected.size() != 2) fail("owners of the write-back answered before the read");
      u_dram.hold_reads = 1'b0;
    end
  join
  wait_results();
  wait_quiet();
  if (!error) fail("write error not reported");
  if (table_entry(keys[0]) != old_entry) fail("failed write changed DRAM");
  if (reads_of(keys[0]) != 2)
    fail($sformatf("entry read %0d times, expected 2", reads_of(keys[0])));
  // The re-read counts as a miss on top of the two hits of the joined lookups.
  check_statistics(0, 0, learner + 1);
endtask

// A lookup joins an OKAY write-back, and a miss into the same set wants its line before the
// expander has served it.
task automatic test_wb_pinned();
  int unsigned keys[$];
  entry_outcome_e outcome;
  entry_t beats;
  entry_t next;
  bit error;
  int unsigned writes;
  int unsigned learner = 0;
  for (int index = 0; index < 5; index++) keys.push_back(key_in_set(0, keys));
  keys.push_back(key_in_set(5, keys));
  foreach (keys[index]) store(keys[index], promoted_entry(keys[index], 8 + 3 * index));
  // keys[0] is the learner's, keys[1] to keys[3] fill the set, keys[4] is the miss, keys[5] the
  // hit that keeps the expander busy.
  lookup(1, keys[5]);
  for (int index = 1; index <= 3; index++) prefetch(keys[index]);
  wait_results();
  wait_quiet();
  learn_lookup(keys[0], outcome, beats);
  learner++;
  if (outcome != ENTRY_PRESENT) fail("present entry not present to the learner");
  next = promoted_entry(keys[0], 30);
  writes = u_dram.writes_done;
  u_dram.hold_writes = 1'b1;
  u_dram.latency_max = 4;
  fork
    learn_commit(next, error);
    begin
      while (u_dram.writes_done == writes) @(posedge clk);
      lookup(0, keys[0]);
      repeat (4) @(posedge clk);
      lookup(1, keys[5]);
      repeat (4) @(posedge clk);

      // Make the learner's line the oldest of its set
      for (int index = 1; index <= 3; index++) prefetch(keys[index]);
      repeat (4) @(posedge clk);
      u_dram.hold_writes = 1'b0;
    end
  join
  lookup(2, keys[4]);
  if (expected.size() != 3) fail("the joined lookup was answered before the expander was free");
  wait_results();
  wait_quiet();
  u_dram.latency_max = 30;
  if (error) fail("commit error on an OKAY response");
  if (table_entry(keys[0]) != next) fail("write-back did not reach DRAM");
  if (reads_of(keys[0]) != 1) fail("the written-back line was read again");
  if (reads_of(keys[4]) != 1) fail("the miss did not read its entry once");
  check_statistics(0, 0, learner);
endtask

// A lookup joins a write-back answered OKAY and waits behind a hit in the expander. The learner
// then looks the line up again and offers a second commit, which must wait until the joined lookup
// has read the entry its write-back wrote.
task automatic test_wb_owner_commit();
  int unsigned keys[$];
  entry_outcome_e outcome;
  entry_t beats;
  entry_t written;
  entry_t next;
  bit error;
  bit owner_waiting;
  int unsigned writes;
  int unsigned learner = 0;
  keys.push_back(key_in_set(0));
  keys.push_back(key_in_set(5, keys));
  store(keys[0], promoted_entry(keys[0], 8));
  store(keys[1], promoted_entry(keys[1], 64));
  // keys[0] is the learner's, keys[1] the hit that keeps the expander busy.
  lookup(1, keys[1]);
  wait_results();
  wait_quiet();

  // First commit, joined by slot 2
  learn_lookup(keys[0], outcome, beats);
  learner++;
  if (outcome != ENTRY_PRESENT) fail("present entry not present to the learner");
  written = promoted_entry(keys[0], 30);
  writes = u_dram.writes_done;
  u_dram.hold_writes = 1'b1;
  fork
    learn_commit(written, error);
    begin
      while (u_dram.writes_done == writes) @(posedge clk);
      lookup_of(2, keys[0], written);
      repeat (4) @(posedge clk);
      lookup(1, keys[1]);
      repeat (4) @(posedge clk);
      u_dram.hold_writes = 1'b0;
    end
  join
  if (error) fail("commit error on an OKAY response");
  if (table_entry(keys[0]) != written) fail("write-back did not reach DRAM");

  // Second commit while slot 2 still waits
  learn_lookup(keys[0], outcome, beats);
  learner++;
  if (outcome != ENTRY_PRESENT) fail("written entry not present to the learner");
  next = promoted_entry(keys[0], 2);
  fork
    learn_commit(next, error);
    begin
      while (!learn_if.commit_valid) @(posedge clk);
      owner_waiting = 1'b0;
      foreach (expected[index]) if (expected[index].tid.slot == 2) owner_waiting = 1'b1;
      if (!owner_waiting || plane_writes[2] != 0)
        fail("the joined lookup was served before the second commit was offered");
    end
  join
  wait_results();
  wait_quiet();
  if (error) fail("second commit error on an OKAY response");
  if (table_entry(keys[0]) != next) fail("second write-back did not reach DRAM");
  if (reads_of(keys[0]) != 1) fail("the written-back line was read again");
  check_statistics(0, 0, learner);
endtask

// A lookup joins a write-back that ends in an error, and a lookup of another slot joins a fill
// that ends after the error response and before the re-read. Both wait behind a hit in the
// expander. The second slot must go first, because the re-read's end places the first.
task automatic test_wb_reread_order();
  int unsigned keys[$];
  entry_outcome_e outcome;
  entry_t beats;
  entry_t old_entry;
  bit error;
  int unsigned writes;
  int unsigned guard;
  int unsigned first_result;
  int unsigned learner = 0;
  keys.push_back(key_in_set(0));
  keys.push_back(key_in_set(3, keys));
  keys.push_back(key_in_set(5, keys));
  store(keys[0], promoted_entry(keys[0], 8));
  store(keys[1], promoted_entry(keys[1], 12));
  store(keys[2], promoted_entry(keys[2], 64));
  // keys[0] is the learner's, keys[1] slot 2's miss, keys[2] the hit that keeps the expander busy.
  lookup(0, keys[2]);
  wait_results();
  wait_quiet();
  learn_lookup(keys[0], outcome, beats);
  learner++;
  if (outcome != ENTRY_PRESENT) fail("present entry not present to the learner");
  old_entry = table_entry(keys[0]);
  writes = u_dram.writes_done;
  u_dram.write_error_next = 1'b1;
  u_dram.hold_writes = 1'b1;
  fork
    learn_commit(promoted_entry(keys[0], 30), error);
    begin
      while (u_dram.writes_done == writes) @(posedge clk);
      lookup(1, keys[0]);
      repeat (4) @(posedge clk);
      lookup(0, keys[2]);
      repeat (4) @(posedge clk);

      // Slow re-read, then a quick fill for slot 2
      first_result = result_order.size();
      u_dram.latency_min = 90;
      u_dram.latency_max = 90;
      u_dram.hold_writes = 1'b0;
      for (guard = 0; guard < 1000 && reads_of(keys[0]) < 2; guard++) @(posedge clk);
      if (reads_of(keys[0]) != 2) fail("no re-read after the error response");
      u_dram.latency_min = 2;
      u_dram.latency_max = 6;
      lookup(2, keys[1]);
    end
  join
  if (!error) fail("write error not reported");

  // Both records ready when the first is chosen
  guard = 0;
  do begin
    @(negedge clk);
    guard++;
  end while (!u_dut.u_tags.join_to_expander && guard < 2000);
  if (!u_dut.u_tags.join_to_expander) fail("no waiting lookup was served");
  else if (!(u_dut.u_tags.slot_ready[1] && u_dut.u_tags.slot_ready[2]))
    fail(
        "slots 1 and 2 were not both ready when the first was served, so the order was not tested");
  wait_results();
  wait_quiet();
  u_dram.latency_max = 30;

  // Order: the hit, slot 2, then slot 1
  if (result_order.size() != first_result + 3) fail("results missing");
  else if (result_order[first_result].slot != 0 || result_order[first_result+1].slot != 2 ||
           result_order[first_result+2].slot != 1)
    fail($sformatf(
         "results in slot order %0d %0d %0d, expected 0 2 1",
         result_order[first_result].slot,
         result_order[first_result+1].slot,
         result_order[first_result+2].slot
         ));
  if (table_entry(keys[0]) != old_entry) fail("failed write changed DRAM");
  check_statistics(0, 0, learner + 1);
endtask

// RESET
task automatic test_reset();
  int unsigned keys[$];
  entry_outcome_e outcome;
  entry_t beats;
  bit error;
  for (int index = 0; index < 8; index++) begin
    keys.push_back(key_in_set(index, keys));
    store(keys[index], promoted_entry(keys[index], 6));
  end
  learn_lookup(keys[7], outcome, beats);
  u_dram.hold_reads = 1'b1;
  u_dram.aw_ready_pct = 0;
  fork
    learn_commit(promoted_entry(keys[7], 8), error);
  join_none
  repeat (2) @(posedge clk);
  for (int index = 0; index < 5; index++) prefetch(keys[index]);
  lookup(0, keys[5]);
  repeat (40) @(posedge clk);
  // Reset with five reads and a write in flight, then stray responses and a lookup at once.
  reset_dut(3);
  clear_counts();
  u_dram.hold_reads = 1'b0;
  u_dram.aw_ready_pct = 60;
  u_dram.inject_stray_read(3'd6);
  u_dram.inject_stray_response();
  lookup(1, keys[6]);
  wait_results();
  foreach (keys[index]) lookup(index % NUM_SLOTS, keys[index]);
  wait_results();
  check_statistics(0, 0);
endtask

// RANDOM MIX
task automatic test_random();
  int unsigned keys[$];
  int unsigned bad_entries[$];
  int unsigned learner = 0;
  cfg.defect_size_log2 = 5'd8;
  u_dram.read_error_pct = 5;
  accept_current = 1'b1;
  for (int index = 0; index < 160; index++) begin
    int unsigned key = $urandom() & 32'h3FFF_FFFF;
    keys.push_back(key);
    case ($urandom_range(
        0, 9
    ))
      0: ;  // left as it is
      1: begin
        entry_t entry = promoted_entry(key, $urandom_range(1, 64));
        int unsigned beat = $urandom_range(1, 16);
        int unsigned bit_index = $urandom_range(0, 127);
        entry[beat][bit_index] = ~entry[beat][bit_index];
        store(key, entry);
      end
      default: store(key, present_entry(key, $urandom_range(0, 64)));
    endcase
  end
  fork
    begin
      for (int index = 0; index < 300; index++) begin
        int unsigned key = keys[$urandom_range(0, keys.size()-1)];
        if ($urandom_range(0, 3) == 0) prefetch(key);
        else lookup($urandom_range(0, NUM_SLOTS - 1), key, 1'b1);
        repeat ($urandom_range(0, 6)) @(posedge clk);
      end
    end
    begin
      for (int index = 0; index < 25; index++) begin
        int unsigned key = keys[$urandom_range(0, keys.size() - 1)];
        entry_outcome_e outcome;
        entry_t beats;
        bit error;
        learn_lookup(key, outcome, beats);
        learner++;
        if (outcome inside {ENTRY_BAD, ENTRY_CORRUPT} || $urandom_range(0, 3) == 0) begin
          learn_abandon();
        end else begin
          entry_t next = present_entry(key, $urandom_range(1, 64));
          learn_commit(next, error);
          if (error) fail("commit error");
        end
        repeat ($urandom_range(0, 60)) @(posedge clk);
      end
    end
  join
  wait_results();
  wait_quiet();
  // Every miss issued a read, and every read that failed counted once.
  if (stat_misses != u_dram.read_log.size()) fail("misses differ from DRAM reads");
  if (stat_hits + stat_misses > lookups_sent + prefetches_sent + learner) fail("too many counts");
  if (stat_hits + stat_misses < lookups_sent + learner) fail("a lookup was not counted");
  if (stat_bad < u_dram.read_errors) fail("an error response was not counted");
endtask
