// SETTINGS
localparam int unsigned OWED_TIMEOUT = 400;
localparam int unsigned OWED_RING_BOUND = 130;  // first beat of a late packet to the request
localparam int unsigned OWED_RING_ROUNDS = 19;  // release offsets 0 to 126 in steps of 7
localparam int unsigned OWED_RING_TIMEOUT = 1000;
localparam int unsigned OWED_OTHER_GAP = 600;  // keeps slot 1's packet behind the late one
localparam int unsigned OWED_OFFER_SLACK = 2;  // cycles over the idle offer latency
localparam int unsigned OWED_STEPPED = 40;  // owed generations the stepping slot passes
localparam int unsigned OWED_EXPIRY_TIMEOUT = 1500;
localparam int unsigned OWED_HELD_ROUNDS = 7;
localparam int unsigned OWED_TRUNCATED_BEATS = 20;  // the later read ahead of the held beat
localparam int unsigned OWED_STALL_BEAT = 100;  // beats before the packet of slot 0 stalls

// PROBES
// The first beat of every sense packet in the count of the flash model: the cycle it is first
// offered, the cycle of its handshake and the cycle it is taken, which is the first one after the
// handshake with s_sense_tready high.
longint           owed_first_offer[logic [TID_W-1:0]];
longint           owed_first_handshake[logic [TID_W-1:0]];
longint           owed_first_taken[logic [TID_W-1:0]];
logic [TID_W-1:0] owed_holding_tid;
bit               owed_holding = 1'b0;
bit               owed_in_packet = 1'b0;
bit               owed_offering = 1'b0;

always @(posedge clk) begin
  longint now;
  now = cycle + 1;
  if (rst_n !== 1'b1) begin
    owed_holding   = 1'b0;
    owed_in_packet = 1'b0;
    owed_offering  = 1'b0;
  end else begin
    if (owed_holding && s_sense_tready === 1'b1) begin
      owed_first_taken[owed_holding_tid] = now;
      owed_holding = 1'b0;
    end
    if (s_sense_tvalid === 1'b1 && !owed_in_packet && !owed_offering) begin
      owed_first_offer[s_sense_tid] = now;
      owed_offering = 1'b1;
    end
    if (s_sense_tvalid === 1'b1 && s_sense_tready === 1'b1) begin
      if (!owed_in_packet) begin
        owed_first_handshake[s_sense_tid] = now;
        owed_holding_tid = s_sense_tid;
        owed_holding = 1'b1;
      end
      owed_in_packet = s_sense_tlast !== 1'b1;
      owed_offering  = 1'b0;
    end
  end
end

// HELPERS
task automatic owed_setup(input int unsigned timeout);
  tid_setup();
  meet_clear_probes();
  owed_first_offer.delete();
  owed_first_handshake.delete();
  owed_first_taken.delete();
  reg_write_ok(ADDR_SENSE_TIMEOUT, timeout);
  tid_quiet_channel();
endtask

// Submits a job and returns the cycle after its JOB_SUBMIT, in the count of the flash model.
task automatic owed_submit(input logic [29:0] key, output longint submitted);
  flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
  submitted = meet_apb_end[ADDR_JOB_SUBMIT] + 2;
endtask

task automatic owed_wait_request(input bs_ref_job job, input int unsigned count = 1);
  longint start = cycle;
  while (job.reads < count && cycle - start < TID_WAIT_LIMIT) @(posedge clk);
  if (job.reads < count) tb_error($sformatf("%s sent no request %0d", job.describe(), count));
endtask

function automatic int unsigned owed_ring(int value);
  return (value % int'(TID_GENERATIONS) + int'(TID_GENERATIONS)) % int'(TID_GENERATIONS);
endfunction

// The generation the model expects on the next request of a slot.
function automatic int unsigned owed_next_gen(int unsigned slot);
  int unsigned gen = model.slot_gen[slot];
  for (int step = 1; step <= int'(TID_GENERATIONS); step++) begin
    gen = owed_ring(model.slot_gen[slot] + step);
    if (!model.owed[slot][gen]) break;
  end
  return gen;
endfunction

// A job in slot 0 whose packet is held until the test releases it, so that its read times out
// and leaves its identifier owed. Returns the generation.
task automatic owed_time_out(output int unsigned gen);
  logic [29:0] key = flow_new_key();
  gen = owed_next_gen(0);
  flash.set_page(key, gen % pool_size, RBER_CLEAN);
  flash.add_fault(key, FAULT_HELD, TID_HOLD_FOREVER);
  tid_run_one(key);
  tid_expect_job(defect_last_job(), STATUS_TIMEOUT, tid_of(0, gen));
endtask

// A job in slot 0 cut short at its first beat.
task automatic owed_cut_short();
  logic [29:0] key = flow_new_key();
  int unsigned gen = owed_next_gen(0);
  flash.set_page(key, gen % pool_size, RBER_CLEAN);
  flash.add_fault(key, FAULT_TRUNCATE, 0);
  tid_run_one(key);
  tid_expect_job(defect_last_job(), STATUS_TRUNCATED, tid_of(0, gen));
endtask

// Cycles from a job's submit to the first offer of its request, with slot 0 waiting 300 cycles
// for its packet. Jobs of slots 1 and 2, the largest of three rounds. Every packet is one beat.
task automatic owed_idle_latency(output longint latency[NUM_SLOTS]);
  logic [29:0] key;
  bs_ref_job   job;
  longint      submitted;
  foreach (latency[s]) latency[s] = 0;
  flash.latency_min = 300;
  flash.latency_max = 300;
  for (int round = 0; round < 3; round++) begin
    key = flow_new_key();
    flash.set_page(key, round, RBER_CLEAN);
    flash.add_fault(key, FAULT_TRUNCATE, 0);
    flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
    wait_cycles(20);
    for (int s = 1; s < int'(NUM_SLOTS); s++) begin
      key = flow_new_key();
      flash.set_page(key, round + s, RBER_CLEAN);
      flash.add_fault(key, FAULT_TRUNCATE, 0);
      owed_submit(key, submitted);
      job = defect_last_job();
      owed_wait_request(job);
      if (job.record == null || job.record.tid.slot != s) continue;
      if (job.record.valid_cycle - submitted > latency[s])
        latency[s] = job.record.valid_cycle - submitted;
    end
    wait_idle();
  end
  flash.latency_min = 0;
  flash.latency_max = 0;
  for (int s = 1; s < int'(NUM_SLOTS); s++) begin
    $display("slot %0d: request offered %0d cycles after its submit with slot 0 reading", s,
             latency[s]);
    if (latency[s] == 0) tb_error($sformatf("no idle latency measured for slot %0d", s));
  end
endtask

// The job must have run in its slot and offered its request within the idle latency. A request
// of a lower slot accepted just before may hold it for the two cycles between requests.
task automatic owed_expect_prompt(input bs_ref_job job, input int unsigned slot,
                                  input longint submitted, input longint idle_latency,
                                  input bs_ref_job lower = null);
  longint allowed = submitted + idle_latency + OWED_OFFER_SLACK;
  if (job.record == null || job.record.tid.slot != slot) begin
    tb_error($sformatf("%s did not read in slot %0d", job.describe(), slot));
    return;
  end
  if (lower != null && lower.record != null && lower.record.accept_cycle + 2 > allowed)
    allowed = lower.record.accept_cycle + 2;
  $display("slot %0d: request offered %0d cycles after its submit", slot,
           job.record.valid_cycle - submitted);
  if (job.record.valid_cycle > allowed)
    tb_error($sformatf(
             "%s offered its request %0d cycles after its submit, %0d with slot 0 reading",
             job.describe(),
             job.record.valid_cycle - submitted,
             idle_latency
             ));
endtask

// TESTS

// Every generation of slot 0 is owed, its last one too. A job waits in slot 0 while a job of
// slot 1 runs, and the late packet of one generation is released 0 to 126 cycles after the take,
// just behind the stepping slot, just ahead of it or 20 generations behind. The request must
// carry that generation within 130 cycles of the late packet's first beat, the bound of the
// interface note. Its own read times out again, so every round starts with all generations owed.
task automatic test_tid_ring_after_all_owed();
  logic [29:0] key;
  bs_ref_job   waiting;
  bs_ref_job   other;
  longint      idle_latency[NUM_SLOTS];
  longint      submitted;
  longint      taken;
  longint      cleared;
  longint      released;
  longint      waited;
  longint      longest = 0;
  int unsigned last;
  int unsigned freed;
  int unsigned place;
  int unsigned behind = 0;
  owed_setup(OWED_RING_TIMEOUT);
  owed_idle_latency(idle_latency);

  for (int n = 0; n < int'(TID_GENERATIONS); n++) owed_time_out(last);

  for (int round = 0; round < int'(OWED_RING_ROUNDS); round++) begin
    int unsigned offset = 7 * round;
    // the slot passes about one generation every two cycles from the take
    place = owed_ring(last + 1 + offset / 2);
    case (round % 4)
      0: freed = owed_ring(place - 1);
      1: freed = owed_ring(place + 1);
      2: freed = owed_ring(place + 3);
      default: freed = owed_ring(place - 20);
    endcase
    if (freed == last) freed = owed_ring(freed + 1);

    model.slot_free_known[0] = 1'b0;
    meet_clear_probes();
    key = flow_new_key();
    flash.set_page(key, round % pool_size, RBER_CLEAN);
    flash.add_fault(key, FAULT_HELD, TID_HOLD_FOREVER);
    flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
    waiting = defect_last_job();
    meet_wait_event(meet_takes, 1000, taken);
    if (taken < 0) begin
      tb_error("the job of slot 0 was not taken");
      return;
    end
    fork
      begin
        while (cycle < taken + offset) @(posedge clk);
        released = cycle + 1;
        if (flash.release_held(1'b0, tid_of(0, freed)) != 1)
          tb_error($sformatf("no held packet of tid 0x%02h", tid_of(0, freed)));
      end
    join_none
    key = flow_new_key();
    flash.set_page(key, (round + 1) % pool_size, RBER_CLEAN);
    flash.exact_gaps[key] = '{gap: OWED_OTHER_GAP, after_beat: 0};
    owed_submit(key, submitted);
    other = defect_last_job();
    owed_wait_request(waiting);
    owed_wait_request(other);
    wait fork;
    wait_idle();

    tid_expect_job(other, STATUS_OK, other.record == null ? '0 : other.record.tid);
    owed_expect_prompt(other, 1, submitted, idle_latency[1], waiting);
    tid_expect_job(waiting, STATUS_TIMEOUT, tid_of(0, freed));
    if (waiting.record == null) return;
    cleared = model.owed_cleared[0][freed];
    waited = waiting.record.valid_cycle - cleared;
    $display(
        "round %0d: last %0d, release at %0d near %0d, generation %0d freed, offered %0d cycles after its late packet began",
        round, last, offset, place, freed, waited);
    if (cleared < released || cleared > released + 3)
      tb_error($sformatf(
               "the late packet of tid 0x%02h began %0d cycles after its release",
               tid_of(
                   0, freed
               ),
               cleared - released
               ));
    if (cleared < 0 || waited < 1 || waited > OWED_RING_BOUND)
      tb_error($sformatf(
               "slot 0 offered tid 0x%02h %0d cycles after its late packet began, at most %0d",
               waiting.record.tid,
               waited,
               OWED_RING_BOUND
               ));
    if (waited > longest) longest = waited;
    if (waited > TID_GENERATIONS) behind++;
    last = freed;
  end
  $display("ring: %0d rounds, %0d found only on the next round of the ring, at most %0d cycles",
           OWED_RING_ROUNDS, behind, longest);
  if (behind == 0) tb_error("no late packet began just behind the stepping slot");

  // every late packet, then the generation after the last one
  void'(flash.release_held());
  wait_idle();
  key = flow_new_key();
  flash.set_page(key, 3, RBER_CLEAN);
  tid_run_one(key);
  tid_expect_job(defect_last_job(), STATUS_OK, tid_of(0, last + 1));
  flow_finish();
  tid_expect_drops(TID_GENERATIONS + OWED_RING_ROUNDS);
endtask

// Outcome of one read whose first beat came near its timeout cycle, with cycles counted from
// the cycle in which the read times out unless its first beat has been taken.
typedef struct {
  tid_t    tid;
  longint  offered;
  longint  handshake;
  longint  taken;
  status_e status;
} owed_expiry_t;

// Judges a read whose job has ended. It goes on when its first beat is taken by its timeout
// cycle, SENSE_TIMEOUT cycles after the one that follows the request. Otherwise it times out and
// the packet is late, dropped and counted once.
task automatic owed_judge_expiry(input bs_ref_job job, input bs_sense_record read,
                                 input longint drops_before, input longint timeouts_before,
                                 output owed_expiry_t outcome);
  logic [31:0] drops;
  logic [31:0] timeouts;
  longint      expiry;
  bit          late;
  bit          timed_out;
  reg_read_ok(stat_register(STAT_TID_DROPS), drops);
  reg_read_ok(stat_register(STAT_TIMEOUT), timeouts);
  expiry = read.accept_cycle + 1 + OWED_EXPIRY_TIMEOUT;
  outcome.tid = read.tid;
  outcome.status = job.status;
  outcome.offered = owed_first_offer.exists(read.tid) ? owed_first_offer[read.tid] - expiry : 0;
  outcome.handshake = owed_first_handshake.exists(read.tid) ?
      owed_first_handshake[read.tid] - expiry : 0;
  outcome.taken = owed_first_taken.exists(read.tid) ? owed_first_taken[read.tid] - expiry : 0;
  late = outcome.taken > 0;
  timed_out = job.status == STATUS_TIMEOUT;
  $display(
      "expiry: tid 0x%02h, first beat offered %0d, handshake %0d, taken %0d cycles from the timeout cycle, %s, TIMEOUT %0d, TID_DROPS %0d",
      read.tid, outcome.offered, outcome.handshake, outcome.taken, job.status.name(),
      timeouts - timeouts_before, drops - drops_before);

  if (!owed_first_taken.exists(read.tid) || job.state != JOB_DONE) begin
    tb_error($sformatf("tid 0x%02h: no first beat taken or %s not done", read.tid, job.describe()));
    return;
  end
  if (timed_out != late)
    tb_error($sformatf(
             "tid 0x%02h: first beat taken %0d cycles from the timeout cycle, the read ended %s",
             read.tid,
             outcome.taken,
             job.status.name()
             ));
  if (timeouts - timeouts_before != 32'(late) || drops - drops_before != 32'(late))
    tb_error($sformatf(
             "tid 0x%02h: TIMEOUT counted %0d and TID_DROPS %0d, expected %0d each",
             read.tid,
             timeouts - timeouts_before,
             drops - drops_before,
             late
             ));
endtask

// A later read of slot 0 whose first beat is offered in the cycle before the given one, counted
// from the timeout cycle, right behind the truncated later reads of the next slots: 20 beats of
// slot 1, then one beat of slot 2 when there are two. The receiver is still retiring them then.
task automatic owed_expiry_behind(input int delta, input int unsigned count, output bit judged,
                                  output owed_expiry_t outcome);
  logic [29:0] key;
  logic [29:0] keys[$];
  bs_ref_job   job;
  bs_ref_job   ahead[$];
  logic [31:0] value;
  longint      drops_before;
  longint      timeouts_before;
  longint      ready_at;
  int unsigned beats;
  judged = 1'b0;
  reg_read_ok(stat_register(STAT_TID_DROPS), value);
  drops_before = value;
  reg_read_ok(stat_register(STAT_TIMEOUT), value);
  timeouts_before = value;
  for (int n = 0; n <= int'(count); n++) begin
    key = flow_new_key();
    flash.set_page(key, owed_ring(delta + 10 * n), RBER_SOFT2);
    if (n > 0) begin
      flash.add_fault(key, FAULT_NONE);
      flash.add_fault(key, FAULT_TRUNCATE, (n == 1) ? OWED_TRUNCATED_BEATS - 1 : 0);
    end
    flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_SOFT2);
    keys.push_back(key);
    if (n > 0) ahead.push_back(defect_last_job());
    else job = defect_last_job();
  end

  // the later read's gap, set once the first read has taken the key's plan
  owed_wait_request(job);
  flash.exact_gaps[keys[0]] = '{gap: OWED_EXPIRY_TIMEOUT + delta - 1, after_beat: 0};
  flash.open_outcome[keys[0]] = 1'b1;
  owed_wait_request(job, 2);
  if (job.records.size() < 2) return;
  ready_at = job.records[1].accept_cycle + OWED_EXPIRY_TIMEOUT + delta - 1;
  for (int n = count; n > 0; n--) begin
    beats = (n == 1) ? OWED_TRUNCATED_BEATS : 1;
    ready_at -= beats;
    if (ahead[n-1].reads != 1) tb_error("a later read went ahead of slot 0's");
    flash.first_ready_at[keys[n]] = ready_at;
  end
  foreach (ahead[i]) begin
    owed_wait_request(ahead[i], 2);
    if (ahead[i].records.size() < 2 || ahead[i].records[1].accept_cycle >= ready_at)
      tb_error($sformatf("%s asked for its later read too late", ahead[i].describe()));
  end
  wait_idle();

  foreach (ahead[i]) begin
    if (ahead[i].state != JOB_DONE || ahead[i].status != STATUS_TRUNCATED ||
        ahead[i].cpl.step != STEP_SOFT2)
      tb_error($sformatf(
               "%s ended %s in step %0d, expected a truncated 2-bit read",
               ahead[i].describe(),
               ahead[i].status.name(),
               ahead[i].cpl.step
               ));
  end
  owed_judge_expiry(job, job.records[1], drops_before, timeouts_before, outcome);
  judged = 1'b1;
endtask

// The first beat of a read of slot 0 is taken from 6 cycles before its timeout cycle to 3 after
// it, a round each. Then it is offered from 7 cycles before that cycle to 1 before, right behind
// truncated later reads of other slots, which the receiver holds it back for, inside or at the
// port. Each outcome must follow the rule, and slot 0 then goes once round the ring, where every
// generation of the rounds must be issued again.
task automatic test_tid_expiry_first_beat();
  logic [29:0]  key;
  bs_ref_job    job;
  owed_expiry_t outcomes[$];
  owed_expiry_t outcome;
  logic [31:0]  value;
  longint       drops_before;
  longint       timeouts_before;
  bit           judged;
  int unsigned  held_inside = 0;
  int unsigned  held_at_port = 0;
  int unsigned  timed_out = 0;
  int unsigned  gens[$];
  bit           issued[TID_GENERATIONS];
  owed_setup(OWED_EXPIRY_TIMEOUT);
  flash.gap_to_offer = 1'b1;

  // nothing ahead of the first beat
  for (int delta = -6; delta <= 3; delta++) begin
    key = flow_new_key();
    flash.set_page(key, owed_ring(delta), RBER_HARD);
    flash.exact_gaps[key] = '{gap: OWED_EXPIRY_TIMEOUT + delta - 1, after_beat: 0};
    flash.open_outcome[key] = 1'b1;
    reg_read_ok(stat_register(STAT_TID_DROPS), value);
    drops_before = value;
    reg_read_ok(stat_register(STAT_TIMEOUT), value);
    timeouts_before = value;
    tid_run_one(key);
    job = defect_last_job();
    if (job.record == null) continue;
    owed_judge_expiry(job, job.record, drops_before, timeouts_before, outcome);
    outcomes.push_back(outcome);
  end

  // right behind truncated later reads of slot 1, or of slots 1 and 2
  flow_set_iter_limits(1, 20, 20, 20);
  for (int round = 0; round < 2 * int'(OWED_HELD_ROUNDS); round++) begin
    owed_expiry_behind(round % OWED_HELD_ROUNDS - 6, 1 + round / OWED_HELD_ROUNDS, judged, outcome);
    if (!judged) continue;
    outcomes.push_back(outcome);
    if (outcome.handshake > outcome.offered) held_at_port++;
    if (outcome.taken > outcome.handshake + 1) held_inside++;
  end
  flow_set_iter_limits(20, 20, 20, 20);
  foreach (outcomes[i]) timed_out += outcomes[i].status == STATUS_TIMEOUT;
  $display(
      "expiry: %0d rounds, %0d timed out, first beat held back after its handshake in %0d and at the port in %0d",
      outcomes.size(), timed_out, held_inside, held_at_port);
  if (held_inside == 0 || held_at_port == 0)
    tb_error("the receiver did not hold back a first beat both inside and at the port");

  // once round the ring of slot 0
  foreach (outcomes[i]) if (outcomes[i].tid.slot == 0) gens.push_back(outcomes[i].tid.gen);
  for (int n = 1; n <= int'(TID_GENERATIONS); n++) begin
    key = flow_new_key();
    flash.set_page(key, n % pool_size, RBER_CLEAN);
    flash.add_fault(key, FAULT_TRUNCATE, 0);
    tid_run_one(key);
    job = defect_last_job();
    if (job.record != null) issued[job.record.tid.gen] = 1'b1;
  end
  foreach (gens[i]) begin
    if (!issued[gens[i]])
      tb_error($sformatf(
               "generation %0d of slot 0 was not issued again once round the ring", gens[i]));
  end
  $display("ring: %0d generations of the rounds issued again", gens.size());
  flow_finish();
  tid_expect_drops(flash.drops_sent);
endtask

// Slot 0 steps past 40 owed generations, and later waits with every generation owed, while jobs
// of slots 1 and 2 are submitted. Their requests must be offered as soon as with slot 0 reading.
task automatic test_tid_stepping_other_slot();
  logic [29:0] key;
  bs_ref_job   waiting;
  bs_ref_job   others[NUM_SLOTS];
  longint      idle_latency[NUM_SLOTS];
  longint      submitted[NUM_SLOTS];
  logic [31:0] status;
  int unsigned offered;
  int unsigned gen;
  int unsigned expected;
  owed_setup(OWED_TIMEOUT);
  owed_idle_latency(idle_latency);

  // 40 generations owed right after the slot's last one
  for (int n = 0; n < int'(OWED_STEPPED); n++) owed_time_out(gen);
  for (int n = OWED_STEPPED; n < int'(TID_GENERATIONS); n++) owed_cut_short();

  for (int phase = 0; phase < 2; phase++) begin
    if (phase == 0) expected = owed_next_gen(0);
    model.slot_free_known[0] = 1'b0;
    key = flow_new_key();
    flash.set_page(key, phase, RBER_CLEAN);
    flash.add_fault(key, FAULT_HELD, TID_HOLD_FOREVER);
    flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
    waiting = defect_last_job();
    offered = tid_offered[0];
    for (int s = 1; s < int'(NUM_SLOTS); s++) begin
      key = flow_new_key();
      flash.set_page(key, phase + s, RBER_CLEAN);
      owed_submit(key, submitted[s]);
      others[s] = defect_last_job();
    end
    for (int s = 1; s < int'(NUM_SLOTS); s++) owed_wait_request(others[s]);
    $display("%s: slot 0 offered in %0d cycles so far", phase == 0 ? "stepping" : "all owed",
             tid_offered[0] - offered);
    for (int s = 1; s < int'(NUM_SLOTS); s++) begin
      owed_expect_prompt(others[s], s, submitted[s], idle_latency[s], s > 1 ? others[s-1] : null);
      if (waiting.record != null && others[s].record != null &&
          waiting.record.valid_cycle < others[s].record.valid_cycle)
        tb_error($sformatf(
                 "slot 0 offered its request before slot %0d, so it did not step meanwhile", s));
    end

    if (phase == 0) begin
      // this job's generation and the rest owed too
      owed_wait_request(waiting);
      wait_idle();
      tid_expect_job(waiting, STATUS_TIMEOUT, tid_of(0, expected));
      for (int n = OWED_STEPPED + 1; n < int'(TID_GENERATIONS); n++) owed_time_out(gen);
      expected = owed_ring(gen - 20);
    end else begin
      for (int s = 1; s < int'(NUM_SLOTS); s++) begin
        longint start = cycle;
        while (others[s].state != JOB_DONE && cycle - start < TID_WAIT_LIMIT) @(posedge clk);
      end
      wait_cycles(4 * OWED_TIMEOUT);
      reg_read_ok(ADDR_STATUS, status);
      if (tid_offered[0] != offered || waiting.reads != 0 || !status[2])
        tb_error($sformatf(
                 "slot 0 offered a request in %0d cycles with every generation owed, STATUS 0x%08h",
                 tid_offered[0] - offered,
                 status
                 ));
      for (int s = 1; s < int'(NUM_SLOTS); s++) begin
        if (others[s].state != JOB_DONE || others[s].status != STATUS_OK)
          tb_error($sformatf("%s did not end OK while slot 0 waited", others[s].describe()));
      end
      if (flash.release_held(1'b0, tid_of(0, expected)) != 1)
        tb_error($sformatf("no held packet of tid 0x%02h", tid_of(0, expected)));
      owed_wait_request(waiting);
      wait_idle();
      tid_expect_job(waiting, STATUS_TIMEOUT, tid_of(0, expected));
    end
  end
  void'(flash.release_held());
  flow_finish();
  tid_expect_drops(TID_GENERATIONS + 1);
endtask

// Slot 0's packet stalls after 100 beats, and slot 1's request is taken in the cycle of that
// hundredth beat, so both timers end in one cycle. Both reads must time out and count twice.
// Slot 1's packet is held, so its identifier stays owed while 64 pairs of jobs take both slots
// round the ring. Slot 0's identifier must come round again and slot 1's must be skipped.
task automatic test_tid_two_timeouts();
  logic [29:0] key;
  logic [29:0] key_stalled;
  logic [29:0] key_held;
  bs_ref_job   stalled;
  bs_ref_job   held;
  bs_ref_job   job;
  logic [31:0] value;
  bit          issued[NUM_SLOTS][TID_GENERATIONS];
  int unsigned gen_stalled;
  int unsigned gen_held;
  longint      beat_cycle;
  int unsigned beats;
  owed_setup(OWED_TIMEOUT);

  key_stalled = flow_new_key();
  key_held = flow_new_key();
  flash.set_page(key_stalled, 1, RBER_CLEAN);
  flash.set_page(key_held, 2, RBER_CLEAN);
  flash.exact_gaps[key_stalled] = '{gap: 2 * OWED_TIMEOUT, after_beat: OWED_STALL_BEAT};
  flash.add_fault(key_held, FAULT_HELD, TID_HOLD_FOREVER);
  flow_submit(flow_new_tag(), key_stalled, PAGE_LOWER, STEP_HARD, STEP_HARD);
  stalled = defect_last_job();
  owed_wait_request(stalled);
  flash.ready_with_beat = OWED_STALL_BEAT;
  flow_submit(flow_new_tag(), key_held, PAGE_LOWER, STEP_HARD, STEP_HARD);
  held = defect_last_job();
  owed_wait_request(held);
  beat_cycle = stalled.record.last_activity;
  beats = stalled.record.beats_sent;
  flash.req_ready_pct = 100;
  wait_idle();

  tid_expect_job(stalled, STATUS_TIMEOUT, tid_of(0, 1));
  tid_expect_job(held, STATUS_TIMEOUT, tid_of(1, 1));
  if (stalled.record == null || held.record == null) return;
  gen_stalled = stalled.record.tid.gen;
  gen_held = held.record.tid.gen;
  $display("two timeouts: slot 0 beat %0d taken in %0d, slot 1 armed in %0d", beats, beat_cycle,
           held.record.accept_cycle);
  if (held.record.accept_cycle != beat_cycle || beats != OWED_STALL_BEAT)
    tb_error("slot 1's request was not taken in the cycle of slot 0's last beat before the stall");
  reg_read_ok(stat_register(STAT_TIMEOUT), value);
  if (value != 2) tb_error($sformatf("TIMEOUT counts %0d for two reads that timed out", value));
  reg_read_ok(stat_register(STAT_TID_DROPS), value);
  if (value != 0) tb_error($sformatf("TID_DROPS counts %0d before the late packet", value));

  // pairs: slot 0 reads after 150 idle cycles, slot 1 is cut short at once
  for (int n = 0; n < int'(TID_GENERATIONS); n++) begin
    key = flow_new_key();
    flash.set_page(key, n % pool_size, RBER_CLEAN);
    flash.exact_gaps[key] = '{gap: 150, after_beat: 0};
    flash.add_fault(key, FAULT_TRUNCATE, 0);
    flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
    key = flow_new_key();
    flash.set_page(key, (n + 1) % pool_size, RBER_CLEAN);
    flash.add_fault(key, FAULT_TRUNCATE, 0);
    flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
    wait_idle();
    for (int i = model.jobs.size() - 2; i < model.jobs.size(); i++) begin
      job = model.jobs[i];
      if (job.record != null && job.record.tid.slot < NUM_SLOTS)
        issued[job.record.tid.slot][job.record.tid.gen] = 1'b1;
    end
  end
  if (!issued[0][gen_stalled])
    tb_error($sformatf(
             "generation %0d of slot 0 was not issued again after its timeout", gen_stalled));
  if (issued[1][gen_held])
    tb_error($sformatf(
             "generation %0d of slot 1 was issued while its late packet was owed", gen_held));
  $display("ring: %0d generations skipped", model.generations_skipped);
  if (model.generations_skipped != 1)
    tb_error($sformatf("%0d generations skipped, one expected", model.generations_skipped));

  void'(flash.release_held());
  flow_finish();
  tid_expect_drops(1);
endtask

`BS_TEST("tid_ring_after_all_owed", test_tid_ring_after_all_owed)
`BS_TEST("tid_expiry_first_beat", test_tid_expiry_first_beat)
`BS_TEST("tid_stepping_other_slot", test_tid_stepping_other_slot)
`BS_TEST("tid_two_timeouts", test_tid_two_timeouts)
