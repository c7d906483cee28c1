// SETTINGS
localparam int unsigned OWED_RING_BOUND = 2 * TID_GENERATIONS + 16;  // late packet to request
localparam int unsigned OWED_RING_ROUNDS = 19;  // release offsets 0 to 126 in steps of 7
localparam int unsigned OWED_RING_TIMEOUT = 1000;
localparam int unsigned OWED_OTHER_GAP = 600;  // keeps slot 1's packet behind the late one
localparam int unsigned OWED_OFFER_SLACK = 2;  // cycles over the idle offer latency

// HELPERS
task automatic owed_setup(input int unsigned timeout);
  tid_setup();
  meet_clear_probes();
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
// carry that generation no later than one trip round the ring at two cycles a generation. Its
// own read times out again, so every round starts with all generations owed.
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

`BS_TEST("tid_ring_after_all_owed", test_tid_ring_after_all_owed)
