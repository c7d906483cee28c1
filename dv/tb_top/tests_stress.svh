// STRESS SETTINGS
localparam int unsigned STRESS_SET_KEYS = 5;  // entry addresses in each of the two shared sets
localparam longint STRESS_WAIT_LIMIT = 400_000;  // cycles a stress wait may take before it hangs
localparam longint STRESS_IDLE_LIMIT = 3_000_000;
localparam int unsigned STRESS_EPISODE_SETTLE = 3000;  // cycles a held fill waits for its joiner

typedef enum int {
  STRESS_ABSENT,
  STRESS_PROMOTED,
  STRESS_PARTIAL,
  STRESS_CORRUPT,
  STRESS_READ_ERROR,
  STRESS_WRITE_ERROR
} stress_entry_e;

typedef struct {
  logic [29:0]   key;
  logic [39:0]   address;
  int            source;
  stress_entry_e kind;
} stress_key_t;

// A bus fault of one episode, checked once the block is idle.
typedef struct {
  logic [29:0] key;
  logic [39:0] address;
  int          fault;
  int unsigned from;  // read_log index before the episode
  int unsigned reads;  // DRAM reads of the entry the episode leads to
  string       what;
} stress_episode_t;

stress_key_t     stress_keys[$];
stress_episode_t stress_episodes[$];
logic [39:0]     stress_base;  // table base and size, kept across resets so the keys keep their sets
int unsigned     stress_size;
bit              stress_used[logic [39:0]];  // entry addresses the test has given a role
bit              stress_stop = 1'b0;
bit              stress_pause = 1'b0;  // no new episode, for a change of locked registers
bit              stress_holding = 1'b0;
bit              stress_episode_busy = 1'b0;
bit              stress_submit_lock = 1'b0;
int unsigned     stress_queue_max = JOB_QUEUE_DEPTH - 1;  // jobs the traffic keeps queued
int unsigned     stress_threads = 0;
int unsigned     stress_holds = 0;
int unsigned     stress_reads = 0;
int unsigned     stress_demoted = 0;  // entry jobs sent as plain jobs because their entry was busy
int unsigned     stress_first_serial = 0;
int unsigned     stress_plain_end = 36;  // draws of 100 below it give plain jobs
int unsigned     stress_mask_end = 70;  // then mask jobs, and learning jobs from here
longint          stress_learn_lookup_at[logic [29:0]];  // last learner lookup taken, by key

// The learner's lookups as the cache takes them. Used only to time the release of a held fill.
always @(posedge clk) begin
  if (rst_n === 1'b1 && dut.learn_entry_link.lookup_valid === 1'b1 &&
      dut.learn_entry_link.lookup_ready === 1'b1)
    stress_learn_lookup_at[dut.learn_entry_link.lookup_key] = cycle;
end

class stress_ops;
  // SUBMIT
  // Two processes submit, so the room check and the submit are taken under one lock.
  static task automatic submit(input logic [29:0] key, input page_type_e page_type,
                               input step_e first_step, input step_e last_step, input bit learn,
                               output int index, input int unsigned depth = JOB_QUEUE_DEPTH - 1);
    logic err;
    while (stress_submit_lock) @(posedge clk);
    stress_submit_lock = 1'b1;
    while (model.queued.size() >= depth) @(posedge clk);
    index = model.jobs.size();
    submit_job(flow_new_tag(), key, page_type, first_step, last_step, learn, err);
    if (err !== 1'b0) tb_error($sformatf("JOB_SUBMIT of key 0x%08h refused", key));
    if (model.jobs.size() != index + 1) tb_error("the model did not see the submit");
    stress_submit_lock = 1'b0;
  endtask

  // An entry whose scheduler lookup cannot meet a learner write of the same address, and whose
  // learner write cannot meet such a lookup. The model decides a lookup on the table as it stands
  // at the request, which is exact only then.
  static function automatic bit entry_free(logic [39:0] address, bit lookup, bit learn);
    foreach (model.jobs[i]) begin
      bs_ref_job job = model.jobs[i];
      if (job.state == JOB_DONE || job.state == JOB_LOST || job.entry_addr != address) continue;
      if (lookup && job.learn || learn && job.last_step == STEP_MASK) return 1'b0;
    end
    foreach (model.learn_writes[i])
    if (lookup && model.learn_writes[i].address == address) return 1'b0;
    return 1'b1;
  endfunction

  // CONFIGURATION
  // Locked registers, written while the block is idle.
  static task automatic configure();
    // The channel's error rates are set for 20 iterations, so a short limit makes a step fail.
    int unsigned hard = $urandom_range(1) ? $urandom_range(3, 1) : $urandom_range(20, 10);
    int unsigned soft3 = ($urandom_range(4) == 0) ? $urandom_range(4, 1) : $urandom_range(20, 12);
    flow_set_iter_limits(hard, $urandom_range(20, 12), soft3, $urandom_range(20, 12));
    reg_write_ok(ADDR_DEC_CFG, {
                 23'h0, 1'($urandom_range(3) != 0), 4'h0, 4'(($urandom_range(4) == 0) ? 2 : 1)});
    learn_set_cfg($urandom_range(5, 3), $urandom_range(3, 1), $urandom_range(8, 2));
    reg_write_ok(ADDR_ERASED_THRESHOLD, $urandom_range(100));
    reg_write_ok(ADDR_SENSE_TIMEOUT, $urandom_range(60_000, 20_000));
    if ($urandom_range(4) == 0) begin
      flow_random_tables();
    end else begin
      for (int page_type = 0; page_type < 4; page_type++) begin
        reg_write_ok(ADDR_LLR_TABLE + 16'(16 * page_type), RESET_LLR_HARD);
        reg_write_ok(ADDR_LLR_TABLE + 16'(16 * page_type + 4), RESET_LLR_SOFT2);
        reg_write_ok(ADDR_LLR_TABLE + 16'(16 * page_type + 8), RESET_LLR_SOFT3);
      end
    end
    stress_queue_max = ($urandom_range(2) == 0) ? JOB_QUEUE_DEPTH - 1 : $urandom_range(8, 2);
    $display(
        "%0t stress phase: ITER_LIMITS 0x%08h DEC_CFG 0x%08h LEARN_CFG 0x%08h, %s tables, %0d queued at most",
        $time, model.iter_limits, model.dec_cfg, model.learn_cfg,
        (model.llr_table[0][2] == RESET_LLR_SOFT3) ? "reset" : "random", stress_queue_max);
  endtask

  // Knobs of the sense, output and completion sides.
  static function automatic void ports();
    sink.ready_pct = $urandom_range(100, 20);
    flash.req_ready_pct = $urandom_range(100, 30);
    flash.latency_min = $urandom_range(40);
    flash.latency_max = flash.latency_min + $urandom_range(600);
    flash.gap_pct = $urandom_range(8);
    auto_pop_delay_max = ($urandom_range(5) == 0) ? $urandom_range(6000, 2000) :
        $urandom_range(400, 10);
  endfunction

  // KEYS
  // Codewords whose entries fill two cache sets past their four ways, one address shared by two
  // keys, and an entry of every kind. Each page has stuck cells that read against the data.
  static function automatic void add_key(logic [29:0] key, stress_entry_e kind);
    stress_key_t   item;
    defect_entry_t entry;
    entry_beats_t  beats;
    int unsigned   stuck = $urandom_range(16, 4);
    int unsigned   matching = $urandom_range(20);  // percent of stuck cells that read the data
    int unsigned   promoted = (kind == STRESS_PARTIAL) ? 50 : 100;
    item.key = key;
    item.address = model.key_entry_address(key);
    item.source = $urandom_range(pool_size - 1);
    item.kind = kind;
    stress_used[item.address] = 1'b1;
    flash.set_page(key, item.source, RBER_SOFT2, 20000);
    entry = defect_stuck_entry(key, item.source, stuck, matching, promoted);
    encode_entry(entry, beats);
    case (kind)
      STRESS_ABSENT: ;
      STRESS_CORRUPT: begin
        defect_corrupt(beats, corruption_e'($urandom_range(CORRUPT_COLUMN)),
                       $urandom_range(ENTRY_BEATS - 1));
        defect_write_beats(item.address, beats);
      end
      STRESS_READ_ERROR: begin
        defect_write_beats(item.address, beats);
        dram.set_read_error(item.address, $urandom_range(ENTRY_BEATS - 1));
        model.set_read_error(item.address);
      end
      STRESS_WRITE_ERROR: begin
        defect_write_beats(item.address, beats);
        dram.write_errors[item.address] = 1'b1;
        model.dram_write_errors[item.address] = 1'b1;
      end
      default: defect_write_beats(item.address, beats);
    endcase
    stress_keys.push_back(item);
  endfunction

  static function automatic void make_keys();
    stress_entry_e kinds[$] = '{
        STRESS_PROMOTED,
        STRESS_PROMOTED,
        STRESS_PROMOTED,
        STRESS_PARTIAL,
        STRESS_ABSENT,
        STRESS_ABSENT,
        STRESS_CORRUPT,
        STRESS_CORRUPT,
        STRESS_READ_ERROR,
        STRESS_WRITE_ERROR
    };
    int unsigned   sets[2];
    logic [29:0]   other;
    kinds.shuffle();
    sets[0] = $urandom_range(CACHE_SETS - 1);
    sets[1] = (sets[0] + $urandom_range(CACHE_SETS - 1, 1)) % CACHE_SETS;
    for (int i = 0; i < 2 * STRESS_SET_KEYS; i++)
    add_key(defect_key_in_set(sets[i%2], stress_used), kinds[i]);

    // a second key on the first entry, whose own entry it never is
    do other = 30'($urandom); while (!shares_entry(other, stress_keys[0]));
    add_key(other, STRESS_ABSENT);
    stress_keys[stress_keys.size()-1].kind = stress_keys[0].kind;
  endfunction

  static function automatic bit shares_entry(logic [29:0] key, stress_key_t item);
    return key != item.key && model.key_entry_address(key) == item.address;
  endfunction

  // TRAFFIC
  static function automatic stress_key_t promoted_key();
    int unsigned found[$];
    foreach (stress_keys[i]) if (stress_keys[i].kind == STRESS_PROMOTED) found.push_back(i);
    return stress_keys[found[$urandom_range(found.size()-1)]];
  endfunction

  // Each burst of traffic opens with a mask job and a learning job on promoted entries, at
  // error rates they can fix, so that every run has a masked decode and a learner write-back.
  static task automatic anchor_jobs();
    stress_key_t item = promoted_key();
    int          index;
    if (entry_free(item.address, 1'b1, 1'b0)) begin
      flash.set_page(item.key, item.source, RBER_SOFT2, 20000);
      submit(item.key, PAGE_UPPER, STEP_MASK, STEP_MASK, 1'b0, index);
    end
    item = promoted_key();
    if (entry_free(item.address, 1'b0, 1'b1)) begin
      flash.set_page(item.key, item.source, RBER_SOFT2, 20000);
      submit(item.key, PAGE_LOWER, STEP_HARD, STEP_SOFT3, 1'b1, index);
    end
  endtask

  static task automatic traffic(input int unsigned count);
    int unsigned rates[5] = '{RBER_CLEAN, RBER_HARD, RBER_SOFT2, RBER_SOFT3, RBER_LOST};
    int unsigned weights[5] = '{10, 40, 30, 18, 2};
    anchor_jobs();
    for (int n = 0; n < int'(count); n++) begin
      int unsigned pick = $urandom_range(99);
      int unsigned draw = $urandom_range(99);
      int unsigned rate = RBER_LOST;
      stress_key_t item = stress_keys[$urandom_range(stress_keys.size() - 1)];
      step_e       first_step = STEP_HARD;
      step_e       last_step = STEP_SOFT3;
      bit          learn = 1'b0;
      bit          busy;
      int          index;
      if (stress_stop) break;
      foreach (weights[i]) begin
        if (draw < weights[i]) begin
          rate = rates[i];
          break;
        end
        draw -= weights[i];
      end

      // erased and clean pages of codewords without an entry role
      if (pick < 8) begin
        item.key = flow_new_key();
        if ($urandom_range(1)) flash.set_erased(item.key, $urandom_range(120));
        else flash.set_page(item.key, $urandom_range(pool_size - 1), rate);
        last_step = step_e'($urandom_range(2));
        first_step = step_e'($urandom_range(last_step));
      end else begin
        flash.set_page(item.key, item.source, rate, 20000);
        if (pick < stress_plain_end) begin
          last_step = step_e'($urandom_range(2));
          first_step = step_e'($urandom_range(last_step));
        end else if (pick < stress_mask_end) begin
          last_step = STEP_MASK;
          first_step = step_e'($urandom_range(3));
          learn = $urandom_range(3) == 0;
          // half of them on an entry that masks every stuck cell, at an error rate it can fix
          if ($urandom_range(1)) begin
            item = promoted_key();
            first_step = $urandom_range(2) ? STEP_MASK : STEP_SOFT3;
            flash.set_page(item.key, item.source,
                           (first_step == STEP_MASK) ? RBER_SOFT2 : RBER_SOFT3, 20000);
          end
        end else begin
          // a learner run needs two reads and a decode that passes
          learn = 1'b1;
          first_step = STEP_HARD;
          last_step = ($urandom_range(3) == 0) ? STEP_SOFT2 : STEP_SOFT3;
          flash.set_page(item.key, item.source, RBER_SOFT2, 20000);
        end
        busy = !entry_free(item.address, last_step == STEP_MASK, learn);
        if ((learn || last_step == STEP_MASK) && busy) begin
          stress_demoted++;
          learn = 1'b0;
          if (last_step == STEP_MASK) last_step = STEP_SOFT3;
          if (first_step > last_step) first_step = last_step;
        end
        if ($urandom_range(99) < 12) begin
          int unsigned fault = $urandom_range(5);
          case (fault)
            0: flash.add_fault(item.key, FAULT_TRUNCATE, $urandom_range(860));
            1: flash.add_fault(item.key, FAULT_OVERRUN, $urandom_range(4, 1));
            2: flash.add_fault(item.key, FAULT_WRONG_TID, $urandom_range(1));
            3: flash.add_fault(item.key, FAULT_STALL, $urandom_range(3000, 10));
            4: flash.add_fault(item.key, FAULT_LATE);
            default: flash.add_fault(item.key, FAULT_ALL_ONES);
          endcase
        end
      end
      submit(item.key, page_type_e'($urandom_range(3)), first_step, last_step, learn, index,
             stress_queue_max);
      if (n % 10 == 9) ports();
      // A read after every third submit, so that a run with little traffic still has its reads.
      if (n % 3 == 1 && rst_n === 1'b1) check_running();
      if (n == int'(count) / 2 && stress_holds == 0) hold();
      if ($urandom_range(99) < 25) wait_cycles($urandom_range(2000));
      else if ($urandom_range(99) < 2) wait_cycles($urandom_range(15_000, 5000));
    end
  endtask

  // RUNNING CHECKS
  // Statistics lie between the model's count once every job then in flight had finished and its
  // count now, except where DRAM timing decides when the block counts. Registers read back as
  // the model holds them, and the completion level never passes the model's.
  static task automatic check_running();
    logic [31:0]     value[NUM_STATS];
    logic [31:0]     status;
    logic [31:0]     config_value[5];
    logic [31:0]     head;
    logic            err;
    int unsigned     epoch = stat_epoch;
    int              base;
    longint unsigned low;
    longint unsigned high;
    logic [15:0]     config_address[5] = '{
        ADDR_DEC_CFG,
        ADDR_ITER_LIMITS,
        ADDR_LEARN_CFG,
        ADDR_DEFECT_SIZE,
        ADDR_SENSE_TIMEOUT
    };
    logic [31:0]     config_wanted[5];
    lock_apb();
    base = settled_snapshot();
    take_stat_snapshot();
    for (int n = 0; n < NUM_STATS; n++) begin
      apb.read(stat_register(n), value[n], err);
      if (err !== 1'b0) tb_error($sformatf("STAT %0d read ended with pslverr", n));
    end
    apb.read(ADDR_STATUS, status, err);
    foreach (config_address[i]) apb.read(config_address[i], config_value[i], err);
    apb.read(ADDR_CPL_HEAD, head, err);
    config_wanted = '{
        model.dec_cfg,
        model.iter_limits,
        model.learn_cfg,
        model.defect_size,
        model.sense_timeout
    };
    if (epoch != stat_epoch || rst_n !== 1'b1) begin
      apb_lock = 1'b0;
      return;
    end
    if (status[20:16] > model.cpl_expected.size() || status[12:8] > JOB_QUEUE_DEPTH ||
        !status[0] || !status[3])
      tb_error($sformatf(
               "STATUS 0x%08h with traffic, the model holds %0d completions",
               status,
               model.cpl_expected.size()
               ));
    apb_lock = 1'b0;
    foreach (config_value[i])
      if (config_value[i] != config_wanted[i])
        tb_error($sformatf(
                 "register 0x%03h reads 0x%08h with traffic, expected 0x%08h",
                 config_address[i],
                 config_value[i],
                 config_wanted[i]
                 ));
    stress_reads++;
    for (int n = 0; n < NUM_STATS; n++) begin
      high = model.stat[n];
      low  = (base >= 0) ? stat_snapshots[base].stat[n] : 0;
      case (n)
        STAT_STALL_CYCLES: begin
          check_stall_cycles(value[n], 1'b0);
          continue;
        end
        STAT_TID_DROPS: begin
          high += (flash.active != null);
          low = 0;
        end
        STAT_JOBS_DONE: low = (low > NUM_SLOTS) ? low - NUM_SLOTS : 0;
        STAT_DEFECT_HITS, STAT_DEFECT_MISSES: continue;
        // the learner's runs and DRAM reads end on DRAM's time, after the packet
        STAT_DEFECT_BAD, STAT_LEARN_COMMITS, STAT_LEARN_ERRORS, STAT_DEFECT_REBUILDS: low = 0;
        default: ;
      endcase
      if (value[n] < low || value[n] > high)
        tb_error($sformatf(
                 "STAT %0d is %0d with jobs in flight, expected %0d to %0d", n, value[n], low, high
                 ));
    end
    if (base > 0) stat_snapshots = stat_snapshots[base:$];
  endtask

  // BACKGROUND
  static task automatic reads_loop();
    stress_threads++;
    while (!stress_stop) begin
      wait_cycles($urandom_range(3000, 300));
      if (!stress_stop && rst_n === 1'b1) check_running();
    end
    stress_threads--;
  endtask

  // DRAM backpressure and latency change, and now and then every read is held for a while.
  static task automatic dram_loop();
    stress_threads++;
    while (!stress_stop) begin
      wait_cycles($urandom_range(20_000, 6000));
      dram.set_backpressure($urandom_range(100, 20));
      dram.set_latency($urandom_range(40), $urandom_range(1500, 60));
      if ($urandom_range(1) == 0) hold();
    end
    stress_threads--;
  endtask

  // Every DRAM read is held for a while, never inside the window of a bus fault episode.
  static task automatic hold();
    while (stress_episode_busy || stress_holding) begin
      if (stress_stop) return;
      @(posedge clk);
    end
    stress_holding = 1'b1;
    dram.hold_reads = 1'b1;
    wait_cycles($urandom_range(10_000, 1000));
    dram.hold_reads = 1'b0;
    stress_holding = 1'b0;
    stress_holds++;
  endtask

  static task automatic episode_loop();
    int unsigned flavor = $urandom_range(3);
    stress_threads++;
    while (!stress_stop) begin
      wait_cycles($urandom_range(10_000, 2000));
      while (stress_holding || stress_pause) @(posedge clk);
      if (stress_stop) break;
      episode(flavor);
      flavor = (flavor + 1) % 4;
    end
    stress_threads--;
  endtask

  // BUS FAULT EPISODE
  static function automatic logic [29:0] fresh_key();
    logic [29:0] key;
    do key = rebuild_fresh_key(); while (stress_used.exists(model.key_entry_address(key)));
    return key;
  endfunction

  static function automatic bit learner_looked_up(logic [29:0] key, longint since);
    return stress_learn_lookup_at.exists(key) && stress_learn_lookup_at[key] >= since;
  endfunction

  // A flipped bit or an error response on one beat of the first read of an entry no read has
  // touched, its last beat held until the job's lookup or the learner's has joined the fill, so
  // that the model knows which lookup meets the fault. The entry itself is good.
  static task automatic episode(input int unsigned flavor);
    stress_episode_t item;
    bit              learner = flavor[1];
    bit              slverr = flavor[0];
    int unsigned     beat = $urandom_range(ENTRY_BEATS - 1);
    int              source = $urandom_range(pool_size - 1);
    int              index;
    bs_ref_job       job;
    longint          start;
    item.key = fresh_key();
    item.address = model.key_entry_address(item.key);
    stress_used[item.address] = 1'b1;
    defect_write_entry(item.key, defect_stuck_entry(item.key, source, $urandom_range(10, 3), 0));
    flash.set_page(item.key, source, learner ? RBER_SOFT2 : RBER_SOFT3, 20000);
    item.from = dram.read_log.size();
    item.fault = dram.add_beat_fault(item.address, 0, beat, slverr ? '0 : rebuild_flip(beat),
                                     slverr);
    item.what = $sformatf("%s on beat %0d of a fill for %s", slverr ? "SLVERR" : "a flipped bit",
                          beat, learner ? "the learner" : "a mask lookup");
    stress_episode_busy = 1'b1;
    dram.hold_last[item.address] = 1'b1;
    if (learner) model.plan_learner_fetches(item.address, slverr ? FETCH_SLVERR : FETCH_FLIP);
    else model.plan_lookup_view(item.address, VIEW_BAD_FILL);
    if (learner) submit(item.key, PAGE_LOWER, STEP_HARD, STEP_SOFT2, 1'b1, index);
    else
      submit(item.key, page_type_e'($urandom_range(3)), step_e'($urandom_range(3, 2)), STEP_MASK,
             1'b0, index);
    job = model.jobs[index];
    start = cycle;
    item.reads = 1;
    if (learner) begin
      while (job.state != JOB_DONE && job.state != JOB_LOST && cycle - start < STRESS_WAIT_LIMIT)
      @(posedge clk);
      if (job.state == JOB_DONE && job.status == STATUS_OK && job.reads >= 2) begin
        while (cycle - start < STRESS_WAIT_LIMIT) begin
          if (learner_looked_up(item.key, job.done_cycle)) break;
          @(posedge clk);
        end
        item.reads = slverr ? 1 : 2;
      end else begin
        // no learner run: only the prefetch reads the entry, when the cache took it
        item.reads = 0;
        for (int i = model.fetch_plans.size() - 1; i >= 0; i--)
        if (model.fetch_plans[i].address == item.address) model.fetch_plans.delete(i);
      end
    end else begin
      while (!(job.record != null && job.record.result != READ_PENDING) &&
             job.state != JOB_LOST && cycle - start < STRESS_WAIT_LIMIT)
      @(posedge clk);
    end
    if (cycle - start >= STRESS_WAIT_LIMIT) tb_error({item.what, ": the episode hung"});
    wait_cycles(STRESS_EPISODE_SETTLE);
    dram.hold_last.delete(item.address);
    stress_episode_busy = 1'b0;
    while (job.state != JOB_DONE && job.state != JOB_LOST && cycle - start < STRESS_WAIT_LIMIT)
      @(posedge clk);
    if (item.reads == 0) item.reads = defect_reads_of(item.address, item.from);
    if (job.state == JOB_DONE) stress_episodes.push_back(item);
    $display("%0t stress episode: %s, %s", $time, item.what, job.describe());
  endtask

  // Leaves no fault, hold or plan of the model behind a reset.
  static function automatic void clear_after_reset();
    dram.hold_last.delete();
    dram.hold_reads = 1'b0;
    for (int i = dram.beat_faults.size() - 1; i >= 0; i--)
    if (dram.beat_faults[i].read < 0) dram.beat_faults[i].addr = '1;
    model.fetch_plans.delete();
    model.view_plans.delete();
    stress_holding = 1'b0;
    stress_episode_busy = 1'b0;
    stress_submit_lock = 1'b0;
  endfunction

  // SETUP AND END
  static task automatic setup();
    flow_setup();
    running_stats_on = 1'b0;
    defect_config(stress_base, stress_size);
    configure();
    ports();
    dram.set_backpressure($urandom_range(100, 30));
    dram.set_latency($urandom_range(20), $urandom_range(1000, 40));
  endtask

  static task automatic start_threads();
    stress_stop = 1'b0;
    fork
      reads_loop();
      dram_loop();
      episode_loop();
    join_none
    wait_cycles(1);
  endtask

  static task automatic stop_threads();
    stress_stop = 1'b1;
    while (stress_threads != 0) @(posedge clk);
    dram.hold_reads = 1'b0;
    stress_holding = 1'b0;
  endtask

  // Between phases: episodes stop, the block goes idle, the statistics match, and the locked
  // registers change.
  static task automatic new_phase();
    stress_pause = 1'b1;
    while (stress_episode_busy) @(posedge clk);
    wait_idle(STRESS_IDLE_LIMIT);
    check_stats();
    configure();
    stress_pause = 1'b0;
  endtask

  static task automatic finish();
    int unsigned masked = 0;
    int unsigned learned = 0;
    int unsigned rebuilt = 0;
    int unsigned sense_errors;
    int unsigned uncorrectable;
    stop_threads();
    for (int flavor = 0; stress_episodes.size() < 2 && flavor < 8; flavor++) episode(flavor % 4);
    wait_idle(STRESS_IDLE_LIMIT);
    check_stats();
    foreach (stress_keys[i]) learn_expect_dram(stress_keys[i].key);
    foreach (stress_episodes[i]) begin
      stress_episode_t item = stress_episodes[i];
      int unsigned     reads = defect_reads_of(item.address, item.from);
      learn_expect_dram(item.key);
      if (item.reads != 0 && !dram.beat_fault_hit(item.fault))
        tb_error({item.what, ": the fault reached no read"});
      else if (reads != item.reads)
        tb_error($sformatf(
                 "%s: %0d DRAM reads of the entry, expected %0d", item.what, reads, item.reads));
    end
    foreach (model.jobs[i]) begin
      bs_ref_job job = model.jobs[i];
      if (job.serial < stress_first_serial || job.state != JOB_DONE) continue;
      masked += job.status == STATUS_OK && job.cpl.flags.mask_applied;
      learned += job.cpl.flags.learned;
      rebuilt += job.learn_path == LEARN_REBUILD && job.learn && job.status == STATUS_OK;
    end
    flow_serial_base = stress_first_serial;
    sense_errors = flow_count(STATUS_TRUNCATED) + flow_count(STATUS_OVERRUN) +
        flow_count(STATUS_TIMEOUT);
    uncorrectable = flow_count(STATUS_UNCORRECTABLE);
    $display("stress: %0d OK, %0d erased, %0d uncorrectable, %0d sense errors", flow_count(
             STATUS_OK), flow_count(STATUS_ERASED), uncorrectable, sense_errors);
    $display(
        "stress: %0d jobs, %0d OK masked, %0d learned, %0d rebuilt, %0d episodes, %0d holds, %0d running reads, %0d demoted",
        model.jobs.size() - stress_first_serial, masked, learned, rebuilt, stress_episodes.size(),
        stress_holds, stress_reads, stress_demoted);
    if (masked == 0) tb_error("no job decoded with a mask");
    if (learned == 0) tb_error("no learner write-back ended OKAY");
    if (stress_episodes.size() < 2) tb_error("fewer than two bus fault episodes");
    if (stress_reads < 10) tb_error("fewer than ten register reads with traffic");
    if (stress_holds == 0) tb_error("DRAM reads were never held");
  endtask
endclass

// TESTS

// Every kind of job, entry and fault at once: three phases of traffic between changes of the
// locked registers, with bus faults, held DRAM reads and register reads alongside.
task automatic test_stress_mix();
  setup_stress();
  for (int phase = 0; phase < 3; phase++) begin
    stress_ops::traffic(14);
    if (phase < 2) stress_ops::new_phase();
  end
  stress_ops::finish();
endtask

// The same traffic cut by resets: once at a random point and once while a learner write is on
// the DRAM port. Entries that DRAM holds corrupt after a reset are rebuilt by later jobs.
task automatic test_stress_reset();
  setup_stress();
  for (int round = 0; round < 3; round++) begin
    stress_ops::traffic(13);
    if (round == 2) break;
    stress_ops::stop_threads();
    if (round == 0) begin
      wait_cycles($urandom_range(40_000, 2000));
    end else begin
      longint start = cycle;
      stress_learning_job();
      while (!(m_axi_awvalid === 1'b1 || m_axi_wvalid === 1'b1) && cycle - start < 200_000 &&
             (model.outstanding() != 0 || model.learn_writes.size() != 0))
      @(posedge clk);
      if (m_axi_awvalid !== 1'b1 && m_axi_wvalid !== 1'b1)
        $display("stress reset: no learner write open at the reset");
      wait_cycles($urandom_range(12));
    end
    flash.flush_deliver_old = $urandom_range(3);
    dram.strays_after_reset = $urandom_range(1);
    reset_dut($urandom_range(8, 1));
    stress_ops::clear_after_reset();
    wait_cycles($urandom_range(50));
    stress_ops::setup();
    stress_corrupt_some();
    stress_ops::start_threads();
  end
  stress_ops::finish();
endtask

// Learning jobs on codewords of the two shared sets most of the time, two at once on one codeword
// when no mask job holds it, among mask jobs on the other entries of the sets.
task automatic test_stress_learn();
  stress_plain_end = 16;
  stress_mask_end  = 42;
  setup_stress();
  for (int phase = 0; phase < 3; phase++) begin
    stress_ops::traffic(13);
    if (phase < 2) stress_ops::new_phase();
  end
  stress_ops::finish();
endtask

task automatic setup_stress();
  stress_base = DEFECT_TEST_BASE + 40'($urandom_range(255)) * ENTRY_STRIDE;
  stress_size = $urandom_range(12, 7);
  stress_ops::setup();
  stress_first_serial = model.jobs.size();
  stress_ops::make_keys();
  stress_ops::start_threads();
endtask

// A learning job on a codeword whose entry it can write, so that a write-back is due.
task automatic stress_learning_job();
  int unsigned order[$];
  int          index;
  foreach (stress_keys[i]) order.push_back(i);
  order.shuffle();
  foreach (order[i]) begin
    stress_key_t item = stress_keys[order[i]];
    if (item.kind == STRESS_READ_ERROR || !stress_ops::entry_free(item.address, 1'b0, 1'b1))
      continue;
    flash.set_page(item.key, item.source, RBER_SOFT2, 20000);
    stress_ops::submit(item.key, PAGE_MIDDLE, STEP_HARD, STEP_SOFT3, 1'b1, index);
    return;
  end
endtask

// After a reset no line is cached, so entries can change in DRAM behind the block.
task automatic stress_corrupt_some();
  foreach (stress_keys[i]) begin
    entry_beats_t beats;
    // the promoted entries are kept, so that the mask steps go on after the reset
    if ($urandom_range(2) != 0 || stress_keys[i].kind inside {STRESS_READ_ERROR, STRESS_PROMOTED})
      continue;
    model.image_entry(stress_keys[i].address, beats);
    if (!beats[0][31]) continue;
    defect_corrupt(beats, CORRUPT_FLIP, $urandom_range(ENTRY_BEATS - 1));
    defect_write_beats(stress_keys[i].address, beats);
    $display("stress reset: entry of key 0x%08h corrupted in DRAM", stress_keys[i].key);
  end
endtask

`BS_TEST("stress_mix", test_stress_mix)
`BS_TEST("stress_reset", test_stress_reset)
`BS_TEST("stress_learn", test_stress_learn)
