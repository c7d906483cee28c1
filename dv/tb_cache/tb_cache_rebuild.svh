// REBUILD OF A CORRUPT ENTRY
// The learner reads a corrupt entry twice. Only a second corrupt read on OKAY beats leaves a
// rebuild line, which lookups and prefetches of the address join until the write response.
localparam logic [1:0] LINE_STATE_REBUILD = 2'd3;

function automatic entry_t corrupted(entry_t entry);
  int unsigned beat = $urandom_range(1, ENTRY_BEATS - 1);
  int unsigned bit_index = $urandom_range(0, AXI_DATA_W - 1);
  entry[beat][bit_index] = ~entry[beat][bit_index];
  return entry;
endfunction

function automatic int rebuild_line_of(int unsigned key);
  for (int line = 0; line < CACHE_WAYS * CACHE_SETS; line++) begin
    if (2'(u_dut.u_tags.line_state_q[line]) == LINE_STATE_REBUILD &&
        {u_dut.u_tags.line_tag_q[line], line[LINE_W-1:WAY_W]} == addr_of(
            key
        )) begin
      return line;
    end
  end
  return -1;
endfunction

task automatic test_rebuild();
  int unsigned    keys[$];
  entry_outcome_e outcome;
  entry_t         beats;
  entry_t         corrupt;
  entry_t         good;
  entry_t         next;
  bit             error;
  int unsigned    learner = 0;
  int unsigned    bad = 0;
  for (int index = 0; index < 7; index++) keys.push_back(key_in_set(index, keys));

  // Corrupt in DRAM: read twice, rebuilt, and a lookup and a prefetch wait on the write.
  corrupt = corrupted(promoted_entry(keys[0], 20));
  store(keys[0], corrupt);
  learn_lookup(keys[0], outcome, beats);
  learner++;
  bad++;
  if (outcome != ENTRY_CORRUPT) fail($sformatf("first read of a corrupt entry %s", outcome.name()));
  if (rebuild_line_of(keys[0]) >= 0) fail("rebuild line after the first corrupt read");
  learn_lookup(keys[0], outcome, beats, 1'b1);
  learner++;
  bad++;
  if (outcome != ENTRY_CORRUPT)
    fail($sformatf("second read of a corrupt entry %s", outcome.name()));
  // The learner counts the rebuild in the cycle after this answer, seven after the last beat.
  if (answer_cycle - rlast_cycle != 6)
    fail($sformatf(
         "corrupt answer %0d cycles after the last beat, expected 6", answer_cycle - rlast_cycle));
  if (rebuild_line_of(keys[0]) < 0) fail("no rebuild line after the second corrupt read");
  if (reads_of(keys[0]) != 2) fail($sformatf("corrupt entry read %0d times", reads_of(keys[0])));
  next = promoted_entry(keys[0], 5);
  lookup_of(1, keys[0], next);
  prefetch(keys[0]);
  repeat (60) @(posedge clk);
  if (reads_of(keys[0]) != 2) fail("a lookup or prefetch of the rebuild line read DRAM");
  if (expected.size() != 1) fail("the lookup of the rebuild line did not wait");
  learn_commit(next, error);
  if (error) fail("rebuild commit error on an OKAY response");
  wait_results();
  if (table_entry(keys[0]) != next) fail("rebuilt entry not written to DRAM");
  lookup(2, keys[0]);
  wait_results();
  if (reads_of(keys[0]) != 2) fail("rebuilt line not kept");

  // A bit flipped on the bus in the first read of a good entry: the second read passes.
  good = promoted_entry(keys[1], 30);
  store(keys[1], good);
  u_dram.flip_beat_of[table_address(cfg.defect_base, cfg.defect_size_log2, keys[1])] =
      $urandom_range(1, ENTRY_BEATS - 1);
  learn_lookup(keys[1], outcome, beats);
  learner++;
  bad++;
  if (outcome != ENTRY_CORRUPT) fail($sformatf("read with a flipped bit %s", outcome.name()));
  learn_lookup(keys[1], outcome, beats, 1'b1);
  learner++;
  if (outcome != ENTRY_PRESENT || beats != good) fail("good entry not present on its second read");
  if (rebuild_line_of(keys[1]) >= 0) fail("rebuild line for a good entry");
  learn_abandon();
  if (table_entry(keys[1]) != good) fail("good entry changed");

  // An error response on the second read abandons, and the line is not kept.
  corrupt = corrupted(promoted_entry(keys[2], 8));
  store(keys[2], corrupt);
  learn_lookup(keys[2], outcome, beats);
  learner++;
  bad++;
  u_dram.error_beat_of[table_address(cfg.defect_base, cfg.defect_size_log2, keys[2])] =
      $urandom_range(0, ENTRY_BEATS - 1);
  learn_lookup(keys[2], outcome, beats, 1'b1);
  learner++;
  bad++;
  if (outcome != ENTRY_BAD) fail($sformatf("second read with an error beat %s", outcome.name()));
  if (rebuild_line_of(keys[2]) >= 0) fail("rebuild line after an error response");
  learn_abandon();
  lookup_expect(0, keys[2], MASK_BAD);
  wait_results();
  bad++;
  if (reads_of(keys[2]) != 3) fail("entry with an error response kept in the cache");

  // A corrupt entry whose key field names another key is rebuilt with no slot.
  corrupt = corrupted(promoted_entry(keys[3] ^ 32'h0010_0000, 6));
  store(keys[3], corrupt);
  learn_lookup(keys[3], outcome, beats);
  learner++;
  bad++;
  learn_lookup(keys[3], outcome, beats, 1'b1);
  learner++;
  bad++;
  if (outcome != ENTRY_CORRUPT) fail("corrupt entry of another key not corrupt");
  next = present_entry(keys[3], 0);
  learn_commit(next, error);
  if (error) fail("rebuild commit error on an OKAY response");
  lookup_expect(1, keys[3], MASK_NONE);
  lookup_expect(2, keys[3] ^ 32'h0010_0000, MASK_NONE);
  wait_results();

  // The second read is a fill that a slot opened, and the rebuild's write fails: the slot that
  // joined the fill gets MASK_BAD, and the lookup on the rebuild line reads the entry again.
  corrupt = corrupted(promoted_entry(keys[4], 40));
  store(keys[4], corrupt);
  learn_lookup(keys[4], outcome, beats);
  learner++;
  bad++;
  u_dram.hold_reads = 1'b1;
  lookup_expect(0, keys[4], MASK_BAD);
  fork
    begin
      entry_outcome_e second;
      entry_t second_beats;
      learn_lookup(keys[4], second, second_beats, 1'b1);
      if (second != ENTRY_CORRUPT) fail("second read through a slot's fill not corrupt");
    end
    begin
      repeat (30) @(posedge clk);
      if (reads_of(keys[4]) != 2) fail("the learner's second fetch did not join the slot's fill");
      u_dram.hold_reads = 1'b0;
    end
  join
  learner++;
  bad++;
  wait_results();
  lookup_expect(1, keys[4], MASK_BAD);
  prefetch(keys[4]);
  repeat (20) @(posedge clk);
  if (reads_of(keys[4]) != 2) fail("a lookup of the rebuild line read DRAM before the write");
  u_dram.write_error_next = 1'b1;
  learn_commit(promoted_entry(keys[4], 3), error);
  if (!error) fail("write error of the rebuild not reported");
  wait_results();
  bad++;
  if (reads_of(keys[4]) != 3) fail("the waiting lookup did not read the entry again");
  if (table_entry(keys[4]) != corrupt) fail("failed rebuild changed DRAM");

  // A read error is judged ahead of the valid bit: an error beat on a cleared entry is bad, not
  // absent, for the learner and for a slot.
  u_dram.error_beat_of[table_address(cfg.defect_base, cfg.defect_size_log2, keys[5])] =
      $urandom_range(1, ENTRY_BEATS - 1);
  learn_lookup(keys[5], outcome, beats);
  learner++;
  bad++;
  if (outcome != ENTRY_BAD) fail($sformatf("error beat on a cleared entry %s", outcome.name()));
  learn_abandon();
  u_dram.error_beat_of[table_address(cfg.defect_base, cfg.defect_size_log2, keys[5])] = 0;
  lookup_expect(0, keys[5], MASK_BAD);
  wait_results();
  bad++;

  // RLAST on another beat than the 17th is a read error, so the second read abandons.
  corrupt = corrupted(promoted_entry(keys[6], 12));
  store(keys[6], corrupt);
  learn_lookup(keys[6], outcome, beats);
  learner++;
  bad++;
  u_dram.rlast_beat_of[table_address(cfg.defect_base, cfg.defect_size_log2, keys[6])] =
      $urandom_range(0, ENTRY_BEATS - 2);
  learn_lookup(keys[6], outcome, beats, 1'b1);
  learner++;
  bad++;
  if (outcome != ENTRY_BAD) fail($sformatf("second read with RLAST misplaced %s", outcome.name()));
  if (rebuild_line_of(keys[6]) >= 0) fail("rebuild line after a misplaced RLAST");
  learn_abandon();
  if (table_entry(keys[6]) != corrupt) fail("entry written after a misplaced RLAST");

  wait_quiet();
  // The read after the failed write counts as a miss of its own.
  check_statistics(0, bad, learner + 1);
endtask

// A lookup decided one cycle before, in, and one cycle after the cycle in which the learner's
// corrupt second read ends: it joins the fill and gets MASK_BAD, or waits on the rebuild line and
// gets the rebuilt entry, and never reads DRAM.
task automatic test_rebuild_meet();
  int unsigned    keys[$];
  entry_outcome_e outcome;
  entry_t         beats;
  entry_t         next;
  decision_t      fill;
  decision_t      meet;
  bit             error;
  longint         start;
  int unsigned    learner = 0;
  int unsigned    bad = 0;
  for (int shift = -1; shift <= 1; shift++) begin
    int unsigned key = key_in_set(7 + shift, keys);
    keys.push_back(key);
    store(key, corrupted(promoted_entry(key, 17)));
    learn_lookup(key, outcome, beats);
    learner++;
    bad++;
    next = promoted_entry(key, 9);
    start = probe_cycle;
    fork
      learn_lookup(key, outcome, beats, 1'b1);
    join_none
    hold_last_beat(key);
    find_decision(key, start, fill);
    @(negedge clk);
    release_last_beat();
    repeat (int'(LAST_BEAT_TO_END) - 2 + shift) @(negedge clk);
    if (shift < 0) post_lookup_expect(0, key, MASK_BAD);
    else post_lookup_of(0, key, next);
    wait (learn_done == learn_taken);
    learner++;
    bad++;
    if (outcome != ENTRY_CORRUPT) fail("second read of a corrupt entry not corrupt");
    learn_commit(next, error);
    if (error) fail("rebuild commit error on an OKAY response");
    wait_results();
    wait_quiet();
    find_decision(key, fill.cycle + 1, meet);
    if (meet.cycle - fill.cycle < 2) fail("the lookup was decided too early to meet the fill end");
    if ((shift == 0) != (meet.fill_end && meet.fill_end_line == fill.alloc_line))
      fail($sformatf(
           "shift %0d: the lookup at %0d met the fill end %b", shift, meet.cycle, meet.fill_end));
    if (!meet.hit || meet.allocated || !meet.left)
      fail($sformatf("shift %0d: the lookup did not join the fill or the rebuild line", shift));
    if (reads_of(key) != 2) fail($sformatf("entry read %0d times, expected twice", reads_of(key)));
    if (table_entry(key) != next) fail("rebuilt entry not written");
  end
  check_statistics(0, bad, learner);
endtask

// A lookup of the rebuild line decided in the cycle the OKAY response of its write-back reaches
// the tag stage. It hits the rebuilt line and gets the new entry without a DRAM read.
task automatic test_meet_rebuild_okay();
  int unsigned    key;
  int unsigned    writes;
  entry_outcome_e outcome;
  entry_t         beats;
  entry_t         next;
  bit             error;
  decision_t      taken;
  longint         start;
  key = key_in_set(5);
  store(key, corrupted(promoted_entry(key, 14)));
  learn_lookup(key, outcome, beats);
  if (outcome != ENTRY_CORRUPT) fail($sformatf("first read of a corrupt entry %s", outcome.name()));
  learn_lookup(key, outcome, beats, 1'b1);
  if (outcome != ENTRY_CORRUPT)
    fail($sformatf("second read of a corrupt entry %s", outcome.name()));
  if (rebuild_line_of(key) < 0) fail("no rebuild line after the second corrupt read");
  next = promoted_entry(key, 6);
  writes = u_dram.writes_done;
  u_dram.hold_writes = 1'b1;
  fork
    learn_commit(next, error);
  join_none
  while (u_dram.writes_done == writes) @(posedge clk);
  repeat (20) @(posedge clk);

  // The response goes out at the next rising edge, and reaches the tag stage a cycle later.
  @(negedge clk);
  start = probe_cycle;
  post_lookup_of(0, key, next);
  @(negedge clk);
  u_dram.hold_writes = 1'b0;
  wait fork;
  wait_results();
  wait_quiet();
  if (error) fail("rebuild commit error on an OKAY response");
  if (table_entry(key) != next) fail("rebuilt entry not written");
  find_decision(key, start, taken);
  if (!(taken.commit_end && !taken.commit_error))
    fail($sformatf("the lookup at %0d missed the write response's cycle", taken.cycle));
  if (!taken.left || taken.allocated || !taken.hit) fail("the lookup did not hit the rebuilt line");
  if (reads_of(key) != 2) fail($sformatf("entry read %0d times, expected twice", reads_of(key)));
  check_statistics(0, 2, 2);
endtask
