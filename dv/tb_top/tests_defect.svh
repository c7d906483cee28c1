// DEFECT TABLE SETTINGS
localparam int unsigned DEFECT_PROMOTE = 3;  // LEARN_CFG.PROMOTE at reset
localparam int unsigned DEFECT_SLOW_FILL = 3000;  // cycles of a slow DRAM read
localparam logic [39:0] DEFECT_TEST_BASE = 40'h12_3456_0000;
localparam int unsigned DEFECT_FILLS = 8;  // miss-status registers of the cache

typedef enum int {
  CORRUPT_FLIP,  // one bit of one beat, CRC left stale
  CORRUPT_COUNT,
  CORRUPT_ORDER,
  CORRUPT_RANGE,
  CORRUPT_COLUMN
} corruption_e;

longint defect_sense_last[logic [TID_W-1:0]];  // last beat of the latest packet of a TID
longint defect_out_first[logic [TAG_W-1:0]];  // first beat of the latest packet of a tag
bit     defect_out_inside = 1'b0;

always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    if (s_sense_tvalid === 1'b1 && s_sense_tready === 1'b1 && s_sense_tlast === 1'b1)
      defect_sense_last[s_sense_tid] = cycle;
    if (m_out_tvalid === 1'b1 && m_out_tready === 1'b1) begin
      if (!defect_out_inside) defect_out_first[m_out_tid] = cycle;
      defect_out_inside = m_out_tlast !== 1'b1;
    end
  end else begin
    defect_out_inside = 1'b0;
  end
end

// PORT PROBE
// A lookup accepted while its slot is not live belongs to a job that has left. The probe keeps
// whether the slot's next job had its own lookup waiting in that cycle and whether the slot was
// live in the cycle after, when the cache judges the accepted lookup.
logic        defect_stale_taken = 1'b0;  // in the last cycle
int unsigned defect_lookups_taken = 0;
int unsigned defect_stale_count = 0;
int unsigned defect_stale_slot = 0;
bit          defect_stale_next_due = 1'b0;
bit          defect_stale_live_after = 1'b0;

`ifndef BS_GATE_LEVEL
always @(posedge clk) begin
  tid_t tid;
  if (rst_n === 1'b1) begin
    if (defect_stale_taken && dut.defect_link.slot_live[defect_stale_slot] !== 1'b0)
      defect_stale_live_after = 1'b1;
    defect_stale_taken = 1'b0;
    if (dut.defect_link.lookup_valid === 1'b1 && dut.defect_link.lookup_ready === 1'b1 &&
        dut.defect_link.lookup_prefetch === 1'b0) begin
      tid = dut.defect_link.lookup_tid;
      defect_lookups_taken++;
      if (tid.slot < NUM_SLOTS && dut.defect_link.slot_live[tid.slot] === 1'b0) begin
        defect_stale_taken = 1'b1;
        defect_stale_count++;
        defect_stale_slot = tid.slot;
        defect_stale_next_due = dut.u_scheduler.slot_q[tid.slot].defect_due === 1'b1 &&
            dut.u_scheduler.slot_q[tid.slot].defect_prefetch === 1'b0;
      end
    end
  end else begin
    defect_stale_taken = 1'b0;
  end
end
`endif

// HELPERS
task automatic defect_config(input logic [39:0] base, input int unsigned size_log2);
  reg_write_ok(ADDR_DEFECT_BASE_LO, base[31:0]);
  reg_write_ok(ADDR_DEFECT_BASE_HI, 32'(base[39:32]));
  reg_write_ok(ADDR_DEFECT_SIZE, 32'(size_log2));
endtask

task automatic defect_setup();
  flow_setup();
  defect_config(DEFECT_TEST_BASE, 10);
  dram.set_backpressure(70);
  dram.set_latency(4, 80);
endtask

// Errors are confined to weak cells, so every step decodes and the stuck cells decide.
task automatic defect_page(input logic [29:0] key, input int source,
                           input int unsigned rber_ppm = RBER_HARD);
  flash.set_page(key, source, rber_ppm, 20000);
endtask

function automatic bit defect_data_bit(int source, int unsigned position);
  return flash.pool[(source%flash.pool_words)*NUM_COLS+position/Z][position%Z];
endfunction

// Stuck cells on a page and the entry that lists them. match_pct of them read the written value.
function automatic defect_entry_t defect_stuck_entry(logic [29:0] key, int source,
                                                     int unsigned count, int unsigned match_pct,
                                                     int unsigned promoted_pct = 100);
  defect_entry_t entry = empty_entry(key);
  bit            chosen[int unsigned];
  int unsigned   position;
  bit            value;
  while (chosen.size() < count) begin
    position = $urandom_range(CODE_BITS - 1);
    if (chosen.size() == 0 && count > 2) position = 0;
    if (chosen.size() == 1 && count > 2) position = CODE_BITS - 1;
    chosen[position] = 1'b1;
  end
  foreach (chosen[p]) begin
    value = defect_data_bit(source, p) ^ ($urandom_range(99) >= match_pct);
    flash.add_stuck(key, p, value);
    add_slot(entry, p, value, ($urandom_range(99) < promoted_pct) ? $urandom_range(
             15, DEFECT_PROMOTE) : $urandom_range(DEFECT_PROMOTE - 1), $urandom_range(15));
  end
  entry.next_column = $urandom_range(NUM_COLS - 1);
  entry.overflow = $urandom_range(3);
  return entry;
endfunction

function automatic void defect_write_beats(logic [39:0] addr, entry_beats_t beats);
  dram.preload_entry(addr, beats);
  model.preload_entry(addr, beats);
endfunction

function automatic void defect_write_entry(logic [29:0] key, defect_entry_t entry);
  entry_beats_t beats;
  encode_entry(entry, beats);
  defect_write_beats(model.key_entry_address(key), beats);
endfunction

function automatic void defect_corrupt(ref entry_beats_t beats, input corruption_e kind,
                                       input int unsigned beat = 0);
  defect_entry_t entry = decode_entry(beats);
  int unsigned   bit_index;
  case (kind)
    CORRUPT_FLIP: begin
      // the valid bit is left alone, because a clear valid bit means no entry
      do bit_index = $urandom_range(127); while (beat == 0 && bit_index == 31);
      beats[beat][bit_index] = ~beats[beat][bit_index];
      return;
    end
    CORRUPT_COUNT:  entry.count = $urandom_range(127, ENTRY_SLOTS + 1);
    CORRUPT_ORDER: begin
      if (entry.count < 2) entry.count = 2;
      entry.slots[1].position = entry.slots[0].position;
      if ($urandom_range(1)) begin
        entry.slots[0].position = 16'd500;
        entry.slots[1].position = 16'd400;
      end
    end
    CORRUPT_RANGE: begin
      if (entry.count < 1) entry.count = 1;
      entry.slots[entry.count-1].position = 16'($urandom_range(65535, CODE_BITS));
    end
    CORRUPT_COLUMN: entry.next_column = $urandom_range(255, NUM_COLS);
    default: ;
  endcase
  encode_entry(entry, beats);
endfunction

function automatic bs_ref_job defect_last_job();
  return model.jobs[model.jobs.size()-1];
endfunction

task automatic defect_expect_job(input bs_ref_job job, input status_e status,
                                 input bit mask_applied, input bit defect_bad);
  if (job.state != JOB_DONE)
    tb_error($sformatf("%s not done (%s)", job.describe(), job.state.name()));
  else if (job.status != status || job.cpl.flags.mask_applied != mask_applied ||
           job.cpl.flags.defect_bad != defect_bad)
    tb_error($sformatf(
             "%s ended %s mask applied %0d defect bad %0d, the test needs %s %0d %0d",
             job.describe(),
             job.status.name(),
             job.cpl.flags.mask_applied,
             job.cpl.flags.defect_bad,
             status.name(),
             mask_applied,
             defect_bad
             ));
endtask

function automatic int unsigned defect_reads_of(logic [39:0] addr, int unsigned from = 0);
  int unsigned count = 0;
  for (int i = from; i < dram.read_log.size(); i++) if (dram.read_log[i].addr == addr) count++;
  return count;
endfunction

task automatic defect_expect_stat(input stat_e name, input longint unsigned wanted);
  logic [31:0] value;
  reg_read_ok(stat_register(name), value);
  if (value != 32'(wanted))
    tb_error($sformatf("STAT %s is %0d, the test expects %0d", name.name(), value, wanted));
endtask

// A key whose entry sits in the given cache set and at no address in used.
function automatic logic [29:0] defect_key_in_set(int unsigned set, ref bit used[logic [39:0]]);
  logic [29:0] key;
  logic [39:0] addr;
  do begin
    key = 30'($urandom);
    addr = model.key_entry_address(key);
  end while (cache_set(
      addr
  ) != set || used.exists(
      addr
  ));
  used[addr] = 1'b1;
  return key;
endfunction

// TESTS

// A second job on a codeword finds the entry in the cache.
task automatic test_defect_hit();
  logic [29:0]   key;
  defect_entry_t entry;
  bs_ref_job     first_job;
  defect_setup();
  flow_randomize_traffic();
  key = flow_new_key();
  defect_page(key, 5);
  entry = defect_stuck_entry(key, 5, 40, 0);
  defect_write_entry(key, entry);
  flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_MASK, STEP_MASK);
  wait_idle();
  first_job = defect_last_job();
  flow_submit(flow_new_tag(), key, PAGE_UPPER, STEP_MASK, STEP_MASK);
  flow_finish();
  defect_expect_job(first_job, STATUS_OK, 1'b1, 1'b0);
  defect_expect_job(defect_last_job(), STATUS_OK, 1'b1, 1'b0);
  if (dram.read_bursts != 1)
    tb_error($sformatf("%0d DRAM reads for one entry, expected 1", dram.read_bursts));
  defect_expect_stat(STAT_DEFECT_MISSES, 1);
  defect_expect_stat(STAT_DEFECT_HITS, 3);
endtask

// Misses of every lookup outcome: present, absent, another key's entry, no promoted slot.
task automatic test_defect_miss();
  logic [29:0]   key;
  logic [29:0]   other;
  defect_entry_t entry;
  bs_ref_job     job;
  defect_setup();
  flow_set_iter_limits(20, 20, 1, 20);

  // present, the 3-bit step fails at one iteration and the mask step decodes
  key = flow_new_key();
  defect_page(key, 6);
  entry = defect_stuck_entry(key, 6, 48, 10);
  defect_write_entry(key, entry);
  flow_submit(flow_new_tag(), key, PAGE_MIDDLE, STEP_SOFT3, STEP_MASK);
  wait_idle();
  defect_expect_job(defect_last_job(), STATUS_OK, 1'b1, 1'b0);
  if (defect_last_job().cpl.step != STEP_MASK) tb_error("masked job did not end in step 3");

  // absent, so the mask step is skipped
  key = flow_new_key();
  defect_page(key, 7);
  entry = defect_stuck_entry(key, 7, 48, 10);
  flow_submit(flow_new_tag(), key, PAGE_MIDDLE, STEP_SOFT3, STEP_MASK);
  wait_idle();
  job = defect_last_job();
  defect_expect_job(job, STATUS_UNCORRECTABLE, 1'b0, 1'b0);
  if (job.cpl.step != STEP_MASK || job.cpl.iterations != 1)
    tb_error(
        $sformatf(
        "skipped mask step reports step %0d with %0d iterations", job.cpl.step, job.cpl.iterations
        ));

  // the entry at the address belongs to another key
  key = flow_new_key();
  defect_page(key, 8);
  entry = defect_stuck_entry(key, 8, 48, 10);
  entry.key = key ^ 30'h2000_0000;
  defect_write_entry(key, entry);
  flow_submit(flow_new_tag(), key, PAGE_TOP, STEP_SOFT3, STEP_MASK);
  wait_idle();
  defect_expect_job(defect_last_job(), STATUS_UNCORRECTABLE, 1'b0, 1'b0);

  // present with no promoted slot, then present and starting at the mask step
  key = flow_new_key();
  defect_page(key, 9);
  entry = defect_stuck_entry(key, 9, 30, 10, 0);
  defect_write_entry(key, entry);
  flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_SOFT3, STEP_MASK);
  wait_idle();
  defect_expect_job(defect_last_job(), STATUS_UNCORRECTABLE, 1'b0, 1'b0);
  other = flow_new_key();
  defect_page(other, 10);
  defect_write_entry(other, defect_stuck_entry(other, 10, 20, 50, 60));
  flow_submit(flow_new_tag(), other, PAGE_LOWER, STEP_MASK, STEP_MASK);
  flow_finish();
  defect_expect_job(defect_last_job(), STATUS_OK, 1'b1, 1'b0);
endtask

// Lookups that meet a fill in flight: one codeword twice, and two keys sharing an entry.
task automatic test_defect_wait_fill();
  logic [29:0] key;
  logic [29:0] partner;
  logic [39:0] addr;
  int unsigned from;
  defect_setup();
  defect_config(DEFECT_TEST_BASE, 4);
  dram.set_latency(DEFECT_SLOW_FILL, DEFECT_SLOW_FILL + 500);

  key = flow_new_key();
  defect_page(key, 11);
  defect_write_entry(key, defect_stuck_entry(key, 11, 32, 0));
  addr = model.key_entry_address(key);
  from = dram.read_log.size();
  flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_MASK, STEP_MASK);
  flow_submit(flow_new_tag(), key, PAGE_MIDDLE, STEP_MASK, STEP_MASK);
  wait_idle();
  if (defect_reads_of(addr, from) != 1)
    tb_error($sformatf("%0d reads of one entry for two jobs", defect_reads_of(addr, from)));
  defect_expect_job(model.jobs[model.jobs.size()-2], STATUS_OK, 1'b1, 1'b0);
  defect_expect_job(defect_last_job(), STATUS_OK, 1'b1, 1'b0);

  // a 16-entry table, so keys that differ above the index bits share an entry
  do partner = 30'($urandom); while (partner == key || model.key_entry_address(partner) != addr);
  defect_page(partner, 12);
  from = dram.read_log.size();
  reset_dut(4);
  defect_setup();
  defect_config(DEFECT_TEST_BASE, 4);
  dram.set_latency(DEFECT_SLOW_FILL, DEFECT_SLOW_FILL + 500);
  flow_submit(flow_new_tag(), partner, PAGE_LOWER, STEP_MASK, STEP_MASK);
  flow_submit(flow_new_tag(), key, PAGE_UPPER, STEP_MASK, STEP_MASK);
  flow_finish();
  if (defect_reads_of(addr, from) != 1)
    tb_error($sformatf("%0d reads of a shared entry for two keys", defect_reads_of(addr, from)));
  defect_expect_job(model.jobs[model.jobs.size()-2], STATUS_OK, 1'b0, 1'b0);
  defect_expect_job(defect_last_job(), STATUS_OK, 1'b1, 1'b0);
endtask

// Eight fills in flight at once, and the prefetches beyond them dropped.
task automatic test_defect_eight_reads();
  logic [29:0] key;
  bit          used[logic [39:0]];
  longint      start;
  defect_setup();
  dram.hold_reads = 1'b1;
  for (int n = 0; n < 12; n++) begin
    key = defect_key_in_set(n, used);
    defect_page(key, n, RBER_CLEAN);
    flow_submit(flow_new_tag(), key, page_type_e'(n % 4), STEP_HARD, STEP_MASK);
  end
  start = cycle;
  while (model.outstanding() > 0 && cycle - start < 400_000) @(posedge clk);
  if (dram.reads_open() != DEFECT_FILLS || dram.max_reads_open != DEFECT_FILLS)
    tb_error($sformatf(
             "%0d reads open with DRAM held (at most %0d), expected %0d",
             dram.reads_open(),
             dram.max_reads_open,
             DEFECT_FILLS
             ));
  dram.hold_reads = 1'b0;

  // a lookup still gets through once the fills end
  key = flow_new_key();
  defect_page(key, 20);
  defect_write_entry(key, defect_stuck_entry(key, 20, 16, 0));
  flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_MASK, STEP_MASK);
  flow_finish();
  defect_expect_job(defect_last_job(), STATUS_OK, 1'b1, 1'b0);
  if (dram.max_reads_open > DEFECT_FILLS) tb_error("more than eight reads outstanding");
endtask

// Five entries of one set while every way is pinned by a slow fill.
task automatic test_defect_pinned_set();
  logic [29:0] keys[5];
  bit          used[logic [39:0]];
  int unsigned set;
  defect_setup();
  set = $urandom_range(CACHE_SETS - 1);
  dram.hold_reads = 1'b1;
  for (int n = 0; n < 5; n++) begin
    keys[n] = defect_key_in_set(set, used);
    defect_page(keys[n], 30 + n, RBER_CLEAN);
    defect_write_entry(keys[n], defect_stuck_entry(keys[n], 30 + n, 8, 0));
  end
  for (int n = 0; n < 4; n++)
    flow_submit(flow_new_tag(), keys[n], PAGE_LOWER, STEP_HARD, STEP_MASK);
  wait_idle();
  if (dram.reads_open() != 4) tb_error($sformatf("%0d fills held, expected 4", dram.reads_open()));

  // the prefetch of the fifth entry finds its set pinned and is dropped, the lookup waits
  flow_submit(flow_new_tag(), keys[4], PAGE_LOWER, STEP_HARD, STEP_MASK);
  wait_idle();
  if (dram.reads_open() != 4)
    tb_error($sformatf("a prefetch into a pinned set issued a read (%0d open)", dram.reads_open()));
  flow_submit(flow_new_tag(), keys[4], PAGE_MIDDLE, STEP_MASK, STEP_MASK);
  wait_cycles(3000);
  if (dram.reads_open() != 4) tb_error("a lookup into a pinned set issued a read");
  if (model.outstanding() == 0) tb_error("the lookup into a pinned set did not wait");
  dram.hold_reads = 1'b0;
  flow_finish();
  defect_expect_job(defect_last_job(), STATUS_OK, 1'b1, 1'b0);
  if (defect_reads_of(model.key_entry_address(keys[4])) != 1)
    tb_error("the fifth entry was not read once after the set unpinned");
endtask

// Entries that fail a check are dropped: a flipped bit in each beat, a bad count, slots out of
// order, a position out of range and a bad scan column.
task automatic test_defect_corrupt();
  logic [29:0]   key;
  entry_beats_t  beats;
  int unsigned   cases = 0;
  logic [31:0]   value;
  defect_setup();
  if (!crc16_self_test()) tb_error("CRC-16 of the model misses its check value 0x29B1");
  reg_write_ok(ADDR_IRQ_ENABLE, 32'h8);
  for (int kind = CORRUPT_FLIP; kind <= CORRUPT_COLUMN; kind++) begin
    for (int beat = 0; beat < ((kind == CORRUPT_FLIP) ? ENTRY_BEATS : 1); beat++) begin
      key = flow_new_key();
      defect_page(key, cases);
      encode_entry(defect_stuck_entry(key, cases, 24, 0), beats);
      defect_corrupt(beats, corruption_e'(kind), beat);
      if (check_entry(beats) == ENTRY_OK) tb_error("corrupted entry passes the model's checks");
      defect_write_beats(model.key_entry_address(key), beats);
      flow_submit(flow_new_tag(), key, page_type_e'(cases % 4), STEP_MASK, STEP_MASK);
      cases++;
    end
  end
  flow_finish();
  for (int n = 0; n < int'(cases); n++)
    defect_expect_job(model.jobs[model.jobs.size()-cases+n], STATUS_OK, 1'b0, 1'b1);
  if (model.stat[STAT_DEFECT_BAD] < cases)
    tb_error($sformatf("%0d bad fills for %0d bad entries", model.stat[STAT_DEFECT_BAD], cases));
  if (irq !== 1'b1) tb_error("irq low with DEFECT_ERROR set and enabled");
  reg_write_ok(ADDR_IRQ_STATUS, 32'h8);
  reg_read_ok(ADDR_IRQ_STATUS, value);
  if (value[3] || irq !== 1'b0) tb_error("DEFECT_ERROR does not clear on a write of one");

  // a bad entry behind a failed 3-bit decode ends the job in step 3
  flow_set_iter_limits(20, 20, 1, 20);
  key = flow_new_key();
  defect_page(key, 40);
  encode_entry(defect_stuck_entry(key, 40, 24, 0), beats);
  defect_corrupt(beats, CORRUPT_ORDER);
  defect_write_beats(model.key_entry_address(key), beats);
  flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_SOFT3, STEP_MASK);
  flow_finish();
  defect_expect_job(defect_last_job(), STATUS_UNCORRECTABLE, 1'b0, 1'b1);
endtask

// DRAM error responses on every beat and on a single beat of a good entry.
task automatic test_defect_axi_error();
  logic [29:0] key;
  logic [39:0] addr;
  defect_setup();
  for (int n = 0; n < 4; n++) begin
    key = flow_new_key();
    defect_page(key, 50 + n);
    defect_write_entry(key, defect_stuck_entry(key, 50 + n, 24, 0));
    addr = model.key_entry_address(key);
    dram.set_read_error(addr, (n == 0) ? -1 : (n == 1) ? 0 : (n == 2) ? 16 : $urandom_range(15, 1));
    model.set_read_error(addr);
    flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_MASK, STEP_MASK);
    wait_idle();
    defect_expect_job(defect_last_job(), STATUS_OK, 1'b0, 1'b1);
  end
  flow_finish();
  if (!model.defect_error) tb_error("the model did not see the error responses");
endtask

// An entry at capacity, 64 promoted slots including positions 0 and 36,863.
task automatic test_defect_capacity();
  logic [29:0]   key;
  defect_entry_t entry;
  defect_setup();
  for (int n = 0; n < 3; n++) begin
    key = flow_new_key();
    defect_page(key, 60 + n);
    entry = defect_stuck_entry(key, 60 + n, ENTRY_SLOTS, (n == 2) ? 100 : 0, (n == 1) ? 50 : 100);
    defect_write_entry(key, entry);
    flow_submit(flow_new_tag(), key, PAGE_UPPER, STEP_MASK, STEP_MASK);
    wait_idle();
    defect_expect_job(defect_last_job(), STATUS_OK, 1'b1, 1'b0);
  end
  flow_finish();
endtask

// Stuck cells that read the written value are masked anyway and the word still decodes.
task automatic test_defect_stuck_match();
  logic [29:0] key;
  defect_setup();
  flow_set_iter_limits(20, 20, 1, 20);
  for (int n = 0; n < 3; n++) begin
    key = flow_new_key();
    defect_page(key, 3 * n, RBER_SOFT2);
    defect_write_entry(key, defect_stuck_entry(key, 3 * n, 64, 100));
    flow_submit(flow_new_tag(), key, PAGE_LOWER, (n == 0) ? STEP_MASK : STEP_SOFT3, STEP_MASK);
    wait_idle();
    if (defect_last_job().cpl.flags.mask_applied != 1'b1)
      tb_error("a stuck cell list of matching values was not applied");
  end
  flow_finish();
  flow_expect_count("OK in the mask step", flow_count(STATUS_OK, STEP_MASK), 2);
endtask

// DR3: a job that starts at the mask step in the slot another codeword just left.
task automatic test_defect_slot_reuse();
  logic [29:0] key_masked;
  logic [29:0] key_plain;
  bs_ref_job   masked_job;
  bs_ref_job   plain_job;
  defect_setup();
  for (int n = 0; n < 3; n++) begin
    key_masked = flow_new_key();
    key_plain = flow_new_key();
    defect_page(key_masked, 2 * n);
    defect_page(key_plain, 2 * n);
    defect_write_entry(key_masked, defect_stuck_entry(key_masked, 2 * n, 64, 0));
    flow_submit(flow_new_tag(), key_masked, PAGE_LOWER, STEP_MASK, STEP_MASK);
    wait_idle();
    masked_job = defect_last_job();
    flow_submit(flow_new_tag(), key_plain, PAGE_LOWER, STEP_MASK, STEP_MASK);
    wait_idle();
    plain_job = defect_last_job();
    defect_expect_job(masked_job, STATUS_OK, 1'b1, 1'b0);
    defect_expect_job(plain_job, STATUS_OK, 1'b0, 1'b0);
    if (masked_job.slot != plain_job.slot)
      tb_error($sformatf("DR3 jobs used slots %0d and %0d", masked_job.slot, plain_job.slot));
  end
  flow_finish();
endtask

// DR8: a lookup outlives its job, which timed out, and the slot's next job has its own lookup.
task automatic test_defect_stale_lookup();
  logic [29:0] key_late;
  logic [29:0] key_next;
  bs_ref_job   late_job;
  bs_ref_job   next_job;
  defect_setup();
  reg_write_ok(ADDR_SENSE_TIMEOUT, FLOW_TIMEOUT);
  dram.set_latency(3 * FLOW_TIMEOUT, 3 * FLOW_TIMEOUT + 100);
  for (int n = 0; n < 2; n++) begin
    key_late = flow_new_key();
    key_next = flow_new_key();
    defect_page(key_late, 4 * n);
    defect_page(key_next, 4 * n + 1);
    defect_write_entry(key_late, defect_stuck_entry(key_late, 4 * n, 64, 0));
    if (n == 1) defect_write_entry(key_next, defect_stuck_entry(key_next, 4 * n + 1, 10, 0));
    flash.add_fault(key_late, FAULT_LATE, 0, 1'b1);
    flow_submit(flow_new_tag(), key_late, PAGE_LOWER, STEP_MASK, STEP_MASK);
    wait_idle();
    late_job = defect_last_job();
    if (dram.reads_open() == 0) tb_error("DR8 fill ended before the job timed out");
    flow_submit(flow_new_tag(), key_next, PAGE_LOWER, STEP_MASK, STEP_MASK);
    wait_idle();
    next_job = defect_last_job();
    if (late_job.status != STATUS_TIMEOUT) tb_error("DR8 first job did not time out");
    if (late_job.slot != next_job.slot)
      tb_error($sformatf("DR8 jobs used slots %0d and %0d", late_job.slot, next_job.slot));
    defect_expect_job(next_job, STATUS_OK, n == 1, 1'b0);
  end
  flow_finish();
endtask

// DR8 at the defect port: a lookup waits on the port while its job is cut short and leaves, and
// the slot's next job has its own lookup waiting when the cache takes the stale one.
// The test and the probe above watch the cache's lookup port inside the block, so a netlist build
// leaves them out.
`ifndef BS_GATE_LEVEL
task automatic test_defect_stale_on_port();
  logic [29:0] pinning[4];
  logic [29:0] key_waiting;
  logic [29:0] key_ending;
  logic [29:0] key_later[2];
  bit          used[logic [39:0]];
  int unsigned set;
  int          first;
  int          reuse;
  int unsigned taken;
  longint      start;
  defect_setup();
  dram.set_latency(4, 20);
  sink.ready_pct = 100;
  set = $urandom_range(CACHE_SETS - 1);

  // held fills pin every way of one set
  dram.hold_reads = 1'b1;
  foreach (pinning[i]) begin
    pinning[i] = defect_key_in_set(set, used);
    defect_page(pinning[i], 40 + i, RBER_CLEAN);
    flow_submit(flow_new_tag(), pinning[i], PAGE_LOWER, STEP_HARD, STEP_MASK);
  end
  wait_idle();
  if (dram.reads_open() != 4) tb_error($sformatf("%0d fills held, expected 4", dram.reads_open()));
  first = model.jobs.size();

  // a lookup into the pinned set holds the tag stage
  key_waiting = defect_key_in_set(set, used);
  defect_page(key_waiting, 44);
  defect_write_entry(key_waiting, defect_stuck_entry(key_waiting, 44, 24, 0));
  flow_submit(flow_new_tag(), key_waiting, PAGE_LOWER, STEP_MASK, STEP_MASK);
  taken = defect_lookups_taken;
  start = cycle;
  while (defect_lookups_taken == taken && cycle - start < 20_000) @(posedge clk);
  if (defect_lookups_taken == taken) tb_error("the lookup into the pinned set was not taken");
  wait_cycles(20);

  // the prefetch of the next job holds the address stage, so its lookup waits on the port
  // while its read is cut short
  key_ending = defect_key_in_set((set + 1) % CACHE_SETS, used);
  defect_page(key_ending, 45);
  flash.add_fault(key_ending, FAULT_TRUNCATE, 10);
  flow_submit(flow_new_tag(), key_ending, PAGE_LOWER, STEP_MASK, STEP_MASK);
  start = cycle;
  while (!(dut.defect_link.lookup_valid === 1'b1 && dut.defect_link.lookup_prefetch === 1'b0) &&
         cycle - start < 20_000)
    @(posedge clk);

  // two more jobs fill the slots, and one of them takes the slot of the job cut short
  foreach (key_later[i]) begin
    key_later[i] = defect_key_in_set((set + 2 + i) % CACHE_SETS, used);
    defect_page(key_later[i], 46 + i);
    defect_write_entry(key_later[i], defect_stuck_entry(key_later[i], 46 + i, 24, 0));
    flow_submit(flow_new_tag(), key_later[i], PAGE_LOWER, STEP_MASK, STEP_MASK);
  end
  start = cycle;
  reuse = -1;
  while (reuse < 0 && cycle - start < 100_000) begin
    @(posedge clk);
    if (model.jobs[first+1].state == JOB_DONE) begin
      for (int i = first + 2; i < first + 4; i++) begin
        if (model.jobs[i].slot == model.jobs[first+1].slot &&
            dut.u_scheduler.slot_q[model.jobs[i].slot].defect_due === 1'b1 &&
            dut.u_scheduler.slot_q[model.jobs[i].slot].defect_prefetch === 1'b0)
          reuse = i;
      end
    end
  end
  if (reuse < 0) tb_error("no later job took the slot of the job cut short");
  if (dut.defect_link.lookup_valid !== 1'b1 || dut.defect_link.lookup_prefetch !== 1'b0 ||
      dut.defect_link.lookup_tid.slot != model.jobs[first+1].slot)
    tb_error("the lookup of the job cut short is not on the port");
  if (defect_stale_count != 0) tb_error("a stale lookup was taken before the fills ended");

  dram.hold_reads = 1'b0;
  flow_finish();
  if (defect_stale_count != 1 || defect_stale_slot != model.jobs[first+1].slot ||
      !defect_stale_next_due)
    tb_error($sformatf(
             "%0d stale lookups taken, last of slot %0d with the next lookup waiting %0d",
             defect_stale_count,
             defect_stale_slot,
             defect_stale_next_due
             ));
  if (defect_stale_live_after) tb_error("slot live in the cycle after its stale lookup was taken");
  defect_expect_job(model.jobs[first], STATUS_OK, 1'b1, 1'b0);
  defect_expect_job(model.jobs[first+1], STATUS_TRUNCATED, 1'b0, 1'b0);
  defect_expect_job(model.jobs[first+2], STATUS_OK, 1'b1, 1'b0);
  defect_expect_job(model.jobs[first+3], STATUS_OK, 1'b1, 1'b0);
endtask
`endif

// DR11: the entry address at every table size, with bases that wrap at 2^40.
task automatic test_defect_table_size();
  logic [29:0] keys[4];
  logic [39:0] base;
  int unsigned from;
  flow_setup();
  dram.set_backpressure(80);
  dram.set_latency(2, 30);
  for (int size = 0; size <= 23; size++) begin
    base = (size == 20 || size == 23) ? 40'hFF_FFFF_FE00 - 40'(size) * 512 :
        {8'(size * 11 + 1), 32'($urandom) & 32'hFFFF_FE00};
    if (size == 22) base = 40'hFF_FFFF_FFFF;  // bits 8:0 are not stored
    defect_config(base, (size == 23) ? 31 : size);
    from = dram.read_log.size();
    keys[0] = 30'h3FFF_FFFF;
    keys[1] = 30'h0;
    keys[2] = 30'($urandom);
    keys[3] = 30'($urandom);
    foreach (keys[i]) begin
      defect_page(keys[i], i, RBER_CLEAN);
      flow_submit(flow_new_tag(), keys[i], PAGE_LOWER, STEP_HARD, STEP_MASK);
    end
    wait_idle();
    foreach (keys[i]) begin
      if (defect_reads_of(model.key_entry_address(keys[i]), from) == 0)
        tb_error($sformatf(
                 "DEFECT_SIZE %0d base 0x%010h: no read of 0x%010h for key 0x%08h",
                 size,
                 base,
                 model.key_entry_address(
                     keys[i]
                 ),
                 keys[i]
                 ));
    end
  end
  flow_finish();
endtask

// Reset with fills in flight, their rest delivered after reset, then a changed table.
task automatic test_defect_reset();
  logic [29:0] keys[3];
  defect_setup();
  dram.set_latency(DEFECT_SLOW_FILL, DEFECT_SLOW_FILL);
  dram.strays_after_reset = 1'b1;
  foreach (keys[i]) begin
    keys[i] = flow_new_key();
    defect_page(keys[i], i);
    defect_write_entry(keys[i], defect_stuck_entry(keys[i], i, 32, 0));
    flow_submit(flow_new_tag(), keys[i], PAGE_LOWER, STEP_MASK, STEP_MASK);
  end
  wait_cycles(DEFECT_SLOW_FILL + 40);
  if (dram.reads_open() == 0 || dram.read_beats == 0)
    tb_error($sformatf(
             "%0d fills in flight and %0d beats delivered at reset, the test needs both",
             dram.reads_open(),
             dram.read_beats
             ));
  reset_dut(3);
  defect_expect_stat(STAT_DEFECT_MISSES, 0);
  dram.inject_stray_response(3'd0);
  dram.set_latency(4, 80);
  wait_cycles(200);
  if (dram.stray_beats == 0) tb_error("no stray read beat arrived after reset");
  if (dram.responses.size() != 0) tb_error("a stray write response was not accepted");

  // the same addresses now hold other entries, which the jobs must see
  defect_setup();
  foreach (keys[i]) begin
    defect_entry_t entry = empty_entry(keys[i]);
    if (i == 1) entry = defect_stuck_entry(keys[i], i, 8, 0);
    defect_write_entry(keys[i], entry);
    flow_submit(flow_new_tag(), keys[i], PAGE_LOWER, STEP_MASK, STEP_MASK);
  end
  flow_finish();
  for (int i = 0; i < 3; i++)
    defect_expect_job(model.jobs[model.jobs.size()-3+i], STATUS_OK, i == 1, 1'b0);
endtask

// With early termination off a hit adds no cycle between the last sense beat and the output.
task automatic test_defect_hit_no_cycle();
  logic [29:0]      key;
  logic [TAG_W-1:0] tags[2];
  longint           span[2];
  bs_ref_job        jobs_run[2];
  defect_setup();
  reg_write_ok(ADDR_DEC_CFG, 32'h0000_0001);
  flow_set_iter_limits(20, 20, 6, 6);
  sink.ready_pct = 100;
  flash.gap_pct = 0;
  dram.set_backpressure(100);
  key = flow_new_key();
  flash.set_page(key, 13, 0, 0);
  defect_write_entry(key, defect_stuck_entry(key, 13, 32, 0));

  // the first job brings the entry into the cache
  flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_MASK, STEP_MASK);
  wait_idle();
  for (int n = 0; n < 2; n++) begin
    tags[n] = flow_new_tag();
    flow_submit(tags[n], key, PAGE_LOWER, (n == 0) ? STEP_SOFT3 : STEP_MASK,
                (n == 0) ? STEP_SOFT3 : STEP_MASK);
    wait_idle();
    jobs_run[n] = defect_last_job();
    span[n] = defect_out_first[tags[n]] - defect_sense_last[jobs_run[n].record.tid];
  end
  $display("defect_hit_no_cycle: unmasked decode %0d cycles, masked decode on a hit %0d cycles",
           span[0], span[1]);
  defect_expect_job(jobs_run[0], STATUS_OK, 1'b0, 1'b0);
  defect_expect_job(jobs_run[1], STATUS_OK, 1'b1, 1'b0);
  if (jobs_run[0].last_iterations != jobs_run[1].last_iterations)
    tb_error("the two decodes ran different iteration counts");
  if (span[0] != span[1])
    tb_error($sformatf("a hit adds %0d cycles to the mask step", span[1] - span[0]));
  if (dram.read_bursts != 1) tb_error("the entry was read again");
  flow_finish();
endtask

// Every kind of entry among ordinary jobs, with backpressure everywhere.
task automatic test_defect_random();
  logic [29:0]  keys[16];
  entry_beats_t beats;
  int unsigned  jobs_count = 60;
  defect_setup();
  flow_randomize_traffic();
  dram.set_backpressure($urandom_range(90, 20));
  dram.set_latency($urandom_range(40), $urandom_range(2000, 50));
  defect_config(DEFECT_TEST_BASE + 40'($urandom_range(255)) * 512, $urandom_range(6, 2));
  if ($urandom_range(1)) flow_set_iter_limits(20, 20, $urandom_range(4, 1), 20);
  foreach (keys[i]) begin
    keys[i] = flow_new_key();
    defect_page(keys[i], i, $urandom_range(RBER_SOFT3, RBER_HARD));
    encode_entry(defect_stuck_entry(
                 keys[i], i, $urandom_range(64, 1), $urandom_range(100), $urandom_range(100)),
                 beats);
    case ($urandom_range(
        7
    ))
      0: continue;
      1: defect_corrupt(beats, corruption_e'($urandom_range(CORRUPT_COLUMN)),
                        $urandom_range(ENTRY_BEATS - 1));
      2: begin
        dram.set_read_error(model.key_entry_address(keys[i]), $urandom_range(16));
        model.set_read_error(model.key_entry_address(keys[i]));
      end
      default: ;
    endcase
    defect_write_beats(model.key_entry_address(keys[i]), beats);
  end
  for (int n = 0; n < int'(jobs_count); n++) begin
    step_e first = step_e'($urandom_range(3));
    step_e last = step_e'($urandom_range(3, first));
    logic [29:0] key = keys[$urandom_range(15)];
    if ($urandom_range(9) == 0)
      flash.add_fault(key, fault_e'($urandom_range(FAULT_STALL, FAULT_TRUNCATE)), $urandom_range(
                      200, 1));
    flow_submit(flow_new_tag(), key, page_type_e'($urandom_range(3)), first, last);
    if ($urandom_range(7) == 0) wait_cycles($urandom_range(20000));
  end
  flow_finish();
  flow_expect_count("OK with a mask", flow_count(STATUS_OK, STEP_MASK), 1);
endtask

// A stale lookup still in the cache when the slot's generation comes round to its value again.
// The next lookup of the slot waits for the stale result, so the new job sees only its own entry.
task automatic test_defect_generation_wrap();
  logic [29:0] key_stale;
  logic [29:0] key_plain;
  logic [29:0] key;
  bs_ref_job   stale_job;
  bs_ref_job   plain_job;
  defect_setup();
  key_stale = flow_new_key();
  key_plain = flow_new_key();
  defect_page(key_stale, 1);
  defect_page(key_plain, 2);
  defect_write_entry(key_stale, defect_stuck_entry(key_stale, 1, 64, 0));
  dram.set_latency(600_000, 600_000);

  // the 3-bit decode passes, so the lookup outlives its job
  flow_submit(flow_new_tag(), key_stale, PAGE_LOWER, STEP_SOFT3, STEP_MASK);
  wait_idle();
  stale_job = defect_last_job();
  for (int n = 0; n < 63; n++) begin
    key = flow_new_key();
    defect_page(key, n % 8, RBER_CLEAN);
    flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
    wait_idle();
  end
  if (dram.reads_open() == 0) tb_error("the stale fill ended before the generation wrapped");
  flow_submit(flow_new_tag(), key_plain, PAGE_LOWER, STEP_MASK, STEP_MASK);
  flow_finish();
  plain_job = defect_last_job();
  if (plain_job.record.tid != stale_job.record.tid)
    tb_error($sformatf(
             "identifiers 0x%02h and 0x%02h differ, the wrap was not reached",
             stale_job.record.tid,
             plain_job.record.tid
             ));
  defect_expect_job(stale_job, STATUS_OK, 1'b0, 1'b0);
  defect_expect_job(plain_job, STATUS_OK, 1'b0, 1'b0);
endtask

// A prefetch whose entry is filling completes at once and never holds up a lookup behind it.
task automatic test_defect_prefetch_no_wait();
  logic [29:0] key_cached;
  logic [29:0] key_slow;
  defect_setup();
  key_cached = flow_new_key();
  key_slow = flow_new_key();
  defect_page(key_cached, 3);
  defect_page(key_slow, 4, RBER_CLEAN);
  defect_write_entry(key_cached, defect_stuck_entry(key_cached, 3, 20, 0));
  flow_submit(flow_new_tag(), key_cached, PAGE_LOWER, STEP_MASK, STEP_MASK);
  wait_idle();

  dram.set_latency(200_000, 200_000);
  for (int n = 0; n < 3; n++) begin
    flow_submit(flow_new_tag(), key_slow, PAGE_LOWER, STEP_HARD, STEP_MASK);
    wait_idle();
  end
  flow_submit(flow_new_tag(), key_cached, PAGE_MIDDLE, STEP_MASK, STEP_MASK);
  wait_idle(150_000);
  if (dram.reads_open() != 1) tb_error("the slow fill is not the one read in flight");
  defect_expect_job(defect_last_job(), STATUS_OK, 1'b1, 1'b0);
  dram.set_latency(4, 80);
  flow_finish();
endtask

// A learning job whose entry is corrupt rebuilds it, among misses of other jobs into the same set.
task automatic test_defect_learner_bad_fill();
  logic [29:0]  keys[5];
  bit           used[logic [39:0]];
  entry_beats_t beats;
  int unsigned  set;
  logic         err;
  defect_setup();
  flow_set_iter_limits(1, 20, 20, 20);
  set = $urandom_range(CACHE_SETS - 1);
  for (int round = 0; round < 3; round++) begin
    dram.set_latency(20 + 200 * round, 400 + 400 * round);
    foreach (keys[i]) begin
      keys[i] = defect_key_in_set(set, used);
      defect_page(keys[i], i + 5 * round, RBER_SOFT2);
      encode_entry(defect_stuck_entry(keys[i], i + 5 * round, 12, 0), beats);
      if (i == 0) defect_corrupt(beats, CORRUPT_FLIP, $urandom_range(ENTRY_BEATS - 1));
      defect_write_beats(model.key_entry_address(keys[i]), beats);
    end
    submit_job(flow_new_tag(), keys[0], 2'd0, STEP_HARD, STEP_SOFT2, 1'b1, err);
    if (err !== 1'b0) tb_error("JOB_SUBMIT of the learning job refused");
    for (int i = 1; i < 5; i++)
    flow_submit(flow_new_tag(), keys[i], PAGE_LOWER, STEP_MASK, STEP_MASK);
    wait_idle();
    for (int i = 0; i < 4; i++)
    defect_expect_job(model.jobs[model.jobs.size()-4+i], STATUS_OK, 1'b1, 1'b0);
    learn_expect_job(model.jobs.size() - 5, STATUS_OK, 1'b1, "learning job on a corrupt entry");
    defect_expect_stat(STAT_DEFECT_REBUILDS, round + 1);
    learn_expect_dram(keys[0]);
  end
  flow_finish();
endtask

// Fills that end while the expander serves a run of hits still get their mask.
task automatic test_defect_fill_vs_hits();
  logic [29:0] hot[2];
  logic [29:0] key;
  defect_setup();
  sink.ready_pct = 100;
  foreach (hot[i]) begin
    hot[i] = flow_new_key();
    defect_page(hot[i], 6 + i);
    defect_write_entry(hot[i], defect_stuck_entry(hot[i], 6 + i, 64, 0));
    flow_submit(flow_new_tag(), hot[i], PAGE_LOWER, STEP_MASK, STEP_MASK);
  end
  wait_idle();
  for (int n = 0; n < 8; n++) begin
    dram.set_latency(50 + 150 * n, 100 + 150 * n);
    key = flow_new_key();
    defect_page(key, 10 + n);
    defect_write_entry(key, defect_stuck_entry(key, 10 + n, 32, 0));
    flow_submit(flow_new_tag(), key, PAGE_UPPER, STEP_MASK, STEP_MASK);
    for (int i = 0; i < 5; i++)
    flow_submit(flow_new_tag(), hot[i%2], PAGE_LOWER, STEP_MASK, STEP_MASK);
  end
  flow_finish();
  foreach (model.jobs[i]) begin
    if (model.jobs[i].serial >= flow_serial_base + 2 && !model.jobs[i].cpl.flags.mask_applied)
      tb_error($sformatf("%s ran without its mask", model.jobs[i].describe()));
  end
endtask

// Results that arrive around the cycle their job leaves the slot, at a sweep of fill latencies.
task automatic test_defect_result_at_end();
  logic [29:0] key_ending;
  logic [29:0] key_next;
  defect_setup();
  sink.ready_pct = 100;
  flash.gap_pct = 0;
  for (int n = 0; n < 12; n++) begin
    key_ending = flow_new_key();
    key_next = flow_new_key();
    defect_page(key_ending, n, RBER_CLEAN);
    defect_page(key_next, n + 1);
    defect_write_entry(key_ending, defect_stuck_entry(key_ending, n, 64, 0));
    dram.set_latency(1500 + 250 * n, 1500 + 250 * n);
    flow_submit(flow_new_tag(), key_ending, PAGE_LOWER, STEP_SOFT3, STEP_MASK);
    flow_submit(flow_new_tag(), key_next, PAGE_LOWER, STEP_MASK, STEP_MASK);
    wait_idle();
    defect_expect_job(model.jobs[model.jobs.size()-2], STATUS_OK, 1'b0, 1'b0);
    defect_expect_job(defect_last_job(), STATUS_OK, 1'b0, 1'b0);
  end
  flow_finish();
endtask

`BS_TEST("defect_hit", test_defect_hit)
`BS_TEST("defect_miss", test_defect_miss)
`BS_TEST("defect_wait_fill", test_defect_wait_fill)
`BS_TEST("defect_eight_reads", test_defect_eight_reads)
`BS_TEST("defect_pinned_set", test_defect_pinned_set)
`BS_TEST("defect_corrupt", test_defect_corrupt)
`BS_TEST("defect_axi_error", test_defect_axi_error)
`BS_TEST("defect_capacity", test_defect_capacity)
`BS_TEST("defect_stuck_match", test_defect_stuck_match)
`BS_TEST("defect_slot_reuse", test_defect_slot_reuse)
`BS_TEST("defect_stale_lookup", test_defect_stale_lookup)
`ifndef BS_GATE_LEVEL
`BS_TEST("defect_stale_on_port", test_defect_stale_on_port)
`endif
`BS_TEST("defect_table_size", test_defect_table_size)
`BS_TEST("defect_reset", test_defect_reset)
`BS_TEST("defect_hit_no_cycle", test_defect_hit_no_cycle)
`BS_TEST("defect_random", test_defect_random)
`BS_TEST("defect_generation_wrap", test_defect_generation_wrap)
`BS_TEST("defect_prefetch_no_wait", test_defect_prefetch_no_wait)
`BS_TEST("defect_learner_bad_fill", test_defect_learner_bad_fill)
`BS_TEST("defect_fill_vs_hits", test_defect_fill_vs_hits)
`BS_TEST("defect_result_at_end", test_defect_result_at_end)
