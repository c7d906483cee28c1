// REBUILD HELPERS
localparam int unsigned REBUILD_STUCK = 6;  // wrong cells of a page, each evidence for the learner
localparam int unsigned REBUILD_JOIN_WAIT = 2000;  // cycles for the learner to join a held fill

typedef enum int {
  REBUILD_FLIP_CRC,  // a bit of the stored CRC-16
  REBUILD_FLIP_SLOT,  // a bit of a slot beat
  REBUILD_FLIP_HEADER,  // a bit of the overflow count
  REBUILD_COUNT,
  REBUILD_ORDER,
  REBUILD_RANGE,
  REBUILD_COLUMN
} rebuild_damage_e;

// Promoted new slots, so that a rebuilt entry masks its cells on the next mask step.
task automatic rebuild_setup();
  joins_setup();
  learn_set_cfg(4, 1, 8);
endtask

// A key whose entry address no read of the test has touched, so that no line holds it.
function automatic logic [29:0] rebuild_fresh_key();
  logic [29:0] key;
  do key = flow_new_key(); while (defect_reads_of(model.key_entry_address(key)) != 0);
  return key;
endfunction

// An entry the learner must not carry over: the page's cells at a high count and a few quiet
// cells, with a scan column and overflow count of its own.
function automatic defect_entry_t rebuild_old_entry(logic [29:0] key, int unsigned position[$]);
  defect_slot_t slots[$];
  bit           taken[int unsigned];
  foreach (position[i]) begin
    slots.push_back(learn_slot(position[i], !learn_data_bit(key, position[i]), 9, 2));
    taken[position[i]] = 1'b1;
  end
  while (slots.size() < position.size() + 5) begin
    int unsigned spot = $urandom_range(CODE_BITS - 1);
    if (taken.exists(spot)) continue;
    taken[spot] = 1'b1;
    slots.push_back(learn_slot(spot, 1'($urandom), 7, 1));
  end
  return learn_entry_of(key, slots, 77, 5);
endfunction

// Flips bits of an entry as DRAM holds it, and gives the model the same entry.
task automatic rebuild_flip_stored(input logic [29:0] key, input int unsigned beat,
                                   input logic [127:0] flip, output entry_beats_t beats);
  logic [39:0] address = model.key_entry_address(key);
  dram.corrupt_word(address, beat, flip);
  dram.peek_entry(address, beats);
  model.preload_entry(address, beats);
endtask

// A corrupted entry in DRAM and in the model's table. Flips are made in DRAM over a good entry,
// form faults are written with a CRC-16 that matches them. The valid bit and the key are left
// alone.
task automatic rebuild_put_damaged(input logic [29:0] key, input int unsigned position[$],
                                   input rebuild_damage_e kind, output entry_beats_t beats);
  logic [127:0] flip;
  beats = learn_encode(rebuild_old_entry(key, position));
  case (kind)
    REBUILD_FLIP_CRC: begin
      learn_dram_put(key, beats);
      flip = 128'(1) << (112 + $urandom_range(15));
      rebuild_flip_stored(key, 0, flip, beats);
    end
    REBUILD_FLIP_HEADER: begin
      learn_dram_put(key, beats);
      flip = 128'(1) << (48 + $urandom_range(15));
      rebuild_flip_stored(key, 0, flip, beats);
    end
    REBUILD_FLIP_SLOT: begin
      learn_dram_put(key, beats);
      flip = 128'(1) << $urandom_range(127);
      rebuild_flip_stored(key, $urandom_range(ENTRY_BEATS - 1, 1), flip, beats);
    end
    REBUILD_COUNT: defect_corrupt(beats, CORRUPT_COUNT);
    REBUILD_ORDER: defect_corrupt(beats, CORRUPT_ORDER);
    REBUILD_RANGE: defect_corrupt(beats, CORRUPT_RANGE);
    default: defect_corrupt(beats, CORRUPT_COLUMN);
  endcase
  if (kind > REBUILD_FLIP_HEADER) learn_dram_put(key, beats);
  if (check_entry(beats) == ENTRY_OK)
    tb_error($sformatf("damage %s leaves an entry that passes its checks", kind.name()));
endtask

// Holds the last beat of the next read of an entry until the learner of a job has had time to
// join it, so that the fill is the learner's first fetch.
task automatic rebuild_join_first_fetch(input logic [39:0] address, input int index);
  `JOINS_WAIT(model.jobs[index].state == JOB_DONE, 400_000, "packet of the learning job")
  wait_cycles(REBUILD_JOIN_WAIT);
  if (!dram.last_beat_waiting(address)) tb_error("the fill did not wait at its last beat");
  dram.hold_last.delete(address);
endtask

// Waits for the end of the first read of an entry since read_log index from, then holds the
// last beat of the next one.
task automatic rebuild_hold_next_read(input logic [39:0] address, input int unsigned from);
  int first = -1;
  `JOINS_WAIT(defect_reads_of(address, from) > 0, 200_000, "read of the entry")
  for (int i = from; i < dram.read_log.size(); i++) begin
    if (dram.read_log[i].addr == address) begin
      first = i;
      break;
    end
  end
  if (first < 0) return;
  `JOINS_WAIT(dram.read_log[first].last_cycle >= 0, 200_000, "last beat of the read")
  dram.hold_last[address] = 1'b1;
endtask

// The entry in DRAM after a rebuild: valid, a good CRC-16, the job's key, next scan column 1, no
// overflow, and exactly the wrong cells of the page as new slots.
task automatic rebuild_expect_rebuilt(input logic [29:0] key, input int unsigned position[$],
                                      input string what);
  entry_beats_t  held;
  defect_entry_t entry;
  dram.peek_entry(model.key_entry_address(key), held);
  entry = decode_entry(held);
  if (check_entry(held) != ENTRY_OK || !entry.valid || entry.key != key)
    tb_error($sformatf(
             "%s: DRAM holds %s crc 0x%04h, %s",
             what,
             learn_describe(
                 entry
             ),
             held[0][127:112],
             check_entry(
                 held
             ).name()
             ));
  if (entry.count != position.size() || entry.overflow != 0 || entry.next_column != 1)
    tb_error($sformatf(
             "%s: %0d slots overflow %0d next column %0d, expected the job's %0d slots alone",
             what,
             entry.count,
             entry.overflow,
             entry.next_column,
             position.size()
             ));
  foreach (position[i])
    learn_expect_slot(entry, position[i], !learn_data_bit(key, position[i]), 1, 0, what);
  learn_expect_dram(key);
endtask

// The entry in DRAM is exactly the one the test placed.
task automatic rebuild_expect_untouched(input logic [29:0] key, input entry_beats_t placed,
                                        input string what);
  entry_beats_t held;
  dram.peek_entry(model.key_entry_address(key), held);
  foreach (held[b]) begin
    if (held[b] != placed[b]) begin
      tb_error($sformatf(
               "%s: DRAM beat %0d is 0x%032h, the test placed 0x%032h", what, b, held[b], placed[b]
               ));
      break;
    end
  end
  learn_expect_dram(key);
endtask

// A mask-step job after the learner is done, whose 3-bit decode fails at one iteration, so that
// it decodes with the mask of the entry.
task automatic rebuild_mask_step(input logic [29:0] key, input string what);
  int index;
  reg_write_ok(ADDR_ITER_LIMITS, learn_limits(1'b1));
  learn_submit(key, STEP_SOFT3, STEP_MASK, 1'b0, index);
  learn_wait_idle();
  joins_expect_masked(index, what);
  joins_expect(index, STATUS_OK, 1'b1, 1'b0, 1'b0, what);
  reg_write_ok(ADDR_ITER_LIMITS, learn_limits());
endtask

// A flipped bit for a beat, never the valid bit of the header, which would make the entry absent.
function automatic logic [127:0] rebuild_flip(int unsigned beat);
  int unsigned index;
  do index = $urandom_range(127); while (beat == 0 && index == 31);
  return 128'(1) << index;
endfunction

// TESTS

// An entry corrupted in DRAM, by its CRC-16 and by each form check, is rebuilt by a learning job
// on its codeword. In odd rounds the learner joins the prefetch's fill, in even rounds it may
// fetch the entry itself.
task automatic test_rebuild_corrupt_entry();
  logic [29:0]  key;
  logic [39:0]  address;
  int unsigned  position[$];
  int           index;
  int unsigned  from;
  int unsigned  reads;
  entry_beats_t beats;
  rebuild_setup();
  for (int round = 0; round <= REBUILD_COLUMN + 2; round++) begin
    rebuild_damage_e kind = rebuild_damage_e'(round % (REBUILD_COLUMN + 1));
    bit joined = round % 2;
    key = rebuild_fresh_key();
    address = model.key_entry_address(key);
    learn_page(key, 70 + round, REBUILD_STUCK, 0, position);
    rebuild_put_damaged(key, position, kind, beats);
    from = dram.read_log.size();
    if (joined) dram.hold_last[address] = 1'b1;
    learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
    if (joined) rebuild_join_first_fetch(address, index);
    learn_wait_idle();

    learn_expect_job(index, STATUS_OK, 1'b1, {"rebuild of ", kind.name()});
    if (model.jobs[index].learn_path != LEARN_REBUILD)
      tb_error($sformatf("round %0d: the model predicts no rebuild", round));
    defect_expect_stat(STAT_DEFECT_REBUILDS, round + 1);
    reads = defect_reads_of(address, from);
    if (joined ? reads != 2 : reads < 2 || reads > 3)
      tb_error($sformatf("%s: %0d DRAM reads of the entry", kind.name(), reads));
    rebuild_expect_rebuilt(key, position, {"rebuilt after ", kind.name()});
    check_stats();

    // the rebuilt line is cached, and its promoted slots mask the page
    from = dram.read_log.size();
    rebuild_mask_step(key, {"mask step after a rebuild of ", kind.name()});
    if (defect_reads_of(address, from) != 0) tb_error("the mask step read the rebuilt entry again");
  end

  // A rebuild whose job gives no evidence writes an entry with no slot. No table entry reaches a
  // RELIABILITY of 15, so a job whose latest read is soft finds no evidence.
  key = rebuild_fresh_key();
  address = model.key_entry_address(key);
  learn_page(key, 95, REBUILD_STUCK, 0, position);
  rebuild_put_damaged(key, position, REBUILD_FLIP_SLOT, beats);
  position.delete();
  learn_set_cfg(15, 1, 8);
  learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
  learn_wait_idle();
  learn_set_cfg(4, 1, 8);
  learn_expect_job(index, STATUS_OK, 1'b1, "rebuild without evidence");
  if (model.jobs[index].learn_result.evidence_count != 0)
    tb_error($sformatf(
             "the noisy page gave %0d positions of evidence, the round needs none",
             model.jobs[index].learn_result.evidence_count
             ));
  defect_expect_stat(STAT_DEFECT_REBUILDS, REBUILD_COLUMN + 4);
  rebuild_expect_rebuilt(key, position, "rebuild without evidence");
  learn_submit(key, STEP_MASK, STEP_MASK, 1'b0, index);
  learn_wait_idle();
  if (model.jobs[index].cpl.flags.mask_applied || model.jobs[index].cpl.flags.defect_bad)
    tb_error($sformatf("mask job on an entry with no slot ends 0x%08h", model.jobs[index].cpl));
  flow_finish();
endtask

// A single bad beat on a fill of a good entry rebuilds nothing: a flipped bit and an error
// response, on a fill the learner joined and on a fill a mask lookup joined. An error response on
// the second fetch of a corrupted entry abandons the run too, and a later run rebuilds.
task automatic test_rebuild_bad_beat_no_rebuild();
  logic [29:0]  key;
  logic [39:0]  address;
  int unsigned  position[$];
  int           index;
  int unsigned  from;
  int           fault;
  int unsigned  beat;
  entry_beats_t beats;
  entry_beats_t held;
  string        what;
  logic [31:0]  bad_before;
  rebuild_setup();
  for (int round = 0; round < 8; round++) begin
    bit slverr = round % 2;
    bit learner = (round % 4) < 2;
    key = rebuild_fresh_key();
    address = model.key_entry_address(key);
    learn_page(key, 80 + round, REBUILD_STUCK, 0, position);
    beats = learn_encode(joins_almost_promoted(key, position, 1));
    learn_dram_put(key, beats);
    beat = (round < 4) ? round * 5 % ENTRY_BEATS : $urandom_range(ENTRY_BEATS - 1);
    what = $sformatf(
        "%s on beat %0d of a fill %s", slverr ? "SLVERR" : "a flipped bit", beat,
        learner ? "the learner joined" : "a mask lookup joined");
    from = dram.read_log.size();
    reg_read_ok(stat_register(STAT_DEFECT_BAD), bad_before);
    fault = dram.add_beat_fault(address, 0, beat, slverr ? '0 : rebuild_flip(beat), slverr);
    dram.hold_last[address] = 1'b1;
    if (learner) begin
      model.plan_learner_fetches(address, slverr ? FETCH_SLVERR : FETCH_FLIP);
      learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
      rebuild_join_first_fetch(address, index);
    end else begin
      model.plan_lookup_view(address, VIEW_BAD_FILL);
      learn_submit(key, STEP_MASK, STEP_MASK, 1'b0, index);
      `JOINS_WAIT(model.jobs[index].slot >= 0, 100_000, "slot for the mask job")
      `JOINS_WAIT(joins_lookup_at[model.jobs[index].slot] > model.jobs[index].submit_cycle, 100_000,
                  "lookup of the mask job")
      wait_cycles(50);
      dram.hold_last.delete(address);
    end
    learn_wait_idle();

    if (!dram.beat_fault_hit(fault)) tb_error({what, ": the fault reached no read"});
    if (learner) begin
      learn_expect_job(index, STATUS_OK, !slverr, what);
      if (defect_reads_of(address, from) != (slverr ? 1 : 2))
        tb_error($sformatf("%s: %0d DRAM reads", what, defect_reads_of(address, from)));
    end else begin
      joins_expect(index, STATUS_OK, 1'b0, 1'b1, 1'b0, what);
    end
    defect_expect_stat(STAT_DEFECT_REBUILDS, 0);
    defect_expect_stat(STAT_DEFECT_BAD, bad_before + 1);
    if (learner && !slverr) begin
      dram.peek_entry(address, held);
      foreach (position[i])
      learn_expect_slot(decode_entry(held), position[i], !learn_data_bit(key, position[i]), 2, 0, {
                        what, ", the good entry updated"});
      learn_expect_dram(key);
    end else begin
      rebuild_expect_untouched(key, beats, what);
    end
    check_stats();
    rebuild_mask_step(key, {"mask step after ", what});
  end

  // an error response on the second fetch of a corrupted entry
  key = rebuild_fresh_key();
  address = model.key_entry_address(key);
  learn_page(key, 90, REBUILD_STUCK, 0, position);
  rebuild_put_damaged(key, position, REBUILD_FLIP_SLOT, beats);
  from = dram.read_log.size();
  fault = dram.add_beat_fault(address, 1, ENTRY_BEATS - 1, '0, 1'b1);
  model.plan_learner_fetches(address, FETCH_CLEAN, FETCH_SLVERR);
  dram.hold_last[address] = 1'b1;
  learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
  rebuild_join_first_fetch(address, index);
  learn_wait_idle();
  if (!dram.beat_fault_hit(fault)) tb_error("the error response reached no second fetch");
  learn_expect_job(index, STATUS_OK, 1'b0, "error response on the second fetch");
  if (defect_reads_of(address, from) != 2)
    tb_error($sformatf(
             "%0d DRAM reads around an error on the second fetch", defect_reads_of(address, from)));
  defect_expect_stat(STAT_DEFECT_REBUILDS, 0);
  rebuild_expect_untouched(key, beats, "error response on the second fetch");

  // the next run fetches clean and rebuilds
  learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
  learn_wait_idle();
  learn_expect_job(index, STATUS_OK, 1'b1, "run after the error response");
  defect_expect_stat(STAT_DEFECT_REBUILDS, 1);
  rebuild_expect_rebuilt(key, position, "run after the error response");
  rebuild_mask_step(key, "mask step after the rebuild");
  flow_finish();
endtask

// A corrupted entry whose header key is wrong as well: the key field itself damaged, and the
// damaged entry of another key that shares the address. Either way the learner rebuilds the entry
// for its own key, and the other key then has no entry.
task automatic test_rebuild_wrong_key();
  logic [29:0]   key;
  logic [29:0]   other;
  logic [39:0]   address;
  int unsigned   position[$];
  int unsigned   unused[$];
  int            index;
  entry_beats_t  beats;
  rebuild_setup();
  defect_config(DEFECT_TEST_BASE, 4);
  for (int round = 0; round < 4; round++) begin
    bit shared = round % 2;
    string what = shared ? "damaged entry of a key sharing the address" : "damaged key field";
    key = rebuild_fresh_key();
    address = model.key_entry_address(key);
    do other = 30'($urandom); while (other == key || model.key_entry_address(other) != address);
    learn_page(key, 100 + round, REBUILD_STUCK, 0, position);
    learn_page(other, 110 + round, REBUILD_STUCK, 0, unused);
    if (shared) begin
      learn_dram_put(key, learn_encode(rebuild_old_entry(other, unused)));
      rebuild_flip_stored(key, $urandom_range(ENTRY_BEATS - 1, 1), 128'(1) << $urandom_range(127),
                          beats);
    end else begin
      learn_dram_put(key, learn_encode(rebuild_old_entry(key, position)));
      rebuild_flip_stored(key, 0, 128'(1) << $urandom_range(29), beats);
    end
    if (check_entry(beats) == ENTRY_OK || beats[0][29:0] == key)
      tb_error($sformatf("%s: the entry passes or holds the job's key", what));

    learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
    learn_wait_idle();
    learn_expect_job(index, STATUS_OK, 1'b1, what);
    defect_expect_stat(STAT_DEFECT_REBUILDS, round + 1);
    rebuild_expect_rebuilt(key, position, what);
    check_stats();

    // the rebuilt entry is the job's key's alone
    rebuild_mask_step(key, {"mask step of the rebuilt key, ", what});
    learn_submit(other, STEP_MASK, STEP_MASK, 1'b0, index);
    learn_wait_idle();
    joins_expect(index, STATUS_OK, 1'b0, 1'b0, 1'b0, {"mask step of the other key, ", what});
  end
  flow_finish();
endtask

// A rebuild meets lookups and prefetches of its key from other slots. Each mask job sends a
// prefetch and then a lookup. One job comes while the learner's second fetch is held at its last
// beat and joins it, or comes just after that fetch has ended, before the commit. Another comes
// while the rebuilt entry's write response is held. The last round answers the write with an
// error. The cache checker's line_unique assertion watches that the key never sits in two ways.
task automatic test_rebuild_meets_lookup_prefetch();
  logic [29:0]  key;
  logic [39:0]  address;
  int unsigned  position[$];
  int           learner;
  int           early;
  int           late;
  int           after;
  int           second;
  int unsigned  from;
  int unsigned  placed = 0;
  longint       offset;
  entry_beats_t beats;
  rebuild_setup();
  for (int round = 0; round < 4; round++) begin
    bit during_fetch = round % 2 == 0;
    bit failing = round == 3;
    string phase = during_fetch ? "during the second fetch" : "after the second fetch";
    key = rebuild_fresh_key();
    address = model.key_entry_address(key);
    learn_page(key, 120 + round, REBUILD_STUCK, 0, position);
    rebuild_put_damaged(key, position, rebuild_damage_e'(round), beats);
    if (failing) begin
      dram.write_errors[address] = 1'b1;
      model.dram_write_errors[address] = 1'b1;
    end
    from = dram.read_log.size();

    // the learner joins the prefetch's fill, and its second fetch is held at its last beat
    dram.hold_last[address] = 1'b1;
    learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, learner);
    rebuild_join_first_fetch(address, learner);
    rebuild_hold_next_read(address, from);
    `JOINS_WAIT(defect_reads_of(address, from) == 2 && dram.last_beat_waiting(address), 200_000,
                "second fetch at its last beat")
    for (int i = from; i < dram.read_log.size(); i++)
    if (dram.read_log[i].addr == address) second = i;

    if (during_fetch) begin
      model.plan_lookup_view(address, VIEW_BAD_FILL);
      learn_submit(key, STEP_MASK, STEP_MASK, 1'b0, early);
      `JOINS_WAIT(model.jobs[early].slot >= 0, 100_000, "slot for the early lookup")
      `JOINS_WAIT(joins_lookup_at[model.jobs[early].slot] > model.jobs[early].submit_cycle,
                  100_000, "lookup during the second fetch")
      wait_cycles(200);
      if (model.jobs[early].state == JOB_DONE) tb_error("a lookup of a held fill ended");
    end
    dram.hold_responses = 1'b1;
    dram.hold_last.delete(address);
    if (!during_fetch) begin
      `JOINS_WAIT(dram.read_log[second].last_cycle >= 0, 100_000, "last beat of the second fetch")
      model.plan_lookup_view(address, failing ? VIEW_TABLE : VIEW_LEARNED);
      learn_submit(key, STEP_MASK, STEP_MASK, 1'b0, early);
      `JOINS_WAIT(model.jobs[early].slot >= 0, 100_000, "slot for the early lookup")
      `JOINS_WAIT(joins_lookup_at[model.jobs[early].slot] > model.jobs[early].submit_cycle,
                  100_000, "lookup after the second fetch")
      offset = joins_lookup_at[model.jobs[early].slot] - dram.read_log[second].last_cycle;
      $display("rebuild meets lookup: lookup %0d cycles after the last beat of the second fetch",
               offset);
      if (offset <= 4 || joins_commit_start_at > dram.read_log[second].last_cycle &&
          joins_commit_start_at <= joins_lookup_at[model.jobs[early].slot])
        tb_error("the lookup did not land between the end of the second fetch and the commit");
      else placed++;
    end

    // the write response is held while another job looks the key up
    `JOINS_WAIT(dram.response_waiting(), 400_000, "write-back of the rebuilt entry")
    model.plan_lookup_view(address, failing ? VIEW_TABLE : VIEW_LEARNED);
    learn_submit(key, STEP_MASK, STEP_MASK, 1'b0, late);
    `JOINS_WAIT(model.jobs[late].slot >= 0, 100_000, "slot for the late lookup")
    `JOINS_WAIT(joins_lookup_at[model.jobs[late].slot] > model.jobs[late].submit_cycle, 100_000,
                "lookup during the write-back")
    wait_cycles(300);
    if (model.jobs[late].state == JOB_DONE || model.jobs[early].state == JOB_DONE && !during_fetch)
      tb_error("a lookup of the rebuilt entry ended before its write response");
    if (defect_reads_of(address, from) != 2)
      tb_error($sformatf(
               "%0d reads of the entry before the write response", defect_reads_of(address, from)));
    dram.hold_responses = 1'b0;
    learn_wait_idle();

    learn_expect_job(learner, STATUS_OK, !failing, {"rebuilding job, lookup ", phase});
    joins_expect(early, STATUS_OK, !during_fetch && !failing, during_fetch || failing, 1'b0, {
                 "lookup ", phase});
    joins_expect(late, STATUS_OK, !failing, failing, 1'b0, "lookup during the write-back");
    if (defect_reads_of(address, from) != 2 + failing)
      tb_error($sformatf(
               "%0d reads of the entry, expected %0d", defect_reads_of(address, from), 2 + failing
               ));
    defect_expect_stat(STAT_DEFECT_REBUILDS, round + 1);
    if (failing) rebuild_expect_untouched(key, beats, "rebuild whose write failed");
    else rebuild_expect_rebuilt(key, position, {"rebuild met by lookups ", phase});
    check_stats();

    // a later lookup hits the rebuilt line, a later learning job updates it
    if (!failing) begin
      learn_submit(key, STEP_MASK, STEP_MASK, 1'b0, after);
      learn_wait_idle();
      joins_expect(after, STATUS_OK, 1'b1, 1'b0, 1'b0, "lookup after the rebuild");
      if (defect_reads_of(address, from) != 2) tb_error("the rebuilt entry was read from DRAM");
    end else begin
      dram.write_errors.delete(address);
      model.dram_write_errors.delete(address);
    end
    learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, after);
    learn_wait_idle();
    learn_expect_job(after, STATUS_OK, 1'b1, "learning job after the rebuild");
    defect_expect_stat(STAT_DEFECT_REBUILDS, round + 1 + failing);
    if (!failing)
      learn_expect_slot(learn_image(key), position[0], !learn_data_bit(key, position[0]), 2, 0,
                        "update of the rebuilt entry");
    learn_expect_dram(key);
  end
  if (placed == 0) tb_error("no lookup came between the second fetch and the commit");
  flow_finish();
endtask

`BS_TEST("rebuild_corrupt_entry", test_rebuild_corrupt_entry)
`BS_TEST("rebuild_bad_beat_no_rebuild", test_rebuild_bad_beat_no_rebuild)
`BS_TEST("rebuild_wrong_key", test_rebuild_wrong_key)
`BS_TEST("rebuild_meets_lookup_prefetch", test_rebuild_meets_lookup_prefetch)
