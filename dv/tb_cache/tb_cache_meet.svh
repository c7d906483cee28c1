// MEETINGS AT THE CYCLE
// Each test places a lookup at an exact cycle against an event of the DRAM port or the learner.
// Requests and releases are made at the falling edge, so both simulators see them in the same
// cycle. A request posted at a falling edge has its first tag-stage cycle three rising edges later
// when the pipeline is empty, and a DRAM release at a falling edge takes effect at the next rising
// edge.
localparam int unsigned PIN_LATENCY = 3000;  // far beyond every fill that a meeting waits for
localparam int unsigned LAST_BEAT_TO_END = 4;  // the last R beat to the end of its fill
localparam logic [2:0] EXPANDER_REPORT = 3'd4;  // the expander's report state

typedef enum {
  WRITE_ERROR_JOIN,
  WRITE_ERROR_PREFETCH,
  WRITE_ERROR_LOOKUP
} write_error_case_e;

function automatic entry_addr_t addr_of(int unsigned key);
  return
      entry_addr_t'(table_address(cfg.defect_base, cfg.defect_size_log2, key) >> ENTRY_STRIDE_LOG2);
endfunction

// The first decision on the key's address at or after a probe cycle.
task automatic find_decision(int unsigned key, longint after, output decision_t found);
  foreach (decisions[index]) begin
    if (decisions[index].cycle >= after && decisions[index].addr == addr_of(key)) begin
      found = decisions[index];
      return;
    end
  end
  fail($sformatf("no decision on key %h after probe cycle %0d", key, after));
  found = '{default: '0};
endtask

// Keys of one set whose addresses differ from each other and from those given.
function automatic void keys_in_set(int unsigned set, int unsigned count, ref int unsigned keys[$]);
  repeat (count) keys.push_back(key_in_set(set, keys));
endfunction

// Waits until no fill, lookup or reader is left in the cache. A prefetch's read starts a few
// cycles after the port takes it, which the DRAM side alone would not see.
task automatic settle();
  int unsigned guard = 0;
  repeat (4) @(posedge clk);
  while ((u_dut.u_tags.mshr_valid_q != '0 || !u_dut.u_tags.in_empty || u_dut.address_valid_q ||
          !u_dut.expander_idle || !u_dut.answer_idle || lookup_if.lookup_valid) && guard < 100000) begin
    @(posedge clk);
    guard++;
  end
  if (guard == 100000) fail("the cache never settled");
  repeat (4) @(posedge clk);
endtask

// Prefetches the keys one by one, each to a valid line.
task automatic fill_valid(int unsigned keys[$]);
  foreach (keys[index]) begin
    prefetch(keys[index]);
    settle();
  end
endtask

// Pins ways by fills that last far beyond the test.
task automatic pin_ways(int unsigned keys[$]);
  int unsigned reads = u_dram.read_log.size();
  u_dram.latency_min = PIN_LATENCY;
  u_dram.latency_max = PIN_LATENCY;
  foreach (keys[index]) prefetch(keys[index]);
  while (u_dram.read_log.size() < reads + keys.size()) @(posedge clk);
  u_dram.latency_min = 2;
  u_dram.latency_max = 4;
endtask

// Holds the last beat of the key's fill, and returns once its other sixteen beats are in.
task automatic hold_last_beat(int unsigned key);
  logic [AXI_ADDR_W-1:0] addr = table_address(cfg.defect_base, cfg.defect_size_log2, key);
  bit ready = 1'b0;
  int unsigned guard = 0;
  u_dram.hold_last_beat = 1'b1;
  u_dram.r_gap_pct = 0;
  while (!ready && guard < 2000) begin
    @(posedge clk);
    guard++;
    foreach (u_dram.reads[index]) begin
      if (u_dram.reads[index].addr == addr && u_dram.reads[index].sent == ENTRY_BEATS - 1) begin
        ready = 1'b1;
      end
    end
  end
  if (!ready) fail("the fill never reached its last beat");
endtask

// Lets the last beat go at the next rising edge. Called at a falling edge.
function automatic void release_last_beat();
  u_dram.hold_last_beat = 1'b0;
endfunction

// ALLOCATION
// A lookup of the address that the lookup ahead allocated, in the next cycle (the tag stage's
// patch) or one cycle later behind a bubble (the address stage's view). It joins the fill.
task automatic test_meet_alloc_join(bit behind_bubble);
  int unsigned keys[$];
  decision_t lead;
  decision_t first;
  decision_t second;
  longint start;
  keys.push_back(key_in_set(2));
  keys.push_back(key_in_set(4, keys));
  foreach (keys[index]) store(keys[index], promoted_entry(keys[index], 12 + index));
  if (behind_bubble) begin
    prefetch(keys[1]);
    settle();
  end
  u_dram.latency_min = 20;
  u_dram.latency_max = 30;
  @(negedge clk);
  start = probe_cycle;
  if (behind_bubble) post_prefetch(keys[1]);
  post_lookup(0, keys[0]);
  post_lookup(1, keys[0]);
  wait_results();
  wait_quiet();
  find_decision(keys[0], start, first);
  find_decision(keys[0], first.cycle + 1, second);
  if (behind_bubble) begin
    find_decision(keys[1], start, lead);
    if (!(lead.hit && lead.left && first.cycle == lead.cycle + 1))
      fail("the leading prefetch did not hit just ahead of the miss");
  end
  if (!(first.allocated && second.cycle == first.cycle + (behind_bubble ? 2 : 1)))
    fail($sformatf("decisions at %0d and %0d, the meeting was missed", first.cycle, second.cycle));
  if (!behind_bubble && !(second.alloc_before && second.alloc_addr_before == addr_of(keys[0])))
    fail("the second lookup did not follow the allocation of its address");
  if (!second.left || second.allocated || !second.hit)
    fail("the second lookup did not join the fill");
  if (reads_of(keys[0]) != 1)
    fail($sformatf("entry read %0d times, expected once", reads_of(keys[0])));
  check_statistics(0, 0);
endtask

// A lookup of the address that the lookup ahead just evicted, while every other way of the set is
// pinned. It must wait and miss, never hit the new line. The evicting fill ends first.
task automatic test_meet_stale_tag(bit behind_bubble);
  int unsigned keys[$];
  int unsigned evicted;
  int unsigned fresh;
  int unsigned other;
  decision_t lead;
  decision_t evict;
  decision_t late;
  longint start;
  keys_in_set(3, 5, keys);
  other = key_in_set(4, keys);
  evicted = keys[0];
  fresh = keys[1];
  foreach (keys[index]) store(keys[index], promoted_entry(keys[index], 6 + 5 * index));
  store(other, promoted_entry(other, 9));
  if (behind_bubble) begin
    prefetch(other);
    settle();
  end
  fill_valid({evicted});
  pin_ways(keys[2:4]);
  @(negedge clk);
  start = probe_cycle;
  if (behind_bubble) post_prefetch(other);
  post_lookup(0, fresh);
  post_lookup(1, evicted);
  wait_results();
  wait_quiet();
  find_decision(fresh, start, evict);
  find_decision(evicted, start, late);
  if (behind_bubble) begin
    find_decision(other, start, lead);
    if (!(lead.hit && lead.left && evict.cycle == lead.cycle + 1))
      fail("the leading prefetch did not hit just ahead of the miss");
  end
  if (!(evict.allocated && late.cycle == evict.cycle + (behind_bubble ? 2 : 1)))
    fail($sformatf("decisions at %0d and %0d, the meeting was missed", evict.cycle, late.cycle));
  if (late.left) fail("the lookup of the evicted entry did not wait for a way");
  if (reads_of(evicted) != 2)
    fail($sformatf("evicted entry read %0d times, expected twice", reads_of(evicted)));
  if (reads_of(fresh) != 1) fail("the new entry was not read once");
  check_statistics(0, 0);
endtask

// A prefetch into the set in the cycle after a miss took its last unpinned way. It is dropped.
task automatic test_meet_alloc_pin();
  int unsigned keys[$];
  decision_t miss;
  decision_t drop;
  longint start;
  keys_in_set(5, 6, keys);
  foreach (keys[index]) store(keys[index], promoted_entry(keys[index], 4 + index));
  fill_valid({keys[0]});
  pin_ways(keys[1:3]);
  @(negedge clk);
  start = probe_cycle;
  post_lookup(0, keys[4]);
  post_prefetch(keys[5]);
  wait_results();
  wait_quiet();
  find_decision(keys[4], start, miss);
  find_decision(keys[5], start, drop);
  if (!(miss.allocated && drop.cycle == miss.cycle + 1 && drop.alloc_before &&
        drop.alloc_addr_before == addr_of(
          keys[4]
      )))
    fail("the prefetch did not meet the allocation at the next cycle");
  if (!drop.left || drop.allocated || drop.hit)
    fail("the prefetch into a pinned set was not dropped");
  if (reads_of(keys[5]) != 0) fail("the dropped prefetch read its entry");
  if (reads_of(keys[0]) != 1) fail("the evicted line was read again");
  check_statistics(1, 0);
endtask

// LRU ORDER
// A prefetch hits the oldest way and a miss into the set follows in the next cycle. The miss must
// take the next oldest way, so the prefetched entry stays cached.
task automatic test_meet_touch();
  int unsigned keys[$];
  int unsigned reads;
  decision_t touch;
  decision_t miss;
  longint start;
  keys_in_set(6, 5, keys);
  foreach (keys[index]) store(keys[index], promoted_entry(keys[index], 3 + index));
  fill_valid(keys[0:3]);
  @(negedge clk);
  start = probe_cycle;
  post_prefetch(keys[0]);
  post_lookup(0, keys[4]);
  wait_results();
  wait_quiet();
  find_decision(keys[0], start, touch);
  find_decision(keys[4], start, miss);
  if (!(touch.hit && touch.left && !touch.allocated && miss.allocated &&
        miss.cycle == touch.cycle + 1))
    fail("the miss did not follow the hit on the oldest way at the next cycle");
  reads = u_dram.read_log.size();
  lookup(1, keys[0]);
  wait_results();
  if (u_dram.read_log.size() != reads) fail("the way used in the cycle before was replaced");
  lookup(2, keys[1]);
  wait_results();
  if (u_dram.read_log.size() != reads + 1) fail("the next oldest way was not replaced");
  check_statistics(0, 0);
endtask

// FILL END
// A lookup of the entry decided in the cycle its fill ends. It hits the new line.
task automatic test_meet_fill_end();
  int unsigned key;
  decision_t fill;
  decision_t hit;
  longint start;
  key = key_in_set(7);
  store(key, promoted_entry(key, 21));
  start = probe_cycle;
  fork
    prefetch(key);
  join_none
  hold_last_beat(key);
  find_decision(key, start, fill);
  @(negedge clk);
  release_last_beat();
  repeat (LAST_BEAT_TO_END - 2) @(negedge clk);
  post_lookup(0, key);
  wait_results();
  wait_quiet();
  find_decision(key, fill.cycle + 1, hit);
  if (!(hit.fill_end && hit.fill_end_line == fill.alloc_line))
    fail($sformatf("the lookup at %0d did not meet the end of its fill", hit.cycle));
  if (!hit.hit || hit.allocated) fail("the lookup did not hit the line its fill just ended");
  if (reads_of(key) != 1) fail($sformatf("entry read %0d times, expected once", reads_of(key)));
  check_statistics(0, 0);
endtask

// A prefetch into the set in the cycle a fill ends with an owner waiting, every other way pinned.
// The owner pins the line, so the prefetch is dropped.
task automatic test_meet_fill_pin();
  int unsigned keys[$];
  decision_t miss;
  decision_t drop;
  longint start;
  keys_in_set(8, 5, keys);
  foreach (keys[index]) store(keys[index], promoted_entry(keys[index], 10 + index));
  pin_ways(keys[0:2]);
  start = probe_cycle;
  lookup(0, keys[3]);
  hold_last_beat(keys[3]);
  find_decision(keys[3], start, miss);
  @(negedge clk);
  release_last_beat();
  repeat (LAST_BEAT_TO_END - 2) @(negedge clk);
  post_prefetch(keys[4]);
  wait_results();
  wait_quiet();
  find_decision(keys[4], start, drop);
  if (!(miss.allocated && drop.fill_end && drop.fill_end_line == miss.alloc_line))
    fail($sformatf("the prefetch at %0d did not meet the end of the owner's fill", drop.cycle));
  if (!drop.left || drop.allocated || drop.hit)
    fail("a prefetch replaced the line of a waiting owner");
  if (reads_of(keys[4]) != 0) fail("the dropped prefetch read its entry");
  check_statistics(1, 0);
endtask

// WRITE-BACK
// The learner's write-back ends in an error. A lookup that joined it is moved to a re-read, and a
// lookup or prefetch of the entry meets the response at the cycle.
task automatic test_meet_write_error(write_error_case_e kind);
  int unsigned key;
  int unsigned other;
  int unsigned writes;
  int unsigned learner = 0;
  entry_outcome_e outcome;
  entry_t beats;
  bit error;
  decision_t late;
  longint start;
  key = key_in_set(9);
  other = key_in_set(10);
  store(key, promoted_entry(key, 10));
  store(other, promoted_entry(other, 11));
  learn_lookup(key, outcome, beats);
  learner++;
  if (outcome != ENTRY_PRESENT) fail("present entry not present to the learner");
  // Another miss takes the register that the learner's fill used, so that the re-read's register
  // no longer holds the entry's address by chance.
  lookup(2, other);
  wait_results();
  writes = u_dram.writes_done;
  u_dram.write_error_next = 1'b1;
  u_dram.hold_writes = 1'b1;
  fork
    learn_commit(promoted_entry(key, 30), error);
  join_none
  while (u_dram.writes_done == writes) @(posedge clk);
  if (kind != WRITE_ERROR_LOOKUP) begin
    lookup(0, key);
    repeat (8) @(posedge clk);
  end
  repeat (20) @(posedge clk);

  // The response goes out at the next rising edge, and reaches the tag stage a cycle later.
  @(negedge clk);
  start = probe_cycle;
  case (kind)
    WRITE_ERROR_JOIN: begin
      post_lookup(1, key);
      u_dram.hold_writes = 1'b0;
    end
    WRITE_ERROR_PREFETCH: begin
      post_prefetch(key);
      @(negedge clk);
      u_dram.hold_writes = 1'b0;
    end
    default: begin
      post_lookup(1, key);
      @(negedge clk);
      u_dram.hold_writes = 1'b0;
    end
  endcase
  wait fork;
  wait_results();
  wait_quiet();
  if (!error) fail("write error not reported");
  find_decision(key, start, late);
  if (kind == WRITE_ERROR_JOIN ? !late.commit_error_before : !late.commit_error)
    fail($sformatf("the lookup at %0d missed the error response's cycle", late.cycle));
  if (!late.left || late.allocated != (kind == WRITE_ERROR_LOOKUP))
    fail("the lookup of a failed write-back neither joined its re-read nor missed");
  if (kind != WRITE_ERROR_LOOKUP && !late.hit) fail("the join of the re-read was not counted");
  if (reads_of(key) != 2) fail($sformatf("entry read %0d times, expected twice", reads_of(key)));
  // The re-read of a joined write-back counts as a miss of its own.
  check_statistics(0, 0, learner + (kind != WRITE_ERROR_LOOKUP));
endtask

// UNPIN
// Every way of the set but the learner's is pinned by a fill. A prefetch decided in the cycle the
// learner's line is released takes that way.
task automatic test_meet_unpin_commit();
  int unsigned keys[$];
  int unsigned writes;
  entry_outcome_e outcome;
  entry_t beats;
  entry_t next;
  bit error;
  decision_t taken;
  longint start;
  keys_in_set(10, 5, keys);
  foreach (keys[index]) store(keys[index], promoted_entry(keys[index], 7 + index));
  learn_lookup(keys[0], outcome, beats);
  if (outcome != ENTRY_PRESENT) fail("present entry not present to the learner");
  pin_ways(keys[1:3]);
  next = promoted_entry(keys[0], 20);
  writes = u_dram.writes_done;
  u_dram.hold_writes = 1'b1;
  fork
    learn_commit(next, error);
  join_none
  while (u_dram.writes_done == writes) @(posedge clk);
  repeat (20) @(posedge clk);
  @(negedge clk);
  start = probe_cycle;
  post_prefetch(keys[4]);
  @(negedge clk);
  u_dram.hold_writes = 1'b0;
  wait fork;
  wait_quiet();
  if (error) fail("commit error on an OKAY response");
  if (table_entry(keys[0]) != next) fail("write-back did not reach DRAM");
  find_decision(keys[4], start, taken);
  if (!(taken.commit_end && !taken.commit_error))
    fail($sformatf("the prefetch at %0d missed the write response's cycle", taken.cycle));
  if (!taken.allocated) fail("the prefetch found the written-back line still pinned");
  if (reads_of(keys[4]) != 1) fail("the prefetch did not read its entry");
  check_statistics(0, 0, 1);
endtask

// The same with an abandon, judged in the cycle after it or in its own cycle.
task automatic test_meet_unpin_abandon(bit same_cycle);
  int unsigned keys[$];
  entry_outcome_e outcome;
  entry_t beats;
  decision_t taken;
  longint start;
  keys_in_set(12, 5, keys);
  foreach (keys[index]) store(keys[index], promoted_entry(keys[index], 7 + index));
  learn_lookup(keys[0], outcome, beats);
  if (outcome != ENTRY_PRESENT) fail("present entry not present to the learner");
  pin_ways(keys[1:3]);
  @(negedge clk);
  start = probe_cycle;
  post_prefetch(keys[4]);
  repeat (same_cycle ? 3 : 2) @(negedge clk);
  learn_if.abandon <= 1'b1;
  @(negedge clk);
  learn_if.abandon <= 1'b0;
  wait_quiet();
  find_decision(keys[4], start, taken);
  if (same_cycle ? !taken.abandon : !taken.abandon_before)
    fail($sformatf("the prefetch at %0d missed the abandon's cycle", taken.cycle));
  if (!taken.allocated) fail("the prefetch found the abandoned line still pinned");
  if (reads_of(keys[4]) != 1) fail("the prefetch did not read its entry");
  check_statistics(0, 0, 1);
endtask

// TIMING CASES
// A fill ends while the expander serves a hit and the next hit waits in the tag stage. Its owner
// must be served ahead of the waiting hit.
task automatic test_meet_fill_hits();
  int unsigned keys[$];
  tid_t owner;
  tid_t waiting;
  int owner_place = -1;
  int waiting_place = -1;
  bit met = 1'b0;
  longint start;
  keys.push_back(key_in_set(11));
  keys.push_back(key_in_set(12, keys));
  keys.push_back(key_in_set(13, keys));
  foreach (keys[index]) store(keys[index], promoted_entry(keys[index], 64));
  prefetch(keys[1]);
  prefetch(keys[2]);
  settle();
  start = probe_cycle;
  post_lookup(0, keys[0]);
  post_lookup(1, keys[1]);
  post_lookup(2, keys[2]);
  hold_last_beat(keys[0]);
  // The first hit expands for well over a hundred cycles, the second waits behind it.
  repeat (40) @(posedge clk);
  @(negedge clk);
  release_last_beat();
  wait_results();
  wait_quiet();
  owner.slot = 0;
  owner.gen = generation[0];
  waiting.slot = 2;
  waiting.gen = generation[2];
  foreach (result_order[index]) begin
    if (result_order[index] == owner) owner_place = index;
    if (result_order[index] == waiting) waiting_place = index;
  end
  foreach (fill_ends[index]) begin
    if (fill_ends[index].cycle > start && fill_ends[index].stage_waiting &&
        !fill_ends[index].expander_idle)
      met = 1'b1;
  end
  if (!met) fail("the fill did not end during the run of hits");
  if (owner_place < 0 || waiting_place < 0 || owner_place > waiting_place)
    fail($sformatf("fill owner served as result %0d, waiting hit as %0d", owner_place, waiting_place
         ));
  check_statistics(0, 0);
endtask

// The slot's job ends in the cycle its result would be presented. No result may come.
task automatic test_meet_result_live();
  int unsigned keys[$];
  bit met;
  keys.push_back(key_in_set(14));
  keys.push_back(key_in_set(15, keys));
  foreach (keys[index]) store(keys[index], promoted_entry(keys[index], 30));
  prefetch(keys[0]);
  settle();
  lookup(0, keys[0]);
  while (!(mask_if.en && mask_if.slot == 0 && int'(mask_if.addr) == NUM_COLS - 1)) @(posedge clk);
  // The last word was written in the cycle that just ended, the report is due in this one.
  leave_slot(0);
  met = int'(u_dut.u_expander.state_q) == int'(EXPANDER_REPORT) && !lookup_if.slot_live[0];
  if (!met) fail("the slot did not leave in the cycle of its result");
  repeat (20) @(posedge clk);
  lookup(0, keys[1]);
  wait_results();
  wait_quiet();
  if (results_seen != 1)
    fail($sformatf("%0d results, expected only the next lookup's", results_seen));
  check_statistics(0, 0);
endtask

// The learner's lookup and a prefetch into the same set are offered in the same cycle, with one way
// of the set unpinned. The learner goes first and takes the way, and the prefetch is dropped.
task automatic test_meet_learn_prefetch();
  int unsigned keys[$];
  entry_outcome_e outcome;
  entry_t beats;
  decision_t learner;
  decision_t drop;
  longint start;
  keys_in_set(1, 6, keys);
  foreach (keys[index]) store(keys[index], promoted_entry(keys[index], 5 + index));
  fill_valid({keys[0]});
  pin_ways(keys[1:3]);
  @(negedge clk);
  start = probe_cycle;
  fork
    learn_lookup(keys[4], outcome, beats);
  join_none
  post_prefetch(keys[5]);
  wait fork;
  if (outcome != ENTRY_PRESENT) fail("present entry not present to the learner");
  learn_abandon();
  wait_quiet();
  find_decision(keys[4], start, learner);
  find_decision(keys[5], start, drop);
  if (race_cycles.size() == 0 || race_cycles[$] < start)
    fail("the learner's lookup and the prefetch were not offered in one cycle");
  if (!(learner.source == 2'd2 && learner.allocated && drop.cycle == learner.cycle + 1 &&
        drop.alloc_before && drop.alloc_addr_before == addr_of(
          keys[4]
      )))
    fail("the prefetch did not follow the learner's miss at the next cycle");
  if (!drop.left || drop.allocated || drop.hit) fail("the prefetch was not dropped");
  if (reads_of(keys[5]) != 0) fail("the dropped prefetch read its entry");
  check_statistics(1, 0, 1);
endtask

// Eight misses of three lookups, the learner and four prefetches take every register, and a
// prefetch in the next cycle is dropped.
task automatic test_meet_eight_mix();
  int unsigned keys[$];
  entry_outcome_e outcome;
  entry_t beats;
  decision_t eighth;
  decision_t drop;
  decision_t decision;
  int unsigned prefetches = 0;
  int unsigned lookups = 0;
  int unsigned learners = 0;
  longint start;
  for (int set = 0; set < 10; set++) keys.push_back(key_in_set(set, keys));
  foreach (keys[index]) store(keys[index], present_entry(keys[index], 3 + index));
  // A prefetch hit behind the learner's lookup puts the last two misses in one pair of cycles.
  prefetch(keys[9]);
  settle();
  u_dram.hold_reads = 1'b1;
  @(negedge clk);
  start = probe_cycle;
  fork
    learn_lookup(keys[0], outcome, beats);
  join_none
  post_prefetch(keys[9]);
  post_lookup(0, keys[1]);
  post_prefetch(keys[2]);
  post_lookup(1, keys[3]);
  post_prefetch(keys[4]);
  post_lookup(2, keys[5]);
  post_prefetch(keys[6]);
  post_prefetch(keys[7]);
  post_prefetch(keys[8]);
  repeat (60) @(posedge clk);
  if (u_dram.outstanding != NUM_MSHRS)
    fail($sformatf("%0d reads in flight, expected %0d", u_dram.outstanding, NUM_MSHRS));
  u_dram.hold_reads = 1'b0;
  wait fork;
  learn_abandon();
  wait_results();
  wait_quiet();
  for (int index = 0; index < 8; index++) begin
    find_decision(keys[index], start, decision);
    if (!decision.allocated) fail($sformatf("request %0d did not allocate", index));
    else if (decision.source == 2'd2) learners++;
    else if (decision.source == 2'd1) prefetches++;
    else lookups++;
  end
  if (!(learners == 1 && lookups == 3 && prefetches == 4))
    fail($sformatf(
         "registers taken by %0d learner, %0d lookups and %0d prefetches",
         learners,
         lookups,
         prefetches
         ));
  find_decision(keys[7], start, eighth);
  find_decision(keys[8], start, drop);
  if (!(drop.cycle == eighth.cycle + 1 && drop.registers_busy))
    fail($sformatf(
         "the prefetch at %0d did not follow the eighth miss at %0d with every register busy",
         drop.cycle,
         eighth.cycle
         ));
  if (!drop.left || drop.allocated || drop.hit) fail("the ninth prefetch was not dropped");
  if (reads_of(keys[8]) != 0) fail("the dropped prefetch read its entry");
  check_statistics(1, 0, 1);
endtask

// READY ORDER
// Two slots own one fill, the higher slot having allocated it. Their records rise to ready in the
// same cycle, so the lower slot must be served first.
task automatic test_meet_ready_tie();
  localparam int unsigned LOWER = 0;
  localparam int unsigned HIGHER = 2;
  int unsigned key;
  int lower_place = -1;
  int higher_place = -1;
  bit met = 1'b0;
  decision_t miss;
  decision_t joined;
  longint start;
  key = key_in_set(13);
  store(key, promoted_entry(key, 25));
  u_dram.latency_min = 20;
  u_dram.latency_max = 30;
  @(negedge clk);
  start = probe_cycle;
  post_lookup(HIGHER, key);
  post_lookup(LOWER, key);
  wait_results();
  wait_quiet();
  find_decision(key, start, miss);
  find_decision(key, miss.cycle + 1, joined);
  if (!miss.allocated) fail("the higher slot's lookup did not allocate");
  if (!joined.left || joined.allocated || !joined.hit)
    fail("the lower slot's lookup did not join the fill");
  foreach (ready_ties[index]) begin
    if (ready_ties[index][LOWER] && ready_ties[index][HIGHER]) met = 1'b1;
  end
  if (!met) fail("the two owners did not become ready in one cycle");
  foreach (result_order[index]) begin
    if (result_order[index].slot == SLOT_W'(LOWER) && lower_place < 0) lower_place = index;
    if (result_order[index].slot == SLOT_W'(HIGHER) && higher_place < 0) higher_place = index;
  end
  if (lower_place < 0 || higher_place < 0 || lower_place > higher_place)
    fail($sformatf(
         "slot %0d served as result %0d, slot %0d as %0d", LOWER, lower_place, HIGHER, higher_place
         ));
  if (reads_of(key) != 1) fail($sformatf("entry read %0d times, expected once", reads_of(key)));
  check_statistics(0, 0);
endtask
