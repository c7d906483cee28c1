// WRITE-BACK SCOREBOARD
int unsigned learn_writes_seen = 0;

always @(posedge clk) begin
  if (model != null) begin
    while (learn_writes_seen < dram.write_log.size()) begin
      model.observe_entry_write(dram.write_log[learn_writes_seen].addr,
                                dram.write_log[learn_writes_seen].data,
                                dram.write_log[learn_writes_seen].resp != 2'b00);
      learn_writes_seen++;
    end
  end
end

// DEFECT TABLE
// Places an entry in DRAM behind the block's back, as firmware would at power-up.
task automatic learn_dram_put(input logic [29:0] key, input entry_beats_t beats);
  logic [39:0] address = model.key_entry_address(key);
  dram.preload_entry(address, beats);
  model.preload_entry(address, beats);
endtask

// The entry the learner leaves once every stuck cell of a page is promoted.
task automatic learn_preload_promoted(input logic [29:0] key, input int unsigned position[$],
                                      input int unsigned level[$], input page_type_e page_type);
  bit           stuck[$];
  defect_entry_t entry;
  foreach (level[i]) stuck.push_back(flash.level_bit(level[i], page_type, 3));
  entry = learn_promoted_entry(key, position, stuck, model.promote_level());
  learn_dram_put(key, learn_encode(entry));
endtask

// HELPERS
localparam int unsigned LEARN_WORN_RBER = 22000;  // near the 3-bit limit of the simple channel
localparam logic [31:0] LEARN_LIMITS = 32'h1414_1401;  // a hard decode fails at one iteration

int unsigned learn_serial_base = 0;

// With +LEARN_SOFT3 the learning jobs fail their 2-bit decode too, so their latest read is 3-bit.
function automatic bit learn_soft3();
  return $test$plusargs("LEARN_SOFT3");
endfunction

function automatic logic [31:0] learn_limits(bit mask_phase = 1'b0);
  logic [31:0] limits = mask_phase ? 32'h1401_1401 : LEARN_LIMITS;
  if (learn_soft3()) limits[13:8] = 6'd1;
  return limits;
endfunction

task automatic learn_setup(input bit popping = 1'b1);
  flow_setup(popping);
  flash.channel = CHANNEL_SIMPLE;
  reg_write_ok(ADDR_ITER_LIMITS, learn_limits());
  learn_serial_base = model.jobs.size();
endtask

task automatic learn_set_cfg(input int unsigned reliability, input int unsigned promote,
                             input int unsigned age_limit);
  reg_write_ok(ADDR_LEARN_CFG, {12'h0, 4'(age_limit), 4'h0, 4'(promote), 4'h0, 4'(reliability)});
endtask

// A clean page with stuck cells, so that evidence comes from the stuck cells alone.
task automatic learn_page(input logic [29:0] key, input int source, input int unsigned wrong,
                          input int unsigned matching, output int unsigned position[$],
                          input int unsigned column_low = 0,
                          input int unsigned column_high = NUM_COLS - 1);
  int unsigned word = source % pool_size;
  bit          taken[int unsigned];
  flash.set_page(key, word, 0, 0);
  position.delete();
  while (position.size() < wrong + matching) begin
    int unsigned candidate = $urandom_range(Z * column_high + Z - 1, Z * column_low);
    bit          data = flash.pool[word*NUM_COLS+candidate/Z][candidate%Z];
    bit          is_wrong = position.size() < wrong;
    if (taken.exists(candidate)) continue;
    taken[candidate] = 1'b1;
    position.push_back(candidate);
    flash.add_stuck(key, candidate, is_wrong ? !data : data);
  end
endtask

// Waits for the block to go idle and, when it does not, prints what the ports can tell of the
// learner's progress.
task automatic learn_wait_idle();
  logic [31:0] status;
  logic [31:0] hits;
  logic [31:0] misses;
  wait_idle();
  reg_read_ok(ADDR_STATUS, status);
  if (!status[2]) return;
  reg_read_ok(ADDR_STAT + 16'(4 * STAT_DEFECT_HITS), hits);
  reg_read_ok(ADDR_STAT + 16'(4 * STAT_DEFECT_MISSES), misses);
  $display(
      "%0t still busy: STATUS 0x%08h, DEFECT_HITS %0d, DEFECT_MISSES %0d, %0d DRAM reads, %0d writes, %0d learner runs in the model",
      $time, status, hits, misses, dram.read_log.size(), dram.write_log.size(), model.learn_runs);
endtask

// Submits a job with its learn enable and returns its index in the model's job list.
task automatic learn_submit(input logic [29:0] key, input step_e first_step, input step_e last_step,
                            input bit learn, output int index,
                            input page_type_e page_type = PAGE_LOWER);
  logic err;
  if (learn_soft3() && last_step == STEP_SOFT2) last_step = STEP_SOFT3;
  while (model.queued.size() >= JOB_QUEUE_DEPTH - 1) @(posedge clk);
  index = model.jobs.size();
  submit_job(flow_new_tag(), key, page_type, first_step, last_step, learn, err);
  if (err !== 1'b0) tb_error("JOB_SUBMIT refused");
  if (model.jobs.size() != index + 1) tb_error("the model did not see the submit");
endtask

// The entry of a key as the model predicts it, write-backs still in flight included.
function automatic defect_entry_t learn_image(logic [29:0] key);
  return decode_entry(model.entry_as_learned(model.key_entry_address(key)));
endfunction

function automatic int learn_find(defect_entry_t entry, int unsigned position);
  for (int s = 0; s < int'(entry.count); s++) if (entry.slots[s].position == position) return s;
  return -1;
endfunction

task automatic learn_expect_job(input int index, input status_e status, input bit learned,
                                input string what);
  bs_ref_job job = model.jobs[index];
  if (job.state != JOB_DONE || job.status != status || job.cpl.flags.learned != learned)
    tb_error($sformatf(
             "%s: %s ended %s learned %0d, expected %s learned %0d",
             what,
             job.describe(),
             job.status.name(),
             job.cpl.flags.learned,
             status.name(),
             learned
             ));
endtask

// The DRAM holds what the model holds, once the block is idle.
task automatic learn_expect_dram(input logic [29:0] key);
  entry_beats_t held;
  entry_beats_t wanted;
  logic [39:0]  address = model.key_entry_address(key);
  dram.peek_entry(address, held);
  model.image_entry(address, wanted);
  foreach (held[b]) begin
    if (held[b] != wanted[b]) begin
      tb_error($sformatf(
               "DRAM entry of key 0x%08h beat %0d is 0x%032h, expected 0x%032h",
               key,
               b,
               held[b],
               wanted[b]
               ));
      break;
    end
  end
endtask

// Preloads an entry into DRAM and the model alike.
task automatic learn_preload(input defect_entry_t entry);
  learn_dram_put(entry.key, learn_encode(entry));
endtask

function automatic defect_slot_t learn_slot(int unsigned position, bit stuck, int unsigned count,
                                            int unsigned age);
  defect_slot_t slot;
  slot.position = 16'(position);
  slot.stuck = stuck;
  slot.hits = count;
  slot.age = age;
  return slot;
endfunction

// Fills an entry from slots given in any order.
function automatic defect_entry_t learn_entry_of(logic [29:0] key, defect_slot_t slots[$],
                                                 int unsigned next_column = 0,
                                                 int unsigned overflow = 0);
  defect_entry_t entry = empty_entry(key);
  learn_sort_positions(slots);
  entry.next_column = next_column;
  entry.overflow = overflow;
  foreach (slots[i])
  add_slot(entry, slots[i].position, slots[i].stuck, slots[i].hits, slots[i].age);
  return entry;
endfunction

function automatic bit learn_data_bit(logic [29:0] key, int unsigned position);
  int unsigned word = flash.media[key].source % pool_size;
  return flash.pool[word*NUM_COLS+position/Z][position%Z];
endfunction

task automatic learn_drop_stuck(input logic [29:0] key);
  for (int i = flash.stuck.size() - 1; i >= 0; i--)
    if (flash.stuck[i].key == key) flash.stuck.delete(i);
endtask

task automatic learn_expect_slot(input defect_entry_t entry, input int unsigned position,
                                 input bit stuck, input int unsigned count, input int unsigned age,
                                 input string what);
  int s = learn_find(entry, position);
  if (s < 0) begin
    tb_error($sformatf("%s: no slot at position %0d", what, position));
    return;
  end
  if (entry.slots[s].stuck != stuck || entry.slots[s].hits != count || entry.slots[s].age != age)
    tb_error($sformatf(
             "%s: %s, expected stuck %0d count %0d age %0d",
             what,
             learn_slot_text(
                 entry.slots[s]
             ),
             stuck,
             count,
             age
             ));
endtask

task automatic learn_expect_absent(input defect_entry_t entry, input int unsigned position,
                                   input string what);
  if (learn_find(entry, position) >= 0)
    tb_error($sformatf("%s: position %0d holds a slot", what, position));
endtask

// TESTS

// Stuck cells promoted after PROMOTE retried jobs on one page, then masked on its next read.
task automatic test_learn_promote();
  logic [29:0]  key;
  int unsigned  position[$];
  int           index;
  int unsigned  promote;
  defect_entry_t entry;
  learn_setup();
  for (int round = 0; round < 2; round++) begin
    promote = (round == 0) ? 3 : 5;
    learn_set_cfg(4, promote, 8);
    key = flow_new_key();
    learn_page(key, round + 2, 6, 0, position);
    for (int n = 1; n <= int'(promote); n++) begin
      learn_submit(key, STEP_HARD, (n % 2) ? STEP_SOFT2 : STEP_SOFT3, 1'b1, index);
      learn_wait_idle();
      learn_expect_job(index, STATUS_OK, 1'b1, "learning job");
      entry = learn_image(key);
      if (entry.count != position.size() || entry.next_column != n)
        tb_error($sformatf("after job %0d the entry is %s", n, learn_describe(entry)));
      foreach (position[i])
      learn_expect_slot(entry, position[i], !learn_data_bit(key, position[i]), n, 0, "promotion");
      learn_expect_dram(key);
    end

    // the next read of the page fails unmasked and decodes masked
    reg_write_ok(ADDR_ITER_LIMITS, learn_limits(1'b1));
    learn_submit(key, STEP_SOFT3, STEP_MASK, 1'b0, index);
    learn_wait_idle();
    if (model.jobs[index].cpl.step != STEP_MASK || !model.jobs[index].cpl.flags.mask_applied ||
        model.jobs[index].status != STATUS_OK)
      tb_error($sformatf("masked job ends 0x%08h", model.jobs[index].cpl));
    reg_write_ok(ADDR_ITER_LIMITS, learn_limits());
  end
  flow_finish();
endtask

// A stuck cell that reads the written value is never evidence, and a slot on it only ages.
task automatic test_learn_matching();
  logic [29:0]  key;
  int unsigned  position[$];
  int           index;
  defect_slot_t slots[$];
  defect_entry_t entry;
  learn_setup();
  learn_set_cfg(4, 3, 8);
  key = flow_new_key();
  learn_page(key, 5, 2, 6, position);
  slots.push_back(learn_slot(position[2], learn_data_bit(key, position[2]), 2, 0));
  slots.push_back(learn_slot(position[3], learn_data_bit(key, position[3]), 6, 4));
  learn_preload(learn_entry_of(key, slots, 17));
  for (int n = 1; n <= 4; n++) begin
    learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
    learn_wait_idle();
    learn_expect_job(index, STATUS_OK, 1'b1, "learning job");
    entry = learn_image(key);
    if (entry.count != 4) tb_error($sformatf("job %0d leaves %s", n, learn_describe(entry)));
    learn_expect_slot(entry, position[0], !learn_data_bit(key, position[0]), n, 0, "wrong cell");
    learn_expect_slot(entry, position[1], !learn_data_bit(key, position[1]), n, 0, "wrong cell");
    learn_expect_slot(entry, position[2], learn_data_bit(key, position[2]), 2, n, "aged slot");
    learn_expect_slot(entry, position[3], learn_data_bit(key, position[3]), 6, 4, "promoted slot");
    for (int i = 4; i < position.size(); i++)
    learn_expect_absent(entry, position[i], "matching cell");
  end
  learn_expect_dram(key);
  flow_finish();
endtask

// Evidence against a slot's stuck value restarts it, promoted or not.
task automatic test_learn_opposite();
  logic [29:0]  key;
  int unsigned  position[$];
  int           index;
  defect_slot_t slots[$];
  defect_entry_t entry;
  bit           data[3];
  learn_setup();
  learn_set_cfg(4, 3, 8);
  key = flow_new_key();
  learn_page(key, 7, 3, 0, position);
  foreach (data[i]) data[i] = learn_data_bit(key, position[i]);
  slots.push_back(learn_slot(position[0], data[0], 2, 1));
  slots.push_back(learn_slot(position[1], data[1], 9, 0));
  slots.push_back(learn_slot(position[2], !data[2], 1, 5));
  learn_preload(learn_entry_of(key, slots, 143));
  learn_submit(key, STEP_HARD, STEP_SOFT3, 1'b1, index);
  learn_wait_idle();
  learn_expect_job(index, STATUS_OK, 1'b1, "learning job");
  entry = learn_image(key);
  learn_expect_slot(entry, position[0], !data[0], 1, 0, "unpromoted, opposite");
  learn_expect_slot(entry, position[1], !data[1], 1, 0, "promoted, opposite");
  learn_expect_slot(entry, position[2], !data[2], 2, 0, "same direction");
  if (entry.next_column != 0)
    tb_error($sformatf("next scan column %0d after 143", entry.next_column));
  learn_expect_dram(key);
  flow_finish();
endtask

// Unpromoted slots without evidence age by one a job and are dropped at AGE_LIMIT.
task automatic test_learn_ageing();
  logic [29:0]  key;
  int unsigned  position[$];
  int           index;
  defect_slot_t slots[$];
  defect_entry_t entry;
  int unsigned  quiet[6];
  learn_setup();
  learn_set_cfg(4, 4, 3);
  key = flow_new_key();
  learn_page(key, 9, 1, 0, position);
  foreach (quiet[i]) quiet[i] = 1000 + 5000 * i + i;
  slots.push_back(learn_slot(quiet[0], 1, 1, 0));
  slots.push_back(learn_slot(quiet[1], 0, 2, 1));
  slots.push_back(learn_slot(quiet[2], 1, 3, 2));
  slots.push_back(learn_slot(quiet[3], 0, 4, 0));
  slots.push_back(learn_slot(quiet[4], 1, 15, 14));
  slots.push_back(learn_slot(quiet[5], 0, 3, 15));
  learn_preload(learn_entry_of(key, slots, 40, 16'hFFFE));
  for (int n = 1; n <= 3; n++) begin
    learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
    learn_wait_idle();
    learn_expect_job(index, STATUS_OK, 1'b1, "learning job");
    entry = learn_image(key);
    if (n < 3) learn_expect_slot(entry, quiet[0], 1, 1, n, "age from 0");
    else learn_expect_absent(entry, quiet[0], "age from 0 at the limit");
    if (n < 2) learn_expect_slot(entry, quiet[1], 0, 2, 1 + n, "age from 1");
    else learn_expect_absent(entry, quiet[1], "age from 1 at the limit");
    learn_expect_absent(entry, quiet[2], "age from 2 at the limit");
    learn_expect_absent(entry, quiet[5], "age 15");
    learn_expect_slot(entry, quiet[3], 0, 4, 0, "promoted, no evidence");
    learn_expect_slot(entry, quiet[4], 1, 15, 14, "promoted, no evidence");
    learn_expect_slot(entry, position[0], !learn_data_bit(key, position[0]), n, 0, "wrong cell");
    if (entry.overflow != 16'hFFFE) tb_error("slots aged out counted as overflow");
  end
  learn_expect_dram(key);
  flow_finish();
endtask

// A full list meets 64 new positions: scan order from c0, survivor order and overflow count.
task automatic test_learn_capacity();
  logic [29:0]  key;
  int unsigned  position[$];
  int           index;
  defect_slot_t slots[$];
  defect_entry_t entry;
  int unsigned  kept;
  learn_setup();
  learn_set_cfg(4, 3, 8);
  key = flow_new_key();
  learn_page(key, 11, 90, 0, position);

  // old slots on quiet cells: 20 promoted, 10 at count 2, 34 at count 1
  for (int i = 0; i < int'(ENTRY_SLOTS); i++) begin
    int unsigned spot;
    do
    spot = $urandom_range(CODE_BITS - 1);
    while (learn_find(
        learn_entry_of(key, slots), spot
    ) >= 0 || spot inside {position});
    slots.push_back(learn_slot(
                    spot, 1'($urandom), (i < 20) ? 3 + i % 13 : (i < 30) ? 2 : 1, $urandom_range(6)
                    ));
  end
  learn_preload(learn_entry_of(key, slots, 100, 16'hFFC0 + 20));
  learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
  learn_wait_idle();
  learn_expect_job(index, STATUS_OK, 1'b1, "learning job");
  entry = learn_image(key);
  if (entry.count != ENTRY_SLOTS || entry.overflow != 16'hFFFF || entry.next_column != 101)
    tb_error($sformatf("full entry after one job: %s", learn_describe(entry)));
  if (model.jobs[index].learn_result.added != ENTRY_SLOTS ||
      model.jobs[index].learn_result.dropped_overflow != ENTRY_SLOTS)
    tb_error($sformatf(
             "%0d positions added and %0d dropped, expected 64 and 64",
             model.jobs[index].learn_result.added,
             model.jobs[index].learn_result.dropped_overflow
             ));
  kept = 0;
  foreach (slots[i]) if (slots[i].hits >= 2 && learn_find(entry, slots[i].position) >= 0) kept++;
  if (kept != 30) tb_error($sformatf("%0d of the 30 slots counted 2 or more survived", kept));
  learn_expect_dram(key);

  // a second job starts from the new scan column, and the count stays saturated
  learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
  learn_wait_idle();
  entry = learn_image(key);
  if (entry.overflow != 16'hFFFF || entry.next_column != 102)
    tb_error($sformatf("second job leaves %s", learn_describe(entry)));
  learn_expect_dram(key);
  flow_finish();
endtask

// Stuck cells against the data at fixed positions, one in each of count block columns spread
// over column_low to column_high, with the lanes shifted by phase. The pattern does not depend on
// the simulator's random stream, so a job that decodes in one simulator decodes in every one.
task automatic learn_page_spread(input logic [29:0] key, input int source, input int unsigned count,
                                 input int unsigned phase, output int unsigned position[$],
                                 input int unsigned column_low = 0,
                                 input int unsigned column_high = NUM_COLS - 1);
  int unsigned word = source % pool_size;
  int unsigned span = column_high - column_low + 1;
  flash.set_page(key, word, 0, 0);
  position.delete();
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned column = column_low + (i * span) / count;
    int unsigned lane = (97 * i + 53 * phase + 11) % Z;
    int unsigned spot = Z * column + lane;
    position.push_back(spot);
    flash.add_stuck(key, spot, !flash.pool[word*NUM_COLS+column][lane]);
  end
endtask

// DR5: consistent errors give more than 64 new positions a job. Cells stuck in the parity
// columns are taken only once the scan column has come round, and then promoted. The 90 errors
// of the information columns move to new lanes every job, so that only the parity cells repeat.
task automatic test_learn_parity_columns();
  logic [29:0]  key;
  logic [29:0]  first_key;
  logic [29:0]  second_key;
  int unsigned  parity[$];
  int unsigned  transient[$];
  int           index;
  defect_entry_t entry;
  learn_setup();
  learn_set_cfg(4, 3, 2);
  first_key = flow_new_key();
  second_key = flow_new_key();
  for (int n = 0; n < 5; n++) begin
    key = (n == 0) ? first_key : second_key;
    learn_drop_stuck(key);
    learn_page_spread(key, 13, 90, n, transient, 0, INFO_COLS - 1);
    if (n == 0)
      for (int i = 0; i < 8; i++) parity.push_back(Z * (INFO_COLS + 2 * i) + (37 * i + 19) % Z);
    foreach (parity[i]) flash.add_stuck(key, parity[i], !learn_data_bit(key, parity[i]));
    learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
    learn_wait_idle();
    learn_expect_job(index, STATUS_OK, 1'b1, "learning job");
    entry = learn_image(key);
    if (model.jobs[index].learn_result.added != ENTRY_SLOTS)
      tb_error($sformatf("job %0d added %0d positions", n, model.jobs[index].learn_result.added));
    foreach (parity[i]) begin
      if (n == 0) learn_expect_absent(entry, parity[i], "parity cell scanned last");
      else
        learn_expect_slot(entry, parity[i], !learn_data_bit(key, parity[i]), n, 0, "parity cell");
    end

    // The second codeword starts where many jobs would have left the scan column. Its entry
    // is placed before its first lookup, because the cache never rereads a line it holds.
    if (n == 0) begin
      entry.key = second_key;
      entry.next_column = INFO_COLS - 2;
      learn_preload(entry);
    end
  end
  learn_expect_dram(key);
  flow_finish();
endtask

// A codeword with zero syndrome and a failing CRC-32 writes nothing: the all-ones word of the
// team's code, read from a page that is not erased.
task automatic test_learn_miscorrection();
  logic [29:0] key;
  int          index[$];
  int unsigned writes = dram.write_log.size();
  int unsigned commits;
  learn_setup();
  commits = model.stat[STAT_LEARN_COMMITS];
  for (int n = 0; n < 4; n++) begin
    int job_index;
    key = flow_new_key();
    // Keep the zero counts just above ERASED_THRESHOLD (64). A 2-bit decode of 180 zeros can
    // miss the all-ones word, and the job then fails without a CRC check.
    flash.set_erased(key, 80 + 20 * n);
    learn_submit(key, STEP_HARD, step_e'(STEP_SOFT2 + n % 2), 1'b1, job_index);
    index.push_back(job_index);
  end
  flow_finish();
  foreach (index[i]) begin
    bs_ref_job job = model.jobs[index[i]];
    if (job.status != STATUS_UNCORRECTABLE || !job.cpl.flags.crc_failed || job.cpl.flags.learned)
      tb_error($sformatf(
               "%s ends 0x%08h, expected uncorrectable with the CRC failed", job.describe(), job.cpl
               ));
  end
  if (dram.write_log.size() != writes) tb_error("a miscorrected codeword was written to the table");
  if (model.stat[STAT_LEARN_COMMITS] != commits) tb_error("the model counted a commit");
endtask

// A write-back answered with an error invalidates the line and counts in LEARN_ERRORS.
task automatic test_learn_write_error();
  logic [29:0] key;
  int unsigned position[$];
  int          index;
  int            reads_before;
  logic [31:0]   value;
  logic [39:0]   address;
  defect_entry_t entry;
  learn_setup();
  key = flow_new_key();
  learn_page(key, 17, 5, 0, position);
  address = model.key_entry_address(key);
  learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
  learn_wait_idle();
  learn_expect_job(index, STATUS_OK, 1'b1, "first job");

  dram.write_errors[address] = 1'b1;
  model.dram_write_errors[address] = 1'b1;
  learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
  learn_wait_idle();
  learn_expect_job(index, STATUS_OK, 1'b0, "job whose write fails");
  check_stats();
  reg_read_ok(ADDR_IRQ_STATUS, value);
  if (!value[3]) tb_error("DEFECT_ERROR not set after a failed write-back");
  reg_write_ok(ADDR_IRQ_STATUS, 32'h8);
  learn_expect_dram(key);

  // the line is gone, so the next run reads DRAM again and starts from the old entry
  dram.write_errors.delete(address);
  model.dram_write_errors.delete(address);
  reads_before = 0;
  foreach (dram.read_log[i]) if (dram.read_log[i].addr == address) reads_before++;
  learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
  learn_wait_idle();
  learn_expect_job(index, STATUS_OK, 1'b1, "job after the failed write");
  foreach (dram.read_log[i]) if (dram.read_log[i].addr == address) reads_before--;
  if (reads_before >= 0) tb_error("the entry was not read again after the failed write");
  entry = learn_image(key);
  if (entry.slots[0].hits != 2) tb_error("the failed write reached the model's table");
  learn_expect_dram(key);
  flow_finish();
endtask

// Keys whose entries fall in one cache set, the first given.
function automatic void learn_same_set(logic [29:0] first, int unsigned count,
                                       ref logic [29:0] keys[$]);
  logic [39:0] address = model.key_entry_address(first);
  logic [29:0] candidate = first;
  keys.delete();
  keys.push_back(first);
  while (keys.size() < count) begin
    logic [39:0] other;
    candidate++;
    other = model.key_entry_address(candidate);
    if (other[12:9] == address[12:9] && other != address) begin
      bit fresh = 1'b1;
      foreach (keys[i]) if (model.key_entry_address(keys[i]) == other) fresh = 1'b0;
      if (fresh) keys.push_back(candidate);
    end
  end
endfunction

// R3 and DR4: while the learner holds its line, prefetches of other keys of the same set fill
// and evict every other way. Slow DRAM reads keep the learner's lookup open meanwhile.
task automatic test_learn_set_race();
  logic [29:0] keys[$];
  int unsigned position[$];
  int          index;
  int unsigned overlaps = 0;
  learn_setup();
  learn_same_set(30'h0001_2340, 9, keys);
  foreach (keys[i]) learn_page(keys[i], 19 + i, 4, 0, position);
  for (int round = 0; round < 6; round++) begin
    dram.set_latency(20, (round % 2) ? 400 : 60);
    dram.set_backpressure($urandom_range(90, 30));
    for (int n = 0; n < 8; n++) begin
      int unsigned pick = $urandom_range(keys.size() - 1);
      learn_submit(keys[pick], STEP_HARD, (n % 3 == 0) ? STEP_MASK : STEP_SOFT2, n % 3 != 2, index);
    end
    learn_wait_idle();
  end

  // count learner write-backs whose open window saw a read of another line of the set
  foreach (dram.write_log[w]) begin
    foreach (dram.read_log[r]) begin
      if (dram.read_log[r].addr != dram.write_log[w].addr &&
          dram.read_log[r].addr[12:9] == dram.write_log[w].addr[12:9] &&
          dram.read_log[r].accept_cycle < dram.write_log[w].response_cycle &&
          dram.read_log[r].accept_cycle + 2000 > dram.write_log[w].response_cycle) begin
        overlaps++;
        break;
      end
    end
  end
  $display("set race: %0d of %0d write-backs had a same-set fill near them", overlaps,
           dram.write_log.size());
  if (overlaps == 0) tb_error("no prefetch of the set came near a learner write-back");
  foreach (keys[i]) learn_expect_dram(keys[i]);
  flow_finish();
endtask

// DR4: two jobs on one codeword update the entry in turn, while mask-step jobs on it expand
// the entry. The commits of the random rounds move counts and the scan column but keep the
// promoted set, so every expansion must give the same mask, old entry or new. Which entry a
// lookup gets there depends on when the commit starts inside the cache, so the rounds that
// change the promoted set place the commit: a slot's lookup and the learner's join one fill,
// and the commit, which promotes every slot, must wait until the slot has expanded the old
// entry, so that a mixed expansion shows as a mask applied.
task automatic test_learn_two_jobs();
  logic [29:0]  key;
  int unsigned  position[$];
  int           index;
  int           masked[$];
  bit           stuck[$];
  defect_entry_t entry;
  learn_setup();
  learn_set_cfg(4, 3, 8);
  reg_write_ok(ADDR_ITER_LIMITS, learn_limits(1'b1));
  key = flow_new_key();
  learn_page(key, 23, 6, 0, position);
  foreach (position[i]) stuck.push_back(!learn_data_bit(key, position[i]));
  learn_preload(learn_promoted_entry(key, position, stuck, 3));
  for (int round = 0; round < 4; round++) begin
    dram.set_latency(4, 20 + 100 * round);
    flash.latency_max = 40 + 200 * round;
    learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
    learn_submit(key, STEP_SOFT3, STEP_MASK, 1'b0, index);
    masked.push_back(index);
    learn_submit(key, STEP_HARD, STEP_SOFT3, 1'b1, index);
    learn_submit(key, STEP_MASK, STEP_MASK, 1'b1, index);
    masked.push_back(index);
  end
  learn_wait_idle();
  entry = learn_image(key);
  foreach (position[i]) learn_expect_slot(entry, position[i], stuck[i], 11, 0, "after 8 runs");
  foreach (masked[i]) begin
    if (!model.jobs[masked[i]].cpl.flags.mask_applied || model.jobs[masked[i]].status != STATUS_OK)
      tb_error($sformatf(
               "%s ends 0x%08h", model.jobs[masked[i]].describe(), model.jobs[masked[i]].cpl));
  end
  learn_expect_dram(key);

  // commits that change the promoted set, against an expansion of the old entry
  // The joins watch the cache's lookups inside the block, so a netlist build leaves them out.
`ifndef BS_GATE_LEVEL
  reg_write_ok(ADDR_ITER_LIMITS, learn_limits());
  dram.set_backpressure(100);
  dram.set_latency(4, 20);
  for (int round = 0; round < 3; round++) begin
    joins_commit_against_owner(60 + 2 * round, 2 + 20 * round);
  end
`endif
  flow_finish();
endtask

`define LEARN_WAIT_PORT(CONDITION, WHAT) \
  begin \
    int unsigned waited = 0; \
    while (!(CONDITION) && waited < 20_000) begin \
      @(posedge clk); \
      waited++; \
    end \
    if (!(CONDITION)) tb_error({"no learner ", WHAT, " within 20,000 cycles of the packet"}); \
  end

// Reset while the learner holds its line, an APB access in the first cycle after it, and
// learning jobs on the same codeword afterwards.
task automatic test_learn_reset();
  logic [29:0] key;
  int unsigned position[$];
  int          index;
  logic [31:0] value;
  logic        err;
  learn_setup();
  key = flow_new_key();
  learn_page(key, 29, 5, 0, position);
  for (int round = 0; round < 4; round++) begin
    dram.set_latency(30, 300);
    learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);

    // wait for the output packet, then for the chosen point of the learner's run
    while (model.jobs[index].state != JOB_DONE) @(posedge clk);
    case (round)
      0: wait_cycles(2);
      1: wait_cycles(60);
      2: `LEARN_WAIT_PORT(m_axi_awvalid === 1'b1 || m_axi_wvalid === 1'b1, "write burst")
      default: `LEARN_WAIT_PORT(m_axi_bvalid === 1'b1, "write response")
    endcase
    lock_apb();
    fork
      reset_dut($urandom_range(4, 1));
      begin
        apb.read_at_release(ADDR_STATUS, value, err);
        if (err !== 1'b0 || value[2]) tb_error($sformatf("STATUS after reset reads 0x%08h", value));
      end
    join
    apb_lock = 1'b0;
    wait_cycles(50);
    learn_setup();
    learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
    learn_wait_idle();
    learn_expect_job(index, STATUS_OK, 1'b1, "job after the reset");
    learn_expect_dram(key);
  end
  flow_finish();
endtask

// The learner alone promotes the stuck cells of a page, and a mask-step job then decodes a
// read that fails unmasked.
task automatic test_learn_promote_then_mask();
  logic [29:0] key;
  int unsigned position[$];
  int          index;
  int unsigned word = 31;
  int unsigned rescued = 0;
  learn_setup();
  learn_set_cfg(4, 3, 8);
  key = flow_new_key();
  learn_page(key, word, ENTRY_SLOTS, 0, position);  // a full entry
  for (int n = 0; n < 3; n++) begin
    learn_submit(key, STEP_HARD, STEP_SOFT2, 1'b1, index);
    learn_wait_idle();
    learn_expect_job(index, STATUS_OK, 1'b1, "learning job");
  end
  foreach (position[i])
    learn_expect_slot(learn_image(key), position[i], !learn_data_bit(key, position[i]), 3, 0,
                      "learned cell");

  // the same page, now worn: reads whose 3-bit decode fails decode with the mask
  flash.set_page(key, word, LEARN_WORN_RBER, 20000);
  for (int n = 0; n < 6; n++) begin
    learn_submit(key, STEP_SOFT3, STEP_MASK, 1'b0, index);
    learn_wait_idle();
    if (model.jobs[index].status != STATUS_OK)
      tb_error($sformatf("%s ends 0x%08h", model.jobs[index].describe(), model.jobs[index].cpl));
    else if (model.jobs[index].steps_run.size() == 2 && model.jobs[index].cpl.flags.mask_applied)
      rescued++;
  end
  $display("promote then mask: %0d of 6 reads failed unmasked and decoded masked", rescued);
  if (rescued == 0) tb_error("no read of the worn page needed the mask");
  flow_finish();
endtask

// Learning jobs whose latest read is 3-bit, on a noisy page, with the reliability threshold
// at the strongest entry of the reset 3-bit table (5) and above it.
task automatic test_learn_soft3_reads();
  logic [29:0] key;
  int unsigned position[$];
  int          index;
  int unsigned writes;
  learn_setup();
  reg_write_ok(ADDR_ITER_LIMITS, 32'h1414_0101);
  key = flow_new_key();
  learn_page(key, 37, 6, 3, position);
  flash.set_page(key, 37 % pool_size, 2000, 30000);
  for (int n = 1; n <= 4; n++) begin
    learn_set_cfg((n == 4) ? 6 : 5, 3, 8);
    writes = dram.write_log.size();
    learn_submit(key, STEP_HARD, STEP_SOFT3, 1'b1, index);
    learn_wait_idle();
    if (model.jobs[index].reads != 3 || model.jobs[index].record.mode != READ_SOFT3)
      tb_error($sformatf("%s made %0d reads", model.jobs[index].describe(), model.jobs[index].reads
               ));
    learn_expect_job(index, STATUS_OK, 1'b1, "learning job");
    if (n < 4) begin
      for (int i = 0; i < 6; i++)
      learn_expect_slot(learn_image(key), position[i], !learn_data_bit(key, position[i]), n, 0,
                        "stuck cell");
    end else if (model.jobs[index].learn_result.evidence_count != 0) begin
      tb_error("evidence found above the strongest table entry");
    end
    if (dram.write_log.size() != writes + 1) tb_error("the learning job wrote no entry");
  end
  learn_expect_dram(key);
  flow_finish();
endtask

// MASK-ASSISTED FER
localparam int unsigned MASK_FER_SEED = 32'h7A5C_0000;  // noise of frame n is seeded MASK_FER_SEED + n
localparam int unsigned MASK_FER_STUCK = 32;

// Stuck cells of frame n, drawn from a seed of their own so that every run places them alike.
task automatic mask_fer_stuck(input int unsigned frame, output int unsigned position[$],
                              output int unsigned level[$]);
  bit taken[int unsigned];
  process::self().srandom(MASK_FER_SEED + frame + 32'h0100_0000);
  position.delete();
  level.delete();
  while (position.size() < MASK_FER_STUCK) begin
    int unsigned candidate = $urandom_range(CODE_BITS - 1);
    if (taken.exists(candidate)) continue;
    taken[candidate] = 1'b1;
    position.push_back(candidate);
  end
  position.sort();
  foreach (position[i]) level.push_back($urandom_range(7));
endtask

// Frames FRAME_FIRST to FRAME_FIRST + FRAME_COUNT - 1 on the TLC middle page at wear WEAR, each
// with 32 stuck cells. MASK_FER=plain runs 3-bit jobs. MASK_FER=mask preloads each frame's
// promoted entry and runs jobs that start and end at the mask step.
task automatic test_mask_fer();
  string       mode = "plain";
  string       out_path = "";
  int unsigned first = 0;
  int unsigned count = 100;
  real         wear = 3.30;
  bit          masked;
  bit          tables;
  int          handle = 0;
  int unsigned failures = 0;
  int unsigned serial_of[int unsigned];
  void'($value$plusargs("MASK_FER=%s", mode));
  void'($value$plusargs("FRAME_FIRST=%d", first));
  void'($value$plusargs("FRAME_COUNT=%d", count));
  void'($value$plusargs("WEAR=%f", wear));
  void'($value$plusargs("FER_OUT=%s", out_path));
  masked = mode == "mask";
  if (mode != "plain" && !masked) tb_error({"MASK_FER must be plain or mask, not ", mode});
  if (first + count > 1024) tb_error("frames past 1023 would share defect entries");

  flow_setup();
  flow_load_llr_tables("dv/tests/cases/llr_tables.hex", tables);
  if (!tables) tb_error("channel tables not found");
  flow_set_iter_limits(20, 20, 20, 20);
  flash.channel = CHANNEL_GAUSSIAN;
  flash.latency_min = 2;
  flash.latency_max = 40;
  flash.gap_pct = 0;
  flash.req_ready_pct = 100;
  sink.ready_pct = 100;
  auto_pop_delay_max = 50;

  for (int unsigned n = first; n < first + count; n++) begin
    logic [29:0] key = 30'(n);  // keys under 1024 have entries of their own at every table size
    int unsigned position[$];
    int unsigned level[$];
    mask_fer_stuck(n, position, level);
    flash.set_cell_page(key, n % pool_size, 1'b0, wear);
    flash.set_noise_seed(key, MASK_FER_SEED + n);
    foreach (position[i]) flash.add_stuck_level(key, position[i], level[i]);
    if (masked) learn_preload_promoted(key, position, level, PAGE_MIDDLE);
    serial_of[n] = model.jobs.size();
    if (masked) flow_submit(8'(n), key, PAGE_MIDDLE, STEP_MASK, STEP_MASK);
    else flow_submit(8'(n), key, PAGE_MIDDLE, STEP_SOFT3, STEP_SOFT3);
  end
  flow_finish();

  if (out_path != "") begin
    handle = $fopen(out_path, "w");
    if (handle == 0) tb_error({"cannot write ", out_path});
  end
  foreach (serial_of[n]) begin
    bs_ref_job job = model.jobs[serial_of[n]];
    bit ok = job.state == JOB_DONE && job.status == STATUS_OK;
    if (masked && ok && !job.cpl.flags.mask_applied)
      tb_error($sformatf("frame %0d decoded without its mask", n));
    if (!ok) failures++;
    if (ok && job.rtl_unsatisfied != 0)
      tb_error($sformatf("frame %0d completed OK without a checked codeword", n));
    if (handle != 0)
      $fdisplay(
          handle,
          "%0d %0d %0d %0d %0d",
          n,
          ok,
          job.cpl.iterations,
          job.cpl.flags.mask_applied,
          job.rtl_unsatisfied
      );
  end
  if (handle != 0) $fclose(handle);
  $display("mask fer: %s, wear %0.3f, frames %0d to %0d, %0d failures", mode, wear, first,
           first + count - 1, failures);
endtask

// TEST PROCESSES
// Two learning jobs whose packets both end while DRAM reads are held, so the learner's run of
// the first cannot end and the second waits for it.
int unsigned learn_wait_cycles = 0;  // a slot waits for the learner while another slot learns

// The count reads the scheduler's slot table inside the block, so a netlist build leaves it out.
`ifndef BS_GATE_LEVEL
always @(posedge clk) begin
  bit waiting;
  bit learning;
  waiting  = 1'b0;
  learning = 1'b0;
  for (int slot = 0; slot < NUM_SLOTS; slot++) begin
    if (dut.u_scheduler.slot_q[slot].state === bs_sched_pkg::SLOT_LEARN_WAIT) waiting = 1'b1;
    if (dut.u_scheduler.slot_q[slot].state === bs_sched_pkg::SLOT_LEARNING) learning = 1'b1;
  end
  if (rst_n === 1'b1 && waiting && learning) learn_wait_cycles++;
end
`endif

task automatic test_learn_wait_run();
  logic [29:0]   key[2];
  int unsigned   position[2][$];
  int            index[2];
  defect_entry_t entry;
  longint        start;
  learn_setup();
  learn_set_cfg(4, 3, 8);
  dram.hold_reads = 1'b1;
  foreach (key[i]) begin
    key[i] = flow_new_key();
    learn_page(key[i], 30 + i, 6, 0, position[i]);
  end
  foreach (key[i]) learn_submit(key[i], STEP_HARD, STEP_SOFT2, 1'b1, index[i]);

  // The flash reads of the two jobs end in either order, so DRAM reads stay held until both
  // packets have ended.
  start = cycle;
  foreach (index[i])
    while (model.jobs[index[i]].state != JOB_DONE && cycle - start < 200_000) @(posedge clk);
  foreach (index[i])
    if (model.jobs[index[i]].state != JOB_DONE)
      tb_error({model.jobs[index[i]].describe(), ": no packet while DRAM reads were held"});
  wait_cycles(100);
  dram.hold_reads = 1'b0;
  learn_wait_idle();
  foreach (key[i]) begin
    learn_expect_job(index[i], STATUS_OK, 1'b1, "learning job");
    entry = learn_image(key[i]);
    for (int n = 0; n < position[i].size(); n++)
    learn_expect_slot(entry, position[i][n], !learn_data_bit(key[i], position[i][n]), 1, 0,
                      "first evidence");
    learn_expect_dram(key[i]);
  end
  $display("learn wait: %0d cycles with a slot waiting while another learned", learn_wait_cycles);
  if (learn_wait_cycles == 0) tb_error("no learning job waited while the learner ran");
  flow_finish();
endtask

`BS_TEST("learn_promote", test_learn_promote)
`BS_TEST("learn_matching", test_learn_matching)
`BS_TEST("learn_opposite", test_learn_opposite)
`BS_TEST("learn_ageing", test_learn_ageing)
`BS_TEST("learn_capacity", test_learn_capacity)
`BS_TEST("learn_parity_columns", test_learn_parity_columns)
`BS_TEST("learn_miscorrection", test_learn_miscorrection)
`BS_TEST("learn_write_error", test_learn_write_error)
`BS_TEST("learn_set_race", test_learn_set_race)
`BS_TEST("learn_two_jobs", test_learn_two_jobs)
`BS_TEST("learn_reset", test_learn_reset)
`BS_TEST("learn_promote_then_mask", test_learn_promote_then_mask)
`BS_TEST("learn_soft3_reads", test_learn_soft3_reads)
`BS_TEST("learn_wait_run", test_learn_wait_run)
`BS_TEST("mask_fer", test_mask_fer)

final begin
  if (model != null && model.learn_runs > 0)
    $display(
        "learner: %0d runs, %0d write-backs checked, DRAM %0d reads and %0d writes",
        model.learn_runs,
        learn_writes_seen,
        dram.read_log.size(),
        dram.write_log.size()
    );
  if ($test$plusargs("DRAM_TRACE")) begin
    foreach (dram.read_log[i])
    $display(
        "  read 0x%010h id %0d accepted %0d last beat %0d",
        dram.read_log[i].addr,
        dram.read_log[i].id,
        dram.read_log[i].accept_cycle,
        dram.read_log[i].last_cycle
    );
    foreach (model.jobs[i])
    $display("  %s packet end %0d", model.jobs[i].describe(), model.jobs[i].done_cycle);
  end
end
