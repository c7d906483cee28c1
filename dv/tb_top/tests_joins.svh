// PROBES
// Cycles of the scheduler's lookups and results, the read ends and the decoder results inside
// the block, and of the sense beats of one watched identifier. They only place the stimulus in
// time, the expected outcomes come from the models.
longint      joins_lookup_at[NUM_SLOTS];
longint      joins_result_at[NUM_SLOTS];
longint      joins_read_end_at[NUM_SLOTS];
longint      joins_decode_end_at[NUM_SLOTS];
typedef struct {
  logic [TID_W-1:0] tid;
  longint           cycle;
} joins_beat_t;
joins_beat_t joins_beats[$];

always @(posedge clk) begin
  tid_t tid;
  if (rst_n === 1'b1) begin
    if (dut.defect_link.lookup_valid === 1'b1 && dut.defect_link.lookup_ready === 1'b1 &&
        dut.defect_link.lookup_prefetch !== 1'b1) begin
      tid = dut.defect_link.lookup_tid;
      if (tid.slot < NUM_SLOTS) joins_lookup_at[tid.slot] = cycle;
    end
    if (dut.defect_link.result_valid === 1'b1) begin
      tid = dut.defect_link.result_tid;
      if (tid.slot < NUM_SLOTS) joins_result_at[tid.slot] = cycle;
    end
    if (dut.rx_link.done_valid === 1'b1 && dut.rx_link.done_slot < NUM_SLOTS)
      joins_read_end_at[dut.rx_link.done_slot] = cycle;
    if (dut.dec_link.done_valid === 1'b1 && dut.dec_link.done_slot < NUM_SLOTS)
      joins_decode_end_at[dut.dec_link.done_slot] = cycle;
    if (s_sense_tvalid === 1'b1 && s_sense_tready === 1'b1)
      joins_beats.push_back('{tid: s_sense_tid, cycle: cycle});
  end
end

// Cycles of the learner's runs and of its entry accesses through the cache.
longint joins_learn_start_at[NUM_SLOTS];
longint joins_learn_done_at[NUM_SLOTS];
longint joins_learner_answer_at = -1;
longint joins_commit_start_at = -1;
bit     joins_commit_open = 1'b0;

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    joins_commit_open = 1'b0;
  end else begin
    if (dut.learn_job_link.start_valid === 1'b1 && dut.learn_job_link.start_ready === 1'b1 &&
        dut.learn_job_link.start_slot < NUM_SLOTS)
      joins_learn_start_at[dut.learn_job_link.start_slot] = cycle;
    if (dut.learn_job_link.done_valid === 1'b1 && dut.learn_job_link.done_slot < NUM_SLOTS)
      joins_learn_done_at[dut.learn_job_link.done_slot] = cycle;
    if (dut.learn_entry_link.answer_valid === 1'b1) joins_learner_answer_at = cycle;
    if (dut.learn_entry_link.commit_valid === 1'b1 && dut.learn_entry_link.commit_ready === 1'b1)
    begin
      if (!joins_commit_open) joins_commit_start_at = cycle;
      joins_commit_open = dut.learn_entry_link.commit_last !== 1'b1;
    end
  end
end

// HELPERS
// Cycle of beat n of the latest packets of a TID, or -1.
function automatic longint joins_beat_at(logic [TID_W-1:0] tid, int unsigned n);
  int unsigned seen = 0;
  foreach (joins_beats[i]) begin
    if (joins_beats[i].tid != tid) continue;
    if (seen == n) return joins_beats[i].cycle;
    seen++;
  end
  return -1;
endfunction

// A write-back of the entry at addr that has had its response.
function automatic bit joins_write_answered(logic [39:0] addr);
  foreach (dram.write_log[i])
  if (dram.write_log[i].addr == addr && dram.write_log[i].response_cycle >= 0) return 1'b1;
  return 1'b0;
endfunction

function automatic int unsigned joins_writes_to(logic [39:0] addr);
  int unsigned count = 0;
  foreach (dram.write_log[i]) if (dram.write_log[i].addr == addr) count++;
  return count;
endfunction

// Waits for a condition of the testbench, with a limit that counts as a hang.
`define JOINS_WAIT(CONDITION, LIMIT, WHAT) \
  begin \
    longint joins_waited = 0; \
    while (!(CONDITION) && joins_waited < (LIMIT)) begin \
      @(posedge clk); \
      joins_waited++; \
    end \
    if (!(CONDITION)) tb_error({"no ", WHAT, " within the test's limit"}); \
  end

task automatic joins_setup();
  learn_setup();
  learn_set_cfg(4, 3, 8);
  dram.set_backpressure(100);
  dram.set_latency(4, 20);
  flash.req_ready_pct = 100;
  sink.ready_pct = 100;
endtask

// Unpromoted slots at one count under PROMOTE on the wrong cells of a page, so that one learning
// job promotes them all and the mask of the entry goes from none to every cell.
function automatic defect_entry_t joins_almost_promoted(logic [29:0] key, int unsigned position[$],
                                                        int unsigned count);
  defect_slot_t slots[$];
  foreach (position[i])
  slots.push_back(learn_slot(position[i], !learn_data_bit(key, position[i]), count, 0));
  return learn_entry_of(key, slots, 0);
endfunction

// The job's completion as the test needs it.
task automatic joins_expect(input int index, input status_e status, input bit mask_applied,
                            input bit defect_bad, input bit learned, input string what);
  bs_ref_job job = model.jobs[index];
  if (job.state != JOB_DONE || job.status != status || job.cpl.flags.mask_applied != mask_applied ||
      job.cpl.flags.defect_bad != defect_bad || job.cpl.flags.learned != learned)
    tb_error($sformatf(
             "%s: %s ended 0x%08h (%s), the test needs %s mask %0d defect bad %0d learned %0d",
             what,
             job.describe(),
             job.cpl,
             job.state.name(),
             status.name(),
             mask_applied,
             defect_bad,
             learned
             ));
endtask

// A job that failed its 3-bit decode and decoded with the mask of its entry.
task automatic joins_expect_masked(input int index, input string what);
  bs_ref_job job = model.jobs[index];
  if (job.state != JOB_DONE || job.steps_run.size() < 2 || job.steps_run[$] != STEP_MASK ||
      !job.cpl.flags.mask_applied)
    tb_error($sformatf(
             "%s: %s ended 0x%08h, the test needs a masked decode in step 3",
             what,
             job.describe(),
             job.cpl
             ));
endtask

// DEFECT_HITS and DEFECT_MISSES while jobs run one at a time, when no prefetch can be dropped.
task automatic joins_expect_counts(input string what);
  logic [31:0] hits;
  logic [31:0] misses;
  longint unsigned wanted = model.defect_lookups + model.learner_lookups +
      model.learner_refetches + model.defect_prefetches - model.stat[STAT_DEFECT_MISSES];
  reg_read_ok(ADDR_STAT + 16'(4 * STAT_DEFECT_HITS), hits);
  reg_read_ok(ADDR_STAT + 16'(4 * STAT_DEFECT_MISSES), misses);
  if (hits != 32'(wanted) || misses != 32'(model.stat[STAT_DEFECT_MISSES]))
    tb_error($sformatf(
             "%s: DEFECT_HITS %0d and DEFECT_MISSES %0d, expected %0d and %0d",
             what,
             hits,
             misses,
             wanted,
             model.stat[STAT_DEFECT_MISSES]
             ));
endtask

// TESTS

// DM1: two keys share one table entry, and the learner commits for each in turn. The entry
// belongs to the key in its header, so each commit for the other key starts from an empty
// entry, and one line serves both keys with a single DRAM read.
task automatic test_defect_shared_commit();
  logic [29:0]   keys[2];
  int unsigned   position[2][$];
  int unsigned   found[$];
  logic [39:0]   address;
  int            index;
  int unsigned   reads_before;
  defect_entry_t entry;
  joins_setup();
  learn_set_cfg(4, 1, 8);
  defect_config(DEFECT_TEST_BASE, 4);
  keys[0] = flow_new_key();
  address = model.key_entry_address(keys[0]);
  do
    keys[1] = 30'($urandom);
  while (keys[1] == keys[0] || model.key_entry_address(
      keys[1]
  ) != address);
  learn_page(keys[0], 41, 6, 0, found);
  position[0] = found;
  learn_page(keys[1], 42, 6, 0, found);
  position[1] = found;
  reads_before = defect_reads_of(address);

  for (int round = 0; round < 4; round++) begin
    int unsigned owner = round % 2;
    learn_submit(keys[owner], STEP_HARD, STEP_SOFT2, 1'b1, index);
    learn_wait_idle();
    learn_expect_job(index, STATUS_OK, 1'b1, "learning job");
    entry = learn_image(keys[owner]);
    if (entry.key != keys[owner] || entry.count != position[owner].size())
      tb_error($sformatf("round %0d leaves %s", round, learn_describe(entry)));
    foreach (position[owner][i])
    learn_expect_slot(entry, position[owner][i], !learn_data_bit(keys[owner], position[owner][i]),
                      1, 0, "slot of a fresh entry");
    learn_expect_dram(keys[owner]);

    // the owner's mask applies, the other key finds no entry
    for (int other = 0; other < 2; other++) begin
      learn_submit(keys[other], STEP_MASK, STEP_MASK, 1'b0, index);
      learn_wait_idle();
      joins_expect(index, STATUS_OK, other == owner, 1'b0, 1'b0, "mask job on a shared entry");
    end
  end
  if (defect_reads_of(address) != reads_before + 1)
    tb_error(
        $sformatf(
        "%0d DRAM reads of the shared entry, expected 1", defect_reads_of(address) - reads_before));
  if (joins_writes_to(address) != 4)
    tb_error($sformatf("%0d write-backs of the shared entry, expected 4", joins_writes_to(address)
             ));
  flow_finish();
endtask

// T7: a lookup reaches the tag stage around the cycle of the last R beat of its entry's fill. The
// last beat is released at a sweep of offsets from the lookup, so that one of them meets it in
// the tag stage. Every offset must give one DRAM read, a hit and the entry's mask, and a later
// lookup of the entry must hit without a read.
task automatic test_defect_fill_end_lookup();
  logic [29:0] key;
  logic [39:0] address;
  int unsigned position[$];
  int          index;
  int          second;
  int          slot;
  longint      submitted;
  string       offsets = "";
  joins_setup();
  flow_set_iter_limits(20, 1, 1, 20);
  for (int offset = 0; offset < 10; offset++) begin
    key = flow_new_key();
    address = model.key_entry_address(key);
    while (defect_reads_of(
        address
    ) != 0) begin
      key = flow_new_key();
      address = model.key_entry_address(key);
    end
    learn_page(key, offset, 24, 0, position);
    flash.set_page(key, offset, RBER_SOFT3, 20000);
    learn_preload(joins_almost_promoted(key, position, 3));
    dram.hold_last[address] = 1'b1;

    // the prefetch fills all but the last beat, the lookup comes with the 3-bit read
    submitted = cycle;
    learn_submit(key, STEP_SOFT2, STEP_MASK, 1'b0, index);
    `JOINS_WAIT(model.jobs[index].slot >= 0, 100_000, "slot for the job")
    slot = model.jobs[index].slot;
    `JOINS_WAIT(joins_lookup_at[slot] >= submitted, 200_000, "lookup of the 3-bit read")
    if (!dram.last_beat_waiting(address)) tb_error("the fill did not wait at its last beat");
    wait_cycles(offset);
    dram.hold_last.delete(address);
    learn_wait_idle();
    foreach (dram.read_log[i]) begin
      if (dram.read_log[i].addr == address)
        offsets = {offsets, $sformatf(" %0d", dram.read_log[i].last_cycle - joins_lookup_at[slot])};
    end
    joins_expect_masked(index, "lookup at the end of the fill");

    learn_submit(key, STEP_SOFT2, STEP_MASK, 1'b0, second);
    learn_wait_idle();
    joins_expect_masked(second, "later lookup");
    if (defect_reads_of(address) != 1)
      tb_error($sformatf("offset %0d: %0d DRAM reads of one entry", offset, defect_reads_of(address)
               ));
    joins_expect_counts($sformatf("offset %0d", offset));
  end
  $display("fill end meets lookup: last beats%s cycles after the lookup", offsets);
  flow_finish();
endtask

// T8: a fill with two slot lookups and the learner's lookup joined ends with SLVERR. Both
// slots get MASK_BAD and decode without a mask, the learner abandons, one read is counted.
task automatic test_defect_bad_fill_owners();
  logic [29:0] key;
  logic [39:0] address;
  int unsigned position[$];
  int          masked[2];
  int          learner;
  int unsigned writes;
  joins_setup();
  key = flow_new_key();
  address = model.key_entry_address(key);
  learn_page(key, 43, 8, 0, position);
  learn_preload(joins_almost_promoted(key, position, 3));
  dram.set_read_error(address, ENTRY_BEATS - 1);
  model.set_read_error(address);
  dram.hold_last[address] = 1'b1;
  writes = dram.write_log.size();

  foreach (masked[i]) learn_submit(key, STEP_MASK, STEP_MASK, 1'b0, masked[i]);
  learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, learner);
  `JOINS_WAIT(model.jobs[learner].state == JOB_DONE, 400_000, "packet of the learning job")
  wait_cycles(2000);
  foreach (masked[i])
    if (model.jobs[masked[i]].state == JOB_DONE) tb_error("a mask job ended before its result");
  if (!dram.last_beat_waiting(address)) tb_error("the fill did not wait at its last beat");
  dram.hold_last.delete(address);
  learn_wait_idle();

  foreach (masked[i]) joins_expect(masked[i], STATUS_OK, 1'b0, 1'b1, 1'b0, "joined slot");
  joins_expect(learner, STATUS_OK, 1'b0, 1'b0, 1'b0, "joined learner");
  if (defect_reads_of(address) != 1)
    tb_error($sformatf("%0d DRAM reads for one dropped fill", defect_reads_of(address)));
  if (dram.write_log.size() != writes) tb_error("the learner wrote after a dropped fill");
  defect_expect_stat(STAT_DEFECT_BAD, 1);
  dram.read_errors.delete(address);
  flow_finish();
endtask

// T9 and T10: while the B response of a learner write-back is held, a lookup of its entry joins
// the write-back and a lookup of a cached entry is served. The commit promotes every slot, so
// the joined lookup shows which entry it got: the new one after OKAY, and after SLVERR the old
// one, read again from DRAM.
task automatic joins_writeback(input bit failing);
  logic [29:0] key;
  logic [29:0] cached;
  logic [39:0] address;
  int unsigned position[$];
  int          learner;
  int          joined;
  int          other;
  int unsigned reads_before;
  joins_setup();
  key = flow_new_key();
  cached = flow_new_key();
  address = model.key_entry_address(key);
  learn_page(key, 44, 8, 0, position);
  learn_preload(joins_almost_promoted(key, position, 2));
  learn_page(cached, 45, 8, 0, position);
  learn_preload(joins_almost_promoted(cached, position, 3));
  learn_submit(cached, STEP_MASK, STEP_MASK, 1'b0, other);
  learn_wait_idle();
  joins_expect(other, STATUS_OK, 1'b1, 1'b0, 1'b0, "job that caches the other entry");
  if (failing) begin
    dram.write_errors[address] = 1'b1;
    model.dram_write_errors[address] = 1'b1;
  end

  dram.hold_responses = 1'b1;
  learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, learner);
  `JOINS_WAIT(dram.response_waiting(), 400_000, "learner write-back")
  reads_before = defect_reads_of(address);
  learn_submit(key, STEP_MASK, STEP_MASK, 1'b0, joined);
  learn_submit(cached, STEP_MASK, STEP_MASK, 1'b0, other);
  `JOINS_WAIT(model.jobs[other].state == JOB_DONE, 400_000, "result of the cached entry")
  if (!dram.response_waiting()) tb_error("the write response was taken while held");
  if (model.jobs[joined].state == JOB_DONE)
    tb_error("the lookup of the entry under write-back ended before the response");
  joins_expect(other, STATUS_OK, 1'b1, 1'b0, 1'b0, "hit while the response is held");
  wait_cycles(500);
  dram.hold_responses = 1'b0;
  learn_wait_idle();

  joins_expect(learner, STATUS_OK, 1'b0, 1'b0, !failing, "learning job");
  joins_expect(joined, STATUS_OK, !failing, 1'b0, 1'b0, "lookup joined to the write-back");
  if (defect_reads_of(address) != reads_before + failing)
    tb_error($sformatf(
             "%0d DRAM reads of the entry after the write response, expected %0d",
             defect_reads_of(
                 address
             ) - reads_before,
             failing
             ));
  learn_expect_dram(key);
  dram.write_errors.delete(address);
  model.dram_write_errors.delete(address);
  flow_finish();
endtask

task automatic test_defect_join_writeback();
  joins_writeback(1'b0);
endtask

task automatic test_defect_writeback_error_owners();
  joins_writeback(1'b1);
endtask

// T11: a slot's lookup and the learner's lookup of one entry join a fill, and the last beat
// arrives while the expander serves a hit of another slot. The learner's commit promotes every
// slot, so the joined slot shows by its mask whether it was built from the old entry, which it
// must be, or from the new one or a mix of both. The delay picks the cycle of the release after
// the hit's lookup.
task automatic joins_commit_against_owner(input int source, input int unsigned delay);
  logic [29:0] key;
  defect_entry_t committed;
  logic [29:0] cached;
  logic [39:0] address;
  int unsigned position[$];
  int          learner;
  int          joined;
  int          other;
  int          slot;
  longint      submitted;
  key = flow_new_key();
  cached = flow_new_key();
  address = model.key_entry_address(key);
  learn_page(key, source, 8, 0, position);
  learn_preload(joins_almost_promoted(key, position, model.promote_level() - 1));
  learn_page(cached, source + 1, 40, 0, position);
  learn_preload(joins_almost_promoted(cached, position, model.promote_level()));
  learn_submit(cached, STEP_MASK, STEP_MASK, 1'b0, other);
  learn_wait_idle();

  // the learning job's prefetch starts the fill, and its last beat is held
  dram.hold_last[address] = 1'b1;
  learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, learner);
  learn_submit(key, STEP_MASK, STEP_MASK, 1'b0, joined);
  `JOINS_WAIT(model.jobs[learner].state == JOB_DONE, 400_000, "packet of the learning job")
  wait_cycles(1000);

  // A hit of the cached entry, and the last beat a few cycles into its expansion. The hit's
  // packet is held until the learner's write response, so that the completion order does not
  // depend on which of them ends first.
  sink.hold = 1'b1;
  submitted = cycle;
  learn_submit(cached, STEP_MASK, STEP_MASK, 1'b0, other);
  `JOINS_WAIT(model.jobs[other].slot >= 0, 100_000, "slot for the hit")
  slot = model.jobs[other].slot;
  `JOINS_WAIT(joins_lookup_at[slot] >= submitted, 100_000, "lookup of the hit")
  wait_cycles(delay);
  if (!dram.last_beat_waiting(address)) tb_error("the fill did not wait at its last beat");
  dram.hold_last.delete(address);
  `JOINS_WAIT(joins_write_answered(address), 400_000, "learner write response")
  wait_cycles(200);
  sink.hold = 1'b0;
  learn_wait_idle();
  joins_expect(joined, STATUS_OK, 1'b0, 1'b0, 1'b0, "slot joined with the learner");
  joins_expect(learner, STATUS_OK, 1'b0, 1'b0, 1'b1, "learner joined with a slot");
  joins_expect(other, STATUS_OK, 1'b1, 1'b0, 1'b0, "hit in the expander");
  committed = learn_image(key);
  if (committed.slots[0].hits != model.promote_level())
    tb_error("the learner's commit did not promote the entry");
  learn_expect_dram(key);
  if (defect_reads_of(address) != 1)
    tb_error($sformatf("%0d DRAM reads of one entry", defect_reads_of(address)));
endtask

task automatic test_defect_commit_waits_owner();
  joins_setup();
  for (int round = 0; round < 4; round++) joins_commit_against_owner(46 + 2 * round, 4 + 8 * round);
  flow_finish();
endtask

// T12: a lookup joins a write-back that is answered OKAY while a hit keeps the expander busy,
// and misses of three other entries of the set arrive meanwhile. None of them may take the way
// of the written line before its owner has been served, so the owner gets the new entry.
task automatic test_defect_writeback_replace();
  logic [29:0] key;
  logic [29:0] cached;
  logic [29:0] others[$];
  logic [39:0] address;
  int unsigned position[$];
  int          learner;
  int          joined;
  int          other;
  int          misses[3];
  int          slot;
  longint      submitted;
  joins_setup();
  flow_set_iter_limits(1, 20, 1, 20);
  key = flow_new_key();
  address = model.key_entry_address(key);
  learn_same_set(key, 5, others);
  void'(others.pop_front());
  cached = others.pop_front();
  learn_page(key, 54, 8, 0, position);
  learn_preload(joins_almost_promoted(key, position, 2));
  learn_page(cached, 55, 40, 0, position);
  learn_preload(joins_almost_promoted(cached, position, 3));
  foreach (others[i]) begin
    learn_page(others[i], 56 + i, 8, 0, position);
    learn_preload(joins_almost_promoted(others[i], position, 1));
  end
  learn_submit(cached, STEP_MASK, STEP_MASK, 1'b0, other);
  learn_wait_idle();

  dram.hold_responses = 1'b1;
  learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, learner);
  `JOINS_WAIT(dram.response_waiting(), 400_000, "learner write-back")
  learn_submit(key, STEP_MASK, STEP_MASK, 1'b0, joined);
  `JOINS_WAIT(model.jobs[joined].reads > 0, 100_000, "3-bit read of the joined job")
  wait_cycles(1000);
  submitted = cycle;
  learn_submit(cached, STEP_MASK, STEP_MASK, 1'b0, other);
  `JOINS_WAIT(model.jobs[other].slot >= 0, 100_000, "slot for the hit")
  slot = model.jobs[other].slot;
  `JOINS_WAIT(joins_lookup_at[slot] >= submitted, 100_000, "lookup of the hit")
  dram.hold_responses = 1'b0;
  foreach (misses[i]) learn_submit(others[i], STEP_MASK, STEP_MASK, 1'b0, misses[i]);
  learn_wait_idle();
  joins_expect(learner, STATUS_OK, 1'b0, 1'b0, 1'b1, "learning job");
  joins_expect(joined, STATUS_OK, 1'b1, 1'b0, 1'b0, "owner of the write-back");
  foreach (misses[i]) joins_expect(misses[i], STATUS_OK, 1'b0, 1'b0, 1'b0, "miss into the set");
  learn_expect_dram(key);
  flow_finish();
endtask

// LOWEST SLOT FIRST
localparam int unsigned TIE_GAP = 600;  // idle cycles before the truncating beat
localparam int unsigned TIE_CUT_BEAT = 100;

// Two slots ask the formatter in one cycle: a slot whose 3-bit decode failed gets MASK_NONE from
// a fill whose last beat the test releases, and another slot's read ends truncated after a
// planned gap before its last beat. The release is swept across the truncation, so that some
// runs put the result and the read end in the same cycle, with the lower slot on either side.
task automatic test_flow_order_tie();
  logic [29:0] waiting_key;
  logic [29:0] cut_key;
  logic [39:0] address;
  int          waiting;
  int          cut;
  int          filler;
  int          waiting_slot;
  int          cut_slot;
  int unsigned met[2];
  int unsigned ties_before = order.drain_ties;
  longint      last_before;
  longint      center = 0;
  joins_setup();
  flow_set_iter_limits(20, 20, 1, 20);
  reg_write_ok(ADDR_SENSE_TIMEOUT, 20_000);
  flash.gap_pct = 0;

  // The first trial releases the beat with the truncation and finds how far apart the two
  // requests come. The others sweep the release around the offset that makes them meet.
  for (int trial = 0; trial < 17; trial++) begin
    longint offset = (trial == 0) ? 0 : center + longint'((trial - 1) % 8) - 4;
    bit     low_waits = trial < 9;

    // the waiting job takes the higher slot when a short job holds slot 0 first
    if (!low_waits) begin
      logic [29:0] filler_key = flow_new_key();
      flash.set_page(filler_key, 3, RBER_CLEAN);
      learn_submit(filler_key, STEP_HARD, STEP_HARD, 1'b0, filler);
    end
    waiting_key = flow_new_key();
    address = model.key_entry_address(waiting_key);
    while (defect_reads_of(
        address
    ) != 0) begin
      waiting_key = flow_new_key();
      address = model.key_entry_address(waiting_key);
    end
    flash.set_page(waiting_key, trial % 8, RBER_LOST);
    dram.hold_last[address] = 1'b1;
    learn_submit(waiting_key, STEP_SOFT3, STEP_MASK, 1'b0, waiting);
    `JOINS_WAIT(model.jobs[waiting].slot >= 0, 100_000, "slot for the waiting job")
    waiting_slot = model.jobs[waiting].slot;
    joins_decode_end_at[waiting_slot] = -1;
    `JOINS_WAIT(joins_decode_end_at[waiting_slot] >= 0, 400_000, "3-bit decode of the waiting job")
    if (!low_waits) begin
      `JOINS_WAIT(model.jobs[filler].state == JOB_DONE, 100_000, "packet of the short job")
      wait_cycles(500);
    end

    // the truncated read, its last beat after a planned gap
    cut_key = flow_new_key();
    flash.set_page(cut_key, trial % 8, RBER_HARD);
    flash.add_fault(cut_key, FAULT_TRUNCATE, TIE_CUT_BEAT);
    flash.exact_gaps[cut_key] = '{gap: TIE_GAP, after_beat: TIE_CUT_BEAT};
    learn_submit(cut_key, STEP_HARD, STEP_HARD, 1'b0, cut);
    joins_beats.delete();
    `JOINS_WAIT(model.jobs[cut].reads > 0, 100_000, "request of the truncated read")
    cut_slot = model.jobs[cut].slot;
    `JOINS_WAIT(joins_beat_at(model.jobs[cut].record.tid, TIE_CUT_BEAT - 1) >= 0, 100_000,
                "beats before the gap")
    last_before = joins_beat_at(model.jobs[cut].record.tid, TIE_CUT_BEAT - 1);
    while (cycle < last_before + longint'(TIE_GAP) + offset) @(posedge clk);
    dram.hold_last.delete(address);
    learn_wait_idle();

    if (model.jobs[waiting].status != STATUS_UNCORRECTABLE || model.jobs[waiting].cpl.step != STEP_MASK)
      tb_error($sformatf(
               "%s ends 0x%08h, the test needs its mask step skipped",
               model.jobs[waiting].describe(),
               model.jobs[waiting].cpl
               ));
    if (model.jobs[cut].status != STATUS_TRUNCATED)
      tb_error($sformatf("%s ends %s", model.jobs[cut].describe(), model.jobs[cut].status.name()));
    if ((waiting_slot < cut_slot) != low_waits)
      tb_error($sformatf(
               "waiting job in slot %0d, truncated read in slot %0d", waiting_slot, cut_slot));
    if (trial == 0) center = joins_read_end_at[cut_slot] - joins_result_at[waiting_slot];
    else if (joins_result_at[waiting_slot] == joins_read_end_at[cut_slot]) met[low_waits]++;
    $display("order tie: offset %0d, result at %0d, read end at %0d", offset,
             joins_result_at[waiting_slot] - last_before,
             joins_read_end_at[cut_slot] - last_before);
  end
  meet_expect_coincidence("result and read end, lower slot waiting", met[1]);
  meet_expect_coincidence("result and read end, higher slot waiting", met[0]);
  if (order.drain_ties == ties_before)
    tb_error("the order monitor saw no two slots ask the formatter in one cycle");
  flow_finish();
endtask

// Learning jobs on one codeword finish their packets while the learner is busy with the first
// of them, whose write response is held, so that two and then three slots of one key wait for or
// hold the learner at once. Each run must start from the entry the run before it committed, and
// the third commit promotes the page's stuck cells.
task automatic test_learn_wait_same_codeword();
  logic [29:0]   key;
  int unsigned   position[$];
  int            index[$];
  int            job;
  int            first;
  int unsigned   writes_before;
  logic [31:0]   status;
  defect_entry_t entry;
  joins_setup();
  for (int round = 0; round < 2; round++) begin
    key = flow_new_key();
    learn_page(key, 51 + round, 6, 0, position);
    writes_before = dram.write_log.size();
    dram.hold_responses = 1'b1;
    index.delete();
    for (int n = 0; n < round + 2; n++) begin
      learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, job);
      index.push_back(job);
    end

    // every packet ends while the first run waits for its write response
    foreach (index[n])
      `JOINS_WAIT(model.jobs[index[n]].state == JOB_DONE, 400_000, "packet of a learning job")
    `JOINS_WAIT(dram.write_log.size() > writes_before, 100_000, "write burst of the first run")
    wait_cycles(200);
    first = -1;
    foreach (index[n]) begin
      int slot = model.jobs[index[n]].slot;
      if (joins_learn_start_at[slot] > model.jobs[index[n]].submit_cycle) begin
        if (first >= 0) tb_error("two learner runs started while the first waits for its response");
        first = n;
      end
    end
    if (first < 0) tb_error("no learner run started");
    if (dram.write_log.size() != writes_before + 1)
      tb_error(
          $sformatf(
          "%0d write bursts while the first response is held", dram.write_log.size() - writes_before
          ));
    reg_read_ok(ADDR_STATUS, status);
    if (!status[2]) tb_error("STATUS.BUSY clear while learning jobs wait");
    $display("same codeword: %0d jobs done, the run of job %0d holds the learner", index.size(),
             index[first]);
    dram.hold_responses = 1'b0;
    learn_wait_idle();

    foreach (index[n]) learn_expect_job(index[n], STATUS_OK, 1'b1, "learning job of one codeword");
    entry = learn_image(key);
    if (entry.count != position.size() || entry.next_column != index.size())
      tb_error($sformatf("after %0d runs the entry is %s", index.size(), learn_describe(entry)));
    foreach (position[i])
    learn_expect_slot(entry, position[i], !learn_data_bit(key, position[i]), index.size(), 0,
                      "runs in turn");
    learn_expect_dram(key);
    if (joins_writes_to(model.key_entry_address(key)) != index.size())
      tb_error($sformatf(
               "%0d write-backs for %0d runs",
               joins_writes_to(
                   model.key_entry_address(key)
               ),
               index.size()
               ));
  end

  // the last round promoted every stuck cell, so a read that fails unmasked decodes masked
  reg_write_ok(ADDR_ITER_LIMITS, learn_limits(1'b1));
  learn_submit(key, STEP_SOFT3, STEP_MASK, 1'b0, job);
  learn_wait_idle();
  joins_expect_masked(job, "read after the promoting run");
  reg_write_ok(ADDR_ITER_LIMITS, learn_limits());
  flow_finish();
endtask

// A job that starts at the mask step looks up a codeword whose line the learner holds between its
// answer and its commit. The entry has no promoted slot and the commit promotes every slot, so
// the lookup must hit the held line and expand the entry as it was, without the mask, while a
// lookup after the commit gets the mask.
task automatic test_defect_lookup_held_line();
  logic [29:0] key;
  defect_entry_t committed;
  int unsigned position[$];
  int          learner;
  int          early;
  int          late;
  int          slot;
  longint      submitted;
  longint      answer;
  int unsigned met = 0;
  joins_setup();
  for (int round = 0; round < 4; round++) begin
    key = flow_new_key();
    learn_page(key, 61 + round, 6, 0, position);
    learn_preload(joins_almost_promoted(key, position, model.promote_level() - 1));
    submitted = cycle;
    learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, learner);
    `JOINS_WAIT(joins_learner_answer_at > submitted, 400_000, "answer to the learner")
    answer = joins_learner_answer_at;
    wait_cycles(16 * round);
    submitted = cycle;
    learn_submit(key, STEP_MASK, STEP_MASK, 1'b0, early);
    `JOINS_WAIT(model.jobs[early].slot >= 0, 100_000, "slot for the mask job")
    slot = model.jobs[early].slot;
    `JOINS_WAIT(joins_lookup_at[slot] >= submitted, 100_000, "lookup of the mask job")
    `JOINS_WAIT(joins_commit_start_at > answer, 100_000, "commit of the learner")
    $display("held line: lookup %0d cycles after the learner's answer, %0d before its commit",
             joins_lookup_at[slot] - answer, joins_commit_start_at - joins_lookup_at[slot]);
    if (joins_lookup_at[slot] > answer + ENTRY_BEATS &&
        joins_lookup_at[slot] + 4 < joins_commit_start_at)
      met++;
    learn_wait_idle();
    joins_expect(learner, STATUS_OK, 1'b0, 1'b0, 1'b1, "learning job");
    joins_expect(early, STATUS_OK, 1'b0, 1'b0, 1'b0, "mask job before the commit");
    committed = learn_image(key);
    if (committed.slots[0].hits != model.promote_level())
      tb_error("the learner's commit did not promote the entry");
    learn_expect_dram(key);

    learn_submit(key, STEP_MASK, STEP_MASK, 1'b0, late);
    learn_wait_idle();
    joins_expect(late, STATUS_OK, 1'b1, 1'b0, 1'b0, "mask job after the commit");
    joins_expect_counts("lookups of a held line");
  end
  if (met == 0) tb_error("no lookup reached the held line between the answer and the commit");
  $display("held line: %0d of 4 lookups between the learner's answer and its commit", met);
  flow_finish();
endtask

`BS_TEST("defect_shared_commit", test_defect_shared_commit)
`BS_TEST("defect_fill_end_lookup", test_defect_fill_end_lookup)
`BS_TEST("defect_bad_fill_owners", test_defect_bad_fill_owners)
`BS_TEST("defect_join_writeback", test_defect_join_writeback)
`BS_TEST("defect_writeback_error_owners", test_defect_writeback_error_owners)
`BS_TEST("defect_commit_waits_owner", test_defect_commit_waits_owner)
`BS_TEST("defect_writeback_replace", test_defect_writeback_replace)
`BS_TEST("flow_order_tie", test_flow_order_tie)
`BS_TEST("learn_wait_same_codeword", test_learn_wait_same_codeword)
`BS_TEST("defect_lookup_held_line", test_defect_lookup_held_line)
