// PROBES
// Cycles of the job take and completion push inside the block, and of the judging cycle and the
// end of every APB transfer. The meeting tests sweep a transfer across an event and use them to
// show that the exact coincidence happened.
longint meet_takes[$];
longint meet_pushes[$];
longint meet_read_ends[$];
longint meet_apb_judged[logic [15:0]];
longint meet_apb_end[logic [15:0]];
logic   meet_apb_error[logic [15:0]];

always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    if (dut.job_link.job_valid === 1'b1 && dut.job_link.job_ready === 1'b1)
      meet_takes.push_back(cycle);
    if (dut.job_link.cpl_valid === 1'b1 && dut.job_link.cpl_ready === 1'b1)
      meet_pushes.push_back(cycle);
    if (dut.rx_link.done_valid === 1'b1) meet_read_ends.push_back(cycle);
    // the interface note places the judging cycle right after the setup phase
    if (psel === 1'b1 && penable === 1'b0) meet_apb_judged[paddr] = cycle + 1;
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
      meet_apb_end[paddr]   = cycle;
      meet_apb_error[paddr] = pslverr;
    end
  end
end

function automatic void meet_clear_probes();
  meet_takes.delete();
  meet_pushes.delete();
  meet_read_ends.delete();
  meet_apb_judged.delete();
  meet_apb_end.delete();
  meet_apb_error.delete();
endfunction

// Waits until the probe queue holds an entry. Returns its cycle, or -1.
task automatic meet_wait_event(ref longint events[$], input int unsigned limit, output longint at);
  for (int n = 0; n < int'(limit) && events.size() == 0; n++) @(posedge clk);
  at = (events.size() == 0) ? -1 : events[0];
endtask

task automatic meet_expect_coincidence(string what, int unsigned hits);
  if (hits == 0) tb_error({what, ": the sweep never met the event in its own cycle"});
  else $display("%s: met in the same cycle in %0d runs", what, hits);
endtask

// A status-only job whose read is cut short, so that its packet is a single beat.
task automatic meet_truncated_job(output logic [29:0] key);
  key = flow_new_key();
  flash.set_page(key, $urandom_range(pool_size - 1), RBER_HARD);
  flash.add_fault(key, FAULT_TRUNCATE, $urandom_range(200, 10));
  flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
endtask

// Holds the status beat of the next packet until released on a falling edge, so that its
// completion is pushed a fixed time after the release.
task automatic meet_hold_status_beat();
  sink.hold = 1'b1;
  for (int n = 0; n < 200_000 && !(m_out_tvalid === 1'b1 && m_out_tlast === 1'b1); n++)
    @(posedge clk);
  if (m_out_tvalid !== 1'b1) tb_error("no status beat arrived to hold");
  wait_cycles(4);
endtask

task automatic meet_release_status_beat();
  @(negedge clk);
  sink.hold = 1'b0;
endtask

task automatic meet_begin();
  flow_setup(1'b0);
  sink.ready_pct = 100;
  apb.idle_max = 0;
  flash.gap_pct = 0;
  flash.latency_min = 8;
  flash.latency_max = 8;
endtask

// Leaves the block idle with statistics and interrupt status as the model has them.
task automatic meet_end();
  logic [31:0] entry;
  bit          got;
  sink.hold = 1'b0;
  apb.idle_max = 3;
  auto_pop = 1'b1;
  wait_idle();
  reg_write_ok(ADDR_STAT_CLEAR, 32'h1);
  reg_write_ok(ADDR_IRQ_STATUS, 32'hE);
  model.sense_error = 1'b0;
  check_stats();
endtask

// SENSE TIMEOUT AT ITS LIMIT
// Gaps of exactly SENSE_TIMEOUT - 1, SENSE_TIMEOUT and SENSE_TIMEOUT + 1 idle cycles, before the
// first beat and in mid-packet. A read times out once SENSE_TIMEOUT cycles pass without a beat.
// Each read starts from a reset, so that a wrong outcome cannot spill into the next one.
task automatic test_flow_timeout_edges();
  int unsigned timeout = $urandom_range(900, 300);
  int unsigned planned = 0;
  flow_setup();
  for (int mid = 0; mid < 2; mid++) begin
    for (int delta = -1; delta <= 1; delta++) begin
      logic [29:0] key = flow_new_key();
      bs_ref_job   job;
      int unsigned gap = timeout + delta;
      int unsigned after = mid ? $urandom_range(286, 1) : 0;
      int unsigned exact_before = flash.exact_gap_reads;
      reset_dut(2);
      flow_setup();
      flash.gap_pct = 0;
      sink.ready_pct = 100;
      reg_write_ok(ADDR_SENSE_TIMEOUT, timeout);
      flash.set_page(key, $urandom_range(pool_size - 1), RBER_HARD);
      flash.exact_gaps[key] = '{gap: gap, after_beat: after};
      flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
      wait_idle(20 * timeout + 50_000);
      job = model.jobs[model.jobs.size()-1];
      planned++;
      if (flash.exact_gap_reads != exact_before + 1)
        tb_error($sformatf("gap of %0d cycles after beat %0d was not sent as planned", gap, after));
      if (job.status != ((delta < 0) ? STATUS_OK : STATUS_TIMEOUT))
        tb_error($sformatf(
                 "gap of %0d cycles with SENSE_TIMEOUT %0d after beat %0d: model says %s",
                 gap,
                 timeout,
                 after,
                 job.status.name()
                 ));
      $display("timeout edges: gap %0d, SENSE_TIMEOUT %0d, after beat %0d, %s, %0d errors so far",
               gap, timeout, after, job.status.name(), tb_errors);
      check_stats();
    end
  end
  flow_finish();
endtask

// HAZARD STALLS AT THE TOP LEVEL
// The reordered schedules of the decoder tests make the decoder wait. Jobs run one at a time so
// that every frame runs alone and STALL_CYCLES is exact, then back to back for a lower bound.
task automatic gaps_load_image(matrix_entry_t image[$]);
  logic [31:0] status;
  int unsigned polls = 0;
  wait_not_busy();
  foreach (image[e]) reg_write_ok(ADDR_MATRIX + 16'(4 * e), 32'(image[e]));
  reg_write_ok(ADDR_MATRIX_COMMIT, 32'h1);
  do begin
    reg_read_ok(ADDR_MATRIX_STATUS, status);
    polls++;
  end while (status[1] && polls < POLL_LIMIT);
  if (!status[0]) tb_error($sformatf("reordered matrix not valid, MATRIX_STATUS 0x%08h", status));
endtask

task automatic test_flow_hazard_top();
  logic [31:0]   entries[$];
  matrix_entry_t team[$];
  matrix_entry_t image[$];
  logic [29:0]   key;
  logic [7:0]    tag;
  tb_decoder_pkg::tb_rng rng = new(seed);
  flow_setup();
  void'(read_matrix_file(matrix_path, entries));
  foreach (entries[e]) team.push_back(matrix_entry_t'(entries[e][MATRIX_ENTRY_W-1:0]));
  tb_decoder_pkg::hazard_schedule(team, image);
  gaps_load_image(image);
  reg_write_ok(ADDR_STAT_CLEAR, 32'h1);

  // frames alone: early termination on and off, every read mode
  for (int n = 0; n < 6; n++) begin
    if (n == 3) begin
      flow_set_iter_limits(4, 3, 2, 2);
      reg_write_ok(ADDR_DEC_CFG, 32'h0000_0002);
    end
    flow_job((n % 3 == 0) ? RBER_HARD : (n % 3 == 1) ? RBER_SOFT2 : RBER_SOFT3, STEP_HARD,
             STEP_SOFT3, key, tag);
    wait_idle();
    check_stats();
  end
  if (order.stall_exact == 0) tb_error("the reordered matrix gave no stall in frames alone");
  if (order.stall_unknown != 0) tb_error("a frame of the first part did not run alone");

  // back to back, bounded below
  reg_write_ok(ADDR_DEC_CFG, 32'h0000_0101);
  flow_set_iter_limits(20, 20, 20, 20);
  flow_randomize_traffic();
  for (int n = 0; n < 6; n++) flow_job(RBER_HARD, STEP_HARD, STEP_MASK, key, tag);
  flow_finish();

  // other shapes of matrix, on which the pool's words do not decode
  for (int style = 0; style < 3; style++) begin
    tb_decoder_pkg::random_matrix(rng, style, image, MAX_COLUMN_WEIGHT);
    gaps_load_image(image);
    reg_write_ok(ADDR_STAT_CLEAR, 32'h1);
    flow_set_iter_limits(2, 2, 1, 1);
    for (int n = 0; n < 2; n++) begin
      flow_job(RBER_HARD, STEP_HARD, STEP_SOFT2, key, tag);
      wait_idle();
      check_stats();
    end
  end
  $display("hazard: %0d stall cycles predicted over %0d frames alone", order.stall_exact,
           order.frames_alone);
  flow_set_iter_limits(20, 20, 20, 20);
  load_matrix(matrix_path);
endtask

// CONTESTED ORDER
// The output sink holds its first beat while every slot finishes its decode, so that slots queue
// for the formatter and the order monitor has a choice to judge.
task automatic test_flow_order_contested();
  logic [29:0] key;
  logic [7:0]  tag;
  int unsigned contested_before;
  flow_setup();
  flow_randomize_traffic();
  sink.ready_pct = 100;
  contested_before = order.drains_contested;
  for (int round = 0; round < 6; round++) begin
    sink.hold = 1'b1;
    for (int n = 0; n < 3; n++) begin
      if (round % 2 == 1 && n == 1) begin
        key = flow_new_key();
        flash.set_page(key, n, RBER_HARD);
        flash.add_fault(key, FAULT_TRUNCATE, $urandom_range(200, 10));
        flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
      end else begin
        flow_job((n == 2) ? RBER_SOFT2 : RBER_HARD, STEP_HARD, STEP_SOFT3, key, tag);
      end
    end
    wait_cycles($urandom_range(40_000, 25_000));
    sink.hold = 1'b0;
    wait_idle();
  end
  flow_finish();
  if (order.drains_contested == contested_before)
    tb_error("no formatter command was served with another slot waiting");
endtask

// STATISTIC SATURATION
// Every statistic is preloaded a few counts under its ceiling, then jobs of every kind run one
// at a time and every statistic is read after each of them. A counter must follow the model up to
// 2^32-1 and stop there, and STAT_CLEAR must clear a saturated counter. The reordered schedule
// of flow_hazard_top makes the decoder stall, so that STALL_CYCLES counts too. With one job at a
// time no prefetch can be dropped, so DEFECT_HITS is exact: every lookup and prefetch counts,
// and those that read DRAM count as misses.
localparam longint unsigned STAT_CEILING = 64'hFFFF_FFFF;
localparam int unsigned STAT_JOB_KINDS = 10;

task automatic gaps_preload_stats(logic [31:0] value);
  @(negedge clk);
  for (int n = 0; n < NUM_STATS; n++) dut.u_regs.stat_q[n] = value;
endtask

// Events of statistic n that the model has seen since the preload.
function automatic longint unsigned gaps_stat_events(int n);
  case (n)
    STAT_STALL_CYCLES: return order.stall_exact;
    STAT_DEFECT_HITS:
    return model.defect_lookups + model.learner_lookups + model.learner_refetches +
        model.defect_prefetches - model.stat[STAT_DEFECT_MISSES];
    default: return model.stat[n];
  endcase
endfunction

task automatic gaps_expect_saturating(input logic [31:0] start, input string after);
  logic [31:0]     value;
  longint unsigned expected;
  stat_e           name;
  for (int n = 0; n < NUM_STATS; n++) begin
    expected = longint'(start) + gaps_stat_events(n);
    if (expected > STAT_CEILING) expected = STAT_CEILING;
    name = stat_e'(n);
    reg_read_ok(stat_register(n), value);
    if (n == STAT_STALL_CYCLES && order.stall_unknown != 0 ? value < 32'(expected) :
        value != 32'(expected))
      tb_error($sformatf(
               "after %s: STAT %0d (%s) preloaded to 0x%08h reads 0x%08h after %0d events, expected 0x%08h",
               after,
               n,
               name.name(),
               start,
               value,
               gaps_stat_events(
                   n
               ),
               32'(expected)
               ));
  end
endtask

// A key whose table entry no earlier key of the test uses.
function automatic logic [29:0] gaps_fresh_key(ref bit used[logic [39:0]]);
  logic [29:0] key;
  do key = flow_new_key(); while (used.exists(model.key_entry_address(key)));
  used[model.key_entry_address(key)] = 1'b1;
  return key;
endfunction

// One job of each kind of event. Returns its name.
task automatic gaps_stat_job(input int unsigned kind, input int unsigned round,
                             ref bit used[logic [39:0]], output string what);
  logic [29:0] key = gaps_fresh_key(used);
  logic [39:0] address = model.key_entry_address(key);
  int unsigned position[$];
  logic        err;
  entry_beats_t beats;
  case (kind)
    0: begin
      what = "a late packet";
      flash.set_page(key, round + 9, RBER_HARD);
      flash.add_fault(key, FAULT_LATE);
      flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
    end
    1: begin
      what = "an erased page";
      flash.set_page(key, -1, 0);
      flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
    end
    2: begin
      what = "a truncated read";
      flash.set_page(key, round, RBER_HARD);
      flash.add_fault(key, FAULT_TRUNCATE, 40);
      flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
    end
    3: begin
      what = "an overrun";
      flash.set_page(key, round + 3, RBER_HARD);
      flash.add_fault(key, FAULT_OVERRUN, 2);
      flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
    end
    4: begin
      what = "a packet with a retired identifier";
      flash.set_page(key, round + 6, RBER_HARD);
      flash.add_fault(key, FAULT_WRONG_TID, round);
      flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
    end
    5: begin
      // the all-ones word of the team's code, read from a page just above the erased threshold
      what = "a CRC-32 failure";
      flash.set_erased(key, 80 + 20 * round);
      flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_SOFT3);
    end
    6: begin
      what = "a DRAM read error";
      flash.set_page(key, round + 12, RBER_SOFT3);
      dram.set_read_error(address);
      model.set_read_error(address);
      flow_submit(flow_new_tag(), key, PAGE_UPPER, STEP_SOFT2, STEP_MASK);
    end
    7: begin
      what = "a learner commit";
      learn_page(key, round + 15, 12, 0, position);
      submit_job(flow_new_tag(), key, 2'd0, STEP_HARD, STEP_SOFT2, 1'b1, err);
      if (err !== 1'b0) tb_error("JOB_SUBMIT of a learning job refused");
    end
    8: begin
      what = "a learner write error";
      learn_page(key, round + 18, 12, 0, position);
      dram.write_errors[address] = 1'b1;
      model.dram_write_errors[address] = 1'b1;
      submit_job(flow_new_tag(), key, 2'd0, STEP_HARD, STEP_SOFT2, 1'b1, err);
      if (err !== 1'b0) tb_error("JOB_SUBMIT of a learning job refused");
    end
    default: begin
      what = "a rebuilt entry";
      learn_page(key, round + 21, 12, 0, position);
      learn_dram_put(key, learn_encode(empty_entry(key)));
      rebuild_flip_stored(key, 0, 128'(1) << (112 + round), beats);
      submit_job(flow_new_tag(), key, 2'd0, STEP_HARD, STEP_SOFT2, 1'b1, err);
      if (err !== 1'b0) tb_error("JOB_SUBMIT of a learning job refused");
    end
  endcase
endtask

task automatic test_flow_stats_saturate();
  logic [31:0]   value;
  logic [31:0]   entries[$];
  matrix_entry_t team[$];
  matrix_entry_t image[$];
  logic [29:0]   key;
  logic [7:0]    tag;
  logic [31:0]   start = 32'hFFFF_FFFD;
  bit            used[logic [39:0]];
  string         what;
  stat_e         name;
  flow_setup();
  running_stats_on = 1'b0;
  void'(read_matrix_file(matrix_path, entries));
  foreach (entries[e]) team.push_back(matrix_entry_t'(entries[e][MATRIX_ENTRY_W-1:0]));
  tb_decoder_pkg::hazard_schedule(team, image);
  gaps_load_image(image);
  flow_set_iter_limits(1, 2, 20, 20);
  reg_write_ok(ADDR_SENSE_TIMEOUT, FLOW_TIMEOUT);
  wait_idle();
  gaps_preload_stats(start);
  for (int n = 0; n < NUM_STATS; n++) model.stat[n] = 0;
  model.defect_lookups = 0;
  model.defect_lookups_needed = 0;
  model.defect_prefetches = 0;
  model.learner_lookups = 0;
  model.learner_refetches = 0;
  order.stats_cleared();

  // three events or more of every kind, each job alone
  for (int unsigned round = 0; round < 3; round++) begin
    for (int unsigned kind = 0; kind < STAT_JOB_KINDS; kind++) begin
      gaps_stat_job(kind, round, used, what);
      wait_idle();
      gaps_expect_saturating(start, what);
    end
  end
  for (int n = 0; n < NUM_STATS; n++) begin
    name = stat_e'(n);
    if (gaps_stat_events(n) < 3)
      tb_error($sformatf(
               "only %0d events of %s, too few to saturate", gaps_stat_events(n), name.name()));
  end
  if (order.stall_unknown != 0)
    tb_error($sformatf("%0d frames did not run alone", order.stall_unknown));

  // a saturated counter clears, then counts again from zero
  load_matrix(matrix_path);
  flow_set_iter_limits(20, 20, 20, 20);
  gaps_preload_stats(32'hFFFF_FFFF);
  reg_write_ok(ADDR_STAT_CLEAR, 32'h1);
  for (int n = 0; n < NUM_STATS; n++) begin
    reg_read_ok(stat_register(n), value);
    if (value != 0) tb_error($sformatf("STAT %0d reads 0x%08h after STAT_CLEAR", n, value));
  end
  flow_job(RBER_HARD, STEP_HARD, STEP_HARD, key, tag);
  flow_finish();
endtask

// MEETING CYCLE
// An event takes effect at the end of its cycle E. A transfer is judged on the state in the cycle
// after its setup phase, so the last read to show the old state is judged in cycle E. A first
// sweep of reads finds E relative to the probe inside the block, and a second sweep of the
// transfer under test is judged against it, so that every expectation rests on what the registers
// show. Both sweeps name a transfer by its judging cycle. STAT_CLEAR and the W1C clear act at the
// end of their transfer and are named by its last cycle instead.
typedef struct {
  bit     seen_old;
  bit     seen_new;
  longint last_old;  // latest read, relative to the probe, that showed the old state
  longint first_new;
} meet_calibration_t;

function automatic void meet_note_read(ref meet_calibration_t calibration, input longint relative,
                                       input bit is_new);
  if (is_new) begin
    if (!calibration.seen_new || relative < calibration.first_new) calibration.first_new = relative;
    calibration.seen_new = 1'b1;
  end else begin
    if (!calibration.seen_old || relative > calibration.last_old) calibration.last_old = relative;
    calibration.seen_old = 1'b1;
  end
endfunction

// An event probed at the queue handshake itself changes the level at the end of the probed cycle,
// so a read judged in that cycle is the last to show the old level and the offset must be zero.
function automatic longint meet_event_offset(meet_calibration_t calibration, string what,
                                             bit at_probe = 1'b0);
  if (!calibration.seen_old || !calibration.seen_new) begin
    tb_error({what, ": the reads did not see the state change"});
    return 0;
  end
  if (at_probe && calibration.last_old != 0)
    tb_error($sformatf(
             "%s: the last read to show the old level was judged at probe %0d, not in its cycle",
             what,
             calibration.last_old
             ));
  if (calibration.first_new != calibration.last_old + 1)
    tb_error($sformatf(
             "%s: reads show the old state up to %0d and the new from %0d",
             what,
             calibration.last_old,
             calibration.first_new
             ));
  $display("%s: event at probe %0d", what, calibration.last_old);
  return calibration.last_old;
endfunction

// TAKE MEETS SUBMIT
// The flush is held open, so that queued jobs wait, and then ended while a submit, or a read of
// JOB_LEVEL, is swept across the first take. A full queue refuses the submit that meets the take.
task automatic meet_take_trial(input int unsigned queued, input int unsigned offset,
                               input bit read_level, output longint relative, output logic result);
  logic [29:0] key;
  logic [31:0] value;
  logic        err;
  longint      take;
  flash.ack_flush_enable = 1'b0;
  reset_dut(2);
  load_matrix(matrix_path);
  for (int n = 0; n < int'(queued); n++) begin
    key = flow_new_key();
    flash.set_page(key, n % pool_size, RBER_HARD);
    submit_ok(flow_new_tag(), key, 2'd0, 2'd0, 2'd0);
  end
  reg_write_ok(ADDR_JOB_KEY, 32'(flow_new_key()));
  meet_clear_probes();
  @(negedge clk);
  fork
    begin
      wait_cycles(6);
      flash.ack_flush_enable = 1'b1;
    end
    begin
      wait_cycles(offset);
      if (read_level) begin
        reg_read(ADDR_STATUS, value, err);
        result = value[12:8] != queued;
      end else begin
        reg_write(ADDR_JOB_SUBMIT, {15'h0, 1'b0, 2'd0, 2'd0, 2'b00, 2'd0, flow_new_tag()}, err);
        result = err;
      end
    end
  join
  meet_wait_event(meet_takes, 500, take);
  if (take < 0) tb_error("no job was taken after the flush ended");
  if (read_level) relative = meet_apb_judged[ADDR_STATUS] - take;
  else relative = meet_apb_judged[ADDR_JOB_SUBMIT] - take;
endtask

task automatic regs_test_meet_take_submit();
  longint      relative;
  logic        result;
  meet_begin();
  flash.ack_delay_max = 0;
  for (int full = 0; full < 2; full++) begin
    int unsigned       queued = JOB_QUEUE_DEPTH - 1 + full;
    int unsigned       hits = 0;
    longint            at;
    meet_calibration_t calibration = '{default: 0};
    for (int offset = 3; offset < 12; offset++) begin
      meet_take_trial(queued, offset, 1'b1, relative, result);
      meet_note_read(calibration, relative, result);
    end
    at = meet_event_offset(calibration, $sformatf("take with %0d queued", queued), 1'b1);
    for (int offset = 3; offset < 12; offset++) begin
      bit expect_error;
      meet_take_trial(queued, offset, 1'b0, relative, result);
      expect_error = full && relative <= at;
      hits += (relative == at);
      if (result !== expect_error)
        tb_error($sformatf(
                 "submit at take %0d, take at %0d, %0d queued: pslverr %b, expected %b",
                 relative,
                 at,
                 queued,
                 result,
                 expect_error
                 ));
    end
    meet_expect_coincidence($sformatf("submit meets take with %0d queued", queued), hits);
  end
  flash.ack_delay_max = 12;
  reset_dut(2);
  flow_setup();
  meet_end();
endtask

// Holds a status-only job's beat, then releases it while a transfer is swept across its push.
// Returns the transfer's judging cycle and last cycle relative to the push probe.
task automatic meet_push_trial(input int unsigned offset, input logic [15:0] addr, input bit write,
                               input logic [31:0] data, output longint relative,
                               output longint ended, output logic [31:0] value, output logic err);
  logic [29:0] key;
  longint      push;
  meet_truncated_job(key);
  meet_hold_status_beat();
  meet_clear_probes();
  fork
    meet_release_status_beat();
    begin
      lock_apb();
      wait_cycles(offset);
      if (write) apb.write(addr, data, 4'hF, err);
      else apb.read(addr, value, err);
      apb_lock = 1'b0;
    end
  join
  meet_wait_event(meet_pushes, 200, push);
  if (push < 0) tb_error("no completion was pushed");
  relative = meet_apb_judged[addr] - push;
  ended = meet_apb_end[addr] - push;
endtask

// PUSH MEETS POP
// A completion push is swept across a CPL_POP, with one entry queued and with none. The pop takes
// the oldest entry before the push, and a pop of an empty queue fails when a push meets it.
task automatic regs_test_meet_push_pop();
  logic [29:0] key;
  logic [31:0] value;
  logic [31:0] head;
  logic        err;
  longint      relative;
  longint      ended;
  meet_begin();
  for (int queued = 0; queued < 2; queued++) begin
    int unsigned       hits = 0;
    longint            at;
    meet_calibration_t calibration = '{default: 0};
    for (int pass = 0; pass < 2; pass++) begin
      for (int offset = 0; offset < 10; offset++) begin
        bit expect_error;
        pop_all();
        if (queued == 1) begin
          meet_truncated_job(key);
          wait_idle();
        end
        if (pass == 0) begin
          meet_push_trial(offset, ADDR_STATUS, 1'b0, 0, relative, ended, value, err);
          meet_note_read(calibration, relative, value[20:16] != queued);
          wait_idle();
          continue;
        end
        meet_push_trial(offset, ADDR_CPL_POP, 1'b1, 32'h1, relative, ended, value, err);
        expect_error = queued == 0 && relative <= at;
        hits += (relative == at);
        if (err !== expect_error)
          tb_error($sformatf(
                   "CPL_POP at push %0d, push at %0d, %0d queued: pslverr %b, expected %b",
                   relative,
                   at,
                   queued,
                   err,
                   expect_error
                   ));
        reg_read_ok(ADDR_STATUS, value);
        if (value[20:16] != model.cpl_expected.size())
          tb_error($sformatf(
                   "CPL_LEVEL %0d after the meeting, expected %0d",
                   value[20:16],
                   model.cpl_expected.size()
                   ));
        if (model.cpl_expected.size() != 0) reg_read_ok(ADDR_CPL_HEAD, head);
      end
      if (pass == 0)
        at = meet_event_offset(calibration, $sformatf("push with %0d queued", queued), 1'b1);
    end
    meet_expect_coincidence($sformatf("push meets CPL_POP with %0d queued", queued), hits);
  end
  meet_end();
endtask

// STATISTIC EVENT MEETS STAT_CLEAR
// JOBS_DONE counts the push. STAT_CLEAR takes effect at the end of its transfer, and an event in
// that cycle is not counted.
task automatic regs_test_meet_stat_clear();
  logic [31:0]       value;
  logic              err;
  longint            relative;
  longint            ended;
  longint            at;
  int unsigned       hits = 0;
  meet_calibration_t calibration = '{default: 0};
  meet_begin();
  for (int pass = 0; pass < 2; pass++) begin
    for (int offset = 0; offset < 10; offset++) begin
      reg_write_ok(ADDR_STAT_CLEAR, 32'h1);
      if (pass == 0) begin
        meet_push_trial(offset, ADDR_STAT + 16'(4 * STAT_JOBS_DONE), 1'b0, 0, relative, ended,
                        value, err);
        $display("meet: JOBS_DONE read at push %0d gives %0d", relative, value);
        meet_note_read(calibration, relative, value != 0);
      end else begin
        meet_push_trial(offset, ADDR_STAT_CLEAR, 1'b1, 32'h1, relative, ended, value, err);
        reg_read_ok(ADDR_STAT + 16'(4 * STAT_JOBS_DONE), value);
        $display("meet: STAT_CLEAR ending at push %0d leaves JOBS_DONE %0d", ended, value);
        hits += (ended == at);
        if (value != ((ended < at) ? 1 : 0))
          tb_error(
              $sformatf(
              "JOBS_DONE is %0d with STAT_CLEAR ending at push %0d, count at %0d", value, ended, at
              ));
      end
      wait_idle();
      pop_all();
    end
    if (pass == 0) at = meet_event_offset(calibration, "JOBS_DONE count");
  end
  meet_expect_coincidence("JOBS_DONE event meets STAT_CLEAR", hits);
  meet_end();
endtask

// INTERRUPT EVENT MEETS ITS CLEAR
// The end of a truncated read sets SENSE_ERROR. A W1C clear in the same cycle leaves it set.
task automatic meet_irq_trial(input int unsigned offset, input bit read_status,
                              output longint relative, output longint ended,
                              output logic [31:0] value);
  logic [29:0] key;
  logic        err;
  longint      read_end;
  reg_write_ok(ADDR_IRQ_STATUS, 32'h4);
  meet_truncated_job(key);
  for (int n = 0; n < 100_000; n++) begin
    if (s_sense_tvalid === 1'b1 && s_sense_tready === 1'b1 && s_sense_tlast === 1'b1) break;
    @(posedge clk);
  end
  meet_clear_probes();
  lock_apb();
  wait_cycles(offset);
  if (read_status) apb.read(ADDR_IRQ_STATUS, value, err);
  else apb.write(ADDR_IRQ_STATUS, 32'h4, 4'hF, err);
  apb_lock = 1'b0;
  meet_wait_event(meet_read_ends, 200, read_end);
  if (read_end < 0) tb_error("the truncated read never ended");
  relative = meet_apb_judged[ADDR_IRQ_STATUS] - read_end;
  ended = meet_apb_end[ADDR_IRQ_STATUS] - read_end;
  if (!read_status) reg_read_ok(ADDR_IRQ_STATUS, value);
  $display("meet: IRQ_STATUS %s at read end %0d gives SENSE_ERROR %0d",
           read_status ? "read" : "cleared", read_status ? relative : ended, value[2]);
  wait_idle();
  pop_all();
endtask

task automatic regs_test_meet_irq_clear();
  logic [31:0]       value;
  longint            relative;
  longint            ended;
  longint            at;
  int unsigned       hits = 0;
  meet_calibration_t calibration = '{default: 0};
  meet_begin();
  for (int offset = 0; offset < 14; offset++) begin
    meet_irq_trial(offset, 1'b1, relative, ended, value);
    meet_note_read(calibration, relative, value[2]);
  end
  at = meet_event_offset(calibration, "SENSE_ERROR event");
  for (int offset = 0; offset < 14; offset++) begin
    meet_irq_trial(offset, 1'b0, relative, ended, value);
    hits += (ended == at);
    if (value[2] != (ended <= at))
      tb_error($sformatf(
               "SENSE_ERROR is %0d with its clear ending at read end %0d, event at %0d",
               value[2],
               ended,
               at
               ));
  end
  meet_expect_coincidence("SENSE_ERROR event meets its clear", hits);
  meet_end();
endtask

// LOCKED WRITE MEETS THE END OF BUSY
// A locked write is refused in every cycle STATUS.BUSY reads as set, up to the cycle the block
// becomes idle, and taken from the next. A locked write right after a submit is refused.
task automatic regs_test_meet_locked_idle();
  logic [29:0]       key;
  logic [31:0]       value;
  logic [31:0]       threshold;
  logic              err;
  longint            relative;
  longint            ended;
  longint            at;
  int unsigned       hits = 0;
  meet_calibration_t calibration = '{default: 0};
  meet_begin();
  for (int pass = 0; pass < 2; pass++) begin
    for (int offset = 0; offset < 10; offset++) begin
      reg_read_ok(ADDR_ERASED_THRESHOLD, threshold);
      if (pass == 0) begin
        meet_push_trial(offset, ADDR_STATUS, 1'b0, 0, relative, ended, value, err);
        meet_note_read(calibration, relative, !value[2]);
      end else begin
        meet_push_trial(offset, ADDR_ERASED_THRESHOLD, 1'b1, threshold + 1, relative, ended, value,
                        err);
        hits += (relative == at);
        if (err !== (relative <= at))
          tb_error($sformatf(
                   "locked write at push %0d, idle after %0d: pslverr %b", relative, at, err));
        reg_read_ok(ADDR_ERASED_THRESHOLD, value);
        if (value != (err ? threshold : threshold + 1))
          tb_error($sformatf("ERASED_THRESHOLD reads %0d after a write with pslverr %b", value, err
                   ));
      end
      wait_idle();
      pop_all();
    end
    if (pass == 0) at = meet_event_offset(calibration, "end of busy");
  end
  meet_expect_coincidence("locked write meets the end of busy", hits);

  // the first transfer after a submit
  key = flow_new_key();
  flash.set_page(key, 0, RBER_HARD);
  lock_apb();
  apb.write(ADDR_JOB_KEY, 32'(key), 4'hF, err);
  apb.write(ADDR_JOB_SUBMIT, {15'h0, 1'b0, 2'd0, 2'd0, 2'b00, 2'd0, flow_new_tag()}, 4'hF, err);
  if (err !== 1'b0) tb_error("submit refused");
  apb.write(ADDR_ERASED_THRESHOLD, 32'd64, 4'hF, err);
  apb_lock = 1'b0;
  if (err !== 1'b1) tb_error("locked write right after a submit was taken");
  meet_end();
endtask

`BS_TEST("flow_timeout_edges", test_flow_timeout_edges)
`BS_TEST("flow_hazard_top", test_flow_hazard_top)
`BS_TEST("flow_stats_saturate", test_flow_stats_saturate)
`BS_TEST("flow_order_contested", test_flow_order_contested)
`BS_TEST("regs_meet_take_submit", regs_test_meet_take_submit)
`BS_TEST("regs_meet_push_pop", regs_test_meet_push_pop)
`BS_TEST("regs_meet_stat_clear", regs_test_meet_stat_clear)
`BS_TEST("regs_meet_irq_clear", regs_test_meet_irq_clear)
`BS_TEST("regs_meet_locked_idle", regs_test_meet_locked_idle)
