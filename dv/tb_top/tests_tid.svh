// SETTINGS
localparam int unsigned TID_GENERATIONS = 1 << GEN_W;
localparam int unsigned TID_HOLD_FOREVER = 32'h7FFF_FFFF;  // released only by the test
localparam int unsigned TID_WRAP_TIMEOUT = 1500;
localparam int unsigned TID_WRAP_OWN_GAP = 400;  // from B's acceptance to its own packet
localparam int unsigned TID_STATUS_SLACK = 64;  // from a timeout to its status beat
localparam int unsigned TID_RANDOM_JOBS = 600;
localparam int unsigned TID_RANDOM_TIMEOUT = 2000;
localparam int unsigned TID_RANDOM_HOLD_MAX = 200;  // later requests of the slot
localparam int unsigned TID_OWED_TIMEOUT = 1000;  // above two hard packets back to back
localparam int unsigned TID_OWED_OTHERS = 6;  // jobs of slots 1 and 2 while slot 0 waits
localparam longint TID_WAIT_LIMIT = 400_000;  // cycles a wait may take before it hangs

// PROBES
// Cycles in which each slot offers a request, and the identifiers of the scheduler's lookups in
// the order the cache takes them.
bit               tid_probe_on = 1'b0;
int unsigned      tid_offered[NUM_SLOTS];
logic [TID_W-1:0] tid_lookups[NUM_SLOTS][$];

always @(posedge clk) begin
  tid_t id;
  if (tid_probe_on && rst_n === 1'b1) begin
    if (sense_req_valid === 1'b1) begin
      id = sense_req_tid;
      if (id.slot < NUM_SLOTS) tid_offered[id.slot]++;
    end
    if (dut.defect_link.lookup_valid === 1'b1 && dut.defect_link.lookup_ready === 1'b1 &&
        dut.defect_link.lookup_prefetch !== 1'b1) begin
      id = dut.defect_link.lookup_tid;
      if (id.slot < NUM_SLOTS) tid_lookups[id.slot].push_back(id);
      else tb_error($sformatf("defect lookup with tid 0x%02h", id));
    end
  end
end

// HELPERS
task automatic tid_setup();
  flow_setup();
  foreach (tid_offered[s]) tid_offered[s] = 0;
  foreach (tid_lookups[s]) tid_lookups[s].delete();
  tid_probe_on = 1'b1;
endtask

// Answers at once, with no gap, no backpressure and every request taken.
task automatic tid_quiet_channel();
  flash.latency_min = 0;
  flash.latency_max = 0;
  flash.gap_pct = 0;
  flash.req_ready_pct = 100;
  sink.ready_pct = 100;
endtask

function automatic logic [TID_W-1:0] tid_of(int unsigned slot, int unsigned gen);
  return {SLOT_W'(slot), GEN_W'(gen)};
endfunction

task automatic tid_expect_job(input bs_ref_job job, input status_e status,
                              input logic [TID_W-1:0] tid);
  if (job.state != JOB_DONE) begin
    tb_error($sformatf("%s not done (%s)", job.describe(), job.state.name()));
    return;
  end
  if (job.status != status || job.cpl.step != job.first_step)
    tb_error($sformatf(
             "%s ended %s in step %0d, expected %s in step %0d",
             job.describe(),
             job.status.name(),
             job.cpl.step,
             status.name(),
             job.first_step
             ));
  if (job.record == null || job.record.tid != tid)
    tb_error($sformatf(
             "%s read with tid 0x%02h, expected 0x%02h",
             job.describe(),
             (job.record == null) ? 8'hFF : job.record.tid,
             tid
             ));
endtask

task automatic tid_expect_drops(input longint unsigned wanted);
  logic [31:0] value;
  reg_read_ok(stat_register(STAT_TID_DROPS), value);
  if (value != 32'(wanted) || flash.drops_sent != wanted)
    tb_error($sformatf(
             "TID_DROPS is %0d and the flash model sent %0d packets to drop, expected %0d",
             value,
             flash.drops_sent,
             wanted
             ));
endtask

// Waits until a job is done, the block idle and the flash model has sent all but held packets.
task automatic tid_run_one(input logic [29:0] key, input step_e step = STEP_HARD);
  flow_submit(flow_new_tag(), key, PAGE_LOWER, step, step);
  wait_idle();
endtask

// Each lookup must carry the identifier of the 3-bit request it was sent for, skipped
// generations included, slot by slot in request order.
task automatic tid_check_lookups();
  bs_sense_record expected[NUM_SLOTS][$];
  int unsigned    checked = 0;
  bs_sense_record read;
  int             place;
  foreach (model.jobs[i]) begin
    if (model.jobs[i].last_step != STEP_MASK) continue;
    foreach (model.jobs[i].records[r]) begin
      read = model.jobs[i].records[r];
      if (read.mode != READ_SOFT3 || read.tid.slot >= NUM_SLOTS) continue;
      place = expected[read.tid.slot].size();
      while (place > 0 && expected[read.tid.slot][place-1].serial > read.serial) place--;
      expected[read.tid.slot].insert(place, read);
    end
  end
  foreach (expected[s]) begin
    if (expected[s].size() != tid_lookups[s].size())
      tb_error($sformatf(
               "slot %0d: %0d lookups taken, %0d 3-bit requests of mask jobs",
               s,
               tid_lookups[s].size(),
               expected[s].size()
               ));
    for (int n = 0; n < expected[s].size(); n++) begin
      if (n >= tid_lookups[s].size()) break;
      if (tid_lookups[s][n] != expected[s][n].tid) begin
        tb_error($sformatf(
                 "slot %0d: lookup %0d carries tid 0x%02h, its request 0x%02h",
                 s,
                 n,
                 tid_lookups[s][n],
                 expected[s][n].tid
                 ));
        break;
      end
      checked++;
    end
  end
  $display("lookups: %0d identifiers checked against their requests", checked);
endtask

// TESTS

// A late packet of slot 0 arrives once the slot's generation has come round to its identifier,
// in the cycle after the next request of the slot is taken. Every job runs alone in slot 0.
task automatic test_tid_wrap_late();
  logic [29:0]       key_a;
  logic [29:0]       key_b;
  logic [29:0]       key;
  bs_ref_job         job_a;
  bs_ref_job         job_b;
  bs_out_packet      packet_b;
  longint            waited;
  int unsigned       wrong;
  int unsigned       foreign;
  logic [BEAT_W-1:0] beat;
  tid_setup();
  reg_write_ok(ADDR_SENSE_TIMEOUT, TID_WRAP_TIMEOUT);
  tid_quiet_channel();

  // A times out, its packet held for 64 later requests of slot 0
  key_a = flow_new_key();
  flash.set_page(key_a, 1, RBER_CLEAN);
  flash.add_fault(key_a, FAULT_HELD, TID_GENERATIONS);
  tid_run_one(key_a);
  job_a = defect_last_job();
  tid_expect_job(job_a, STATUS_TIMEOUT, tid_of(0, 1));
  waited = job_a.done_cycle - job_a.record.accept_cycle;
  if (waited < TID_WRAP_TIMEOUT || waited > TID_WRAP_TIMEOUT + TID_STATUS_SLACK)
    tb_error($sformatf("A's status beat %0d cycles after its request", waited));

  // 63 jobs, each cut short by a one-beat packet
  for (int n = 2; n <= TID_GENERATIONS; n++) begin
    key = flow_new_key();
    flash.set_page(key, 3, RBER_CLEAN);
    flash.add_fault(key, FAULT_TRUNCATE, 0);
    tid_run_one(key);
    tid_expect_job(defect_last_job(), STATUS_TRUNCATED, tid_of(0, n));
  end

  // B, with A's late packet first and its own packet 400 cycles after the request
  key_b = flow_new_key();
  flash.set_page(key_b, 2, RBER_CLEAN);
  flash.exact_gaps[key_b] = '{gap: TID_WRAP_OWN_GAP, after_beat: 0};
  tid_run_one(key_b);
  job_b = defect_last_job();
  if (job_b.record == null) begin
    tb_error("B sent no request");
    return;
  end
  $display("A tid 0x%02h, B tid 0x%02h, %0d generations skipped", job_a.record.tid,
           job_b.record.tid, model.generations_skipped);
  if (job_b.record.tid == job_a.record.tid)
    tb_error($sformatf(
             "B's request carries tid 0x%02h, whose late packet was owed", job_b.record.tid));
  tid_expect_job(job_b, STATUS_OK, job_b.record.tid);
  if (job_a.record.beats_sent != PLANE_BEATS ||
      job_a.record.start_cycle != job_b.record.accept_cycle)
    tb_error($sformatf(
             "A's late packet of %0d beats driven from cycle %0d, B's request taken in %0d",
             job_a.record.beats_sent,
             job_a.record.start_cycle + 1,
             job_b.record.accept_cycle
             ));
  if (flash.exact_gap_reads != 1) tb_error("B's own packet did not follow 400 idle cycles");

  // every data beat of B against B's own word
  packet_b = null;
  foreach (sink.captured[i]) if (sink.captured[i].tid == job_b.tag) packet_b = sink.captured[i];
  if (packet_b == null || packet_b.data.size() != OUT_BEATS) begin
    tb_error($sformatf("B sent %0d beats", (packet_b == null) ? 0 : packet_b.data.size()));
  end else begin
    wrong = 0;
    foreign = 0;
    for (int b = 0; b < DATA_BEATS; b++) begin
      beat = packet_b.data[b];
      if (beat != plane_beat(job_b.record.word, b)) wrong++;
      if (beat == plane_beat(job_a.record.word, b)) foreign++;
    end
    if (wrong != 0)
      tb_error($sformatf(
               "%0d of B's %0d data beats differ from B's word, %0d equal A's",
               wrong,
               DATA_BEATS,
               foreign
               ));
  end
  flow_finish();
  tid_expect_drops(1);
endtask

// Late packets of every slot, held past the timeout and sent after 0 to 200 later requests of
// their slot in random order, among hard, 2-bit and 3-bit jobs with other faults and delays.
task automatic test_tid_late_random();
  logic [29:0]    key;
  logic [7:0]     tag;
  logic           err;
  int unsigned    rates[5] = '{RBER_CLEAN, RBER_CLEAN, RBER_HARD, RBER_HARD, RBER_SOFT2};
  bs_sense_record reads[NUM_SLOTS][$];
  int unsigned    held[NUM_SLOTS];
  int unsigned    came_round[NUM_SLOTS];
  int unsigned    later;
  int unsigned    most_later = 0;
  longint         start;
  tid_setup();
  reg_write_ok(ADDR_SENSE_TIMEOUT, TID_RANDOM_TIMEOUT);
  flow_set_iter_limits(4, 6, 6, 4);

  for (int n = 0; n < int'(TID_RANDOM_JOBS); n++) begin
    step_e       first_step = step_e'($urandom_range(2));
    step_e       last_step = step_e'($urandom_range(3, first_step));
    int unsigned pick = $urandom_range(99);
    if (n % 40 == 0) begin
      flow_randomize_traffic();
      if (n % 80 == 0) begin
        flash.latency_min = 0;
        flash.latency_max = 0;
        flash.gap_pct = 0;
      end
    end
    key = flow_new_key();
    tag = flow_new_tag();
    flash.set_page(key, $urandom_range(pool_size - 1), rates[$urandom_range(4)]);
    if (pick < 4) begin
      // sent once the slot's generation comes round to it, if nothing else is ready
      flash.add_fault(key, FAULT_HELD, TID_GENERATIONS);
    end else if (pick < 16) begin
      flash.add_fault(key, FAULT_HELD, $urandom_range(TID_RANDOM_HOLD_MAX));
    end else if (pick < 70) begin
      flash.add_fault(key, FAULT_TRUNCATE, $urandom_range(3));
    end else if (pick < 73) begin
      flash.add_fault(key, FAULT_STALL, $urandom_range(1000, 50));
    end else if (pick < 76) begin
      flash.add_fault(key, FAULT_WRONG_TID, 0);
    end else if (pick < 79) begin
      flash.add_fault(key, FAULT_LATE);
    end else if (pick < 85) begin
      // the late packet of a later step
      flash.add_fault(key, FAULT_NONE);
      flash.add_fault(key, FAULT_HELD, $urandom_range(TID_RANDOM_HOLD_MAX));
    end
    while (model.queued.size() >= JOB_QUEUE_DEPTH - 1) @(posedge clk);
    submit_job(tag, key, 2'($urandom_range(3)), first_step, last_step, 1'b0, err);
    if (err !== 1'b0) tb_error("JOB_SUBMIT refused");
  end
  start = cycle;
  while (model.outstanding() > 0 && cycle - start < TID_WAIT_LIMIT) @(posedge clk);
  $display("%0d held packets released at the end", flash.release_held());
  flow_finish();
  tid_expect_drops(flash.drops_sent);
  tid_check_lookups();

  // later requests of its slot before each held packet
  foreach (model.jobs[i]) begin
    foreach (model.jobs[i].records[r]) begin
      if (model.jobs[i].records[r].tid.slot < NUM_SLOTS)
        reads[model.jobs[i].records[r].tid.slot].push_back(model.jobs[i].records[r]);
    end
  end
  foreach (reads[s]) begin
    held[s] = 0;
    came_round[s] = 0;
    for (int r = 0; r < reads[s].size(); r++) begin
      if (reads[s][r].fault.kind != FAULT_HELD) continue;
      held[s]++;
      later = 0;
      for (int q = 0; q < reads[s].size(); q++) begin
        if (reads[s][q].accept_cycle > reads[s][r].accept_cycle &&
            reads[s][q].accept_cycle < reads[s][r].start_cycle)
          later++;
      end
      if (later >= TID_GENERATIONS) came_round[s]++;
      if (later > most_later) most_later = later;
    end
    $display("slot %0d: %0d requests, %0d held, %0d sent after the generation came round", s,
             reads[s].size(), held[s], came_round[s]);
    if (came_round[s] == 0)
      tb_error($sformatf("slot %0d: no held packet outlived 64 later requests of its slot", s));
  end
  $display("held: %0d reads, %0d packets sent, at most %0d later requests, %0d generations skipped",
           flash.held_reads, flash.held_sent, most_later, model.generations_skipped);
  if (flash.held_sent != flash.held_reads)
    tb_error($sformatf("%0d of %0d held packets sent", flash.held_sent, flash.held_reads));
  if (model.generations_skipped == 0) tb_error("no generation was skipped");
endtask

// 63 reads of slot 0 time out and their packets are held. Once every generation of slot 0 but
// its last is owed, its next request waits while slots 1 and 2 run, until one late packet frees
// its generation.
task automatic test_tid_all_owed();
  logic [29:0] key;
  logic [29:0] key_wait;
  bs_ref_job   held_job[TID_GENERATIONS];
  bs_ref_job   waiting;
  bs_ref_job   job;
  logic [31:0] status;
  int unsigned offered;
  int unsigned first_other;
  int unsigned freed;
  longint      start;
  tid_setup();
  reg_write_ok(ADDR_SENSE_TIMEOUT, TID_OWED_TIMEOUT);
  tid_quiet_channel();

  for (int n = 1; n < TID_GENERATIONS; n++) begin
    key = flow_new_key();
    flash.set_page(key, n % pool_size, RBER_CLEAN);
    flash.add_fault(key, FAULT_HELD, TID_HOLD_FOREVER);
    tid_run_one(key);
    held_job[n] = defect_last_job();
    tid_expect_job(held_job[n], STATUS_TIMEOUT, tid_of(0, n));
  end

  // generation 0 was never owed
  key = flow_new_key();
  flash.set_page(key, 0, RBER_CLEAN);
  flash.add_fault(key, FAULT_TRUNCATE, 0);
  tid_run_one(key);
  tid_expect_job(defect_last_job(), STATUS_TRUNCATED, tid_of(0, 0));

  // The job waiting in slot 0 is not seen by the model until its request, so the model must not
  // take slot 0 for free meanwhile.
  model.slot_free_known[0] = 1'b0;
  key_wait = flow_new_key();
  flash.set_page(key_wait, 1, RBER_CLEAN);
  flow_submit(flow_new_tag(), key_wait, PAGE_LOWER, STEP_HARD, STEP_HARD);
  waiting = defect_last_job();
  start = cycle;
  do reg_read_ok(ADDR_STATUS, status); while (status[12:8] != 0 && cycle - start < TID_WAIT_LIMIT);
  if (status[12:8] != 0 || !status[2])
    tb_error($sformatf("STATUS 0x%08h, the job was not taken", status));
  offered = tid_offered[0];

  // slots 1 and 2 go on
  first_other = model.jobs.size();
  for (int n = 0; n < int'(TID_OWED_OTHERS); n++) begin
    key = flow_new_key();
    flash.set_page(key, 2 + n, RBER_HARD);
    flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
  end
  start = cycle;
  while (model.jobs[model.jobs.size()-1].state != JOB_DONE && cycle - start < TID_WAIT_LIMIT)
    @(posedge clk);
  wait_cycles(4 * TID_OWED_TIMEOUT);
  for (int i = first_other; i < model.jobs.size(); i++) begin
    job = model.jobs[i];
    if (job.state != JOB_DONE || job.status != STATUS_OK || job.slot == 0)
      tb_error($sformatf(
               "%s in slot %0d ended %s (%s) while slot 0 waited",
               job.describe(),
               job.slot,
               job.status.name(),
               job.state.name()
               ));
  end
  if (tid_offered[0] != offered || waiting.reads != 0)
    tb_error($sformatf(
             "slot 0 offered a request in %0d cycles while 63 generations were owed",
             tid_offered[0] - offered
             ));

  // one late packet frees its generation
  freed = $urandom_range(TID_GENERATIONS - 1, 1);
  if (flash.release_held(1'b0, tid_of(0, freed)) != 1)
    tb_error($sformatf("no held packet of tid 0x%02h", tid_of(0, freed)));
  start = cycle;
  while (waiting.state != JOB_DONE && cycle - start < TID_WAIT_LIMIT) @(posedge clk);
  tid_expect_job(waiting, STATUS_OK, tid_of(0, freed));
  if (waiting.record != null && waiting.record.valid_cycle <= held_job[freed].record.start_cycle)
    tb_error($sformatf(
             "slot 0 offered tid 0x%02h from cycle %0d, its late packet began in cycle %0d",
             waiting.record.tid,
             waiting.record.valid_cycle,
             held_job[freed].record.start_cycle + 1
             ));

  // the rest of the late packets, then the generation after the freed one
  void'(flash.release_held());
  wait_idle();
  key = flow_new_key();
  flash.set_page(key, 3, RBER_CLEAN);
  tid_run_one(key);
  tid_expect_job(defect_last_job(), STATUS_OK, tid_of(0, freed + 1));
  flow_finish();
  tid_expect_drops(TID_GENERATIONS - 1);
endtask

`BS_TEST("tid_wrap_late", test_tid_wrap_late)
`BS_TEST("tid_late_random", test_tid_late_random)
`BS_TEST("tid_all_owed", test_tid_all_owed)
