// Self-checking testbench of the defect-map cache against a transaction model of the entry format.
module tb_cache;
  import bs_pkg::*;
  import bs_defect_pkg::*;
  import tb_cache_pkg::*;

  localparam time CLOCK_PERIOD = 2ns;
  localparam longint WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic [NUM_STATS-1:0] stat_event;

  bs_defect_if lookup_if ();
  bs_learn_if learn_if ();
  bs_slot_if mask_if ();
  bs_axi_if axi_if ();

  bs_defect_cache u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .lookup    (lookup_if.cache),
      .learn     (learn_if.cache),
      .mask_port (mask_if.client),
      .axi       (axi_if.master),
      .stat_event(stat_event)
  );

  tb_cache_dram u_dram (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi_if.slave)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // ERRORS
  int unsigned errors = 0;
  longint      cycle = 0;

  function automatic void fail(string text);
    $error("%0t: %s", $time, text);
    errors++;
  endfunction

  always @(posedge clk) cycle++;

  // SLOT BUFFER M PLANE SINK
  plane_t      plane[NUM_SLOTS];
  int unsigned plane_writes[NUM_SLOTS];
  int          plane_last_column[NUM_SLOTS];

  assign mask_if.rdata = '0;

  always @(posedge clk) begin
    if (rst_n && mask_if.en) begin
      automatic int slot = mask_if.slot;
      if (!mask_if.we || mask_if.planes != NUM_PLANES'(1) << PLANE_M) begin
        fail($sformatf("mask port access we %b planes %b", mask_if.we, mask_if.planes));
      end
      if (slot >= NUM_SLOTS) begin
        fail($sformatf("mask write to slot %0d", slot));
      end else begin
        if (!lookup_if.slot_live[slot])
          fail($sformatf("M plane of slot %0d written while not live", slot));
        if (int'(mask_if.addr) != plane_last_column[slot] + 1) begin
          fail($sformatf(
               "M plane of slot %0d column %0d after %0d",
               slot,
               mask_if.addr,
               plane_last_column[slot]
               ));
        end
        plane[slot][mask_if.addr] = mask_if.wdata[PLANE_M];
        plane_last_column[slot] = mask_if.addr;
        plane_writes[slot]++;
      end
    end
  end

  // STATISTICS
  int unsigned stat_hits = 0;
  int unsigned stat_misses = 0;
  int unsigned stat_bad = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_hits = 0;
      stat_misses = 0;
      stat_bad = 0;
    end else begin
      stat_hits += stat_event[STAT_DEFECT_HITS];
      stat_misses += stat_event[STAT_DEFECT_MISSES];
      stat_bad += stat_event[STAT_DEFECT_BAD];
      if ((stat_event & ~(NUM_STATS'(1) << STAT_DEFECT_HITS | NUM_STATS'(1) << STAT_DEFECT_MISSES |
                          NUM_STATS'(1) << STAT_DEFECT_BAD)) != '0)
        fail($sformatf("statistic pulse outside the cache's own: %b", stat_event));
    end
  end

  // SCHEDULER LOOKUPS
  typedef struct {
    tid_t              tid;
    int unsigned       key;
    mask_outcome_e     allowed[$];
    entry_t            entries[$];  // entry behind each allowed outcome
    bit                check_plane;
  } expect_t;

  expect_t     expected[$];
  int unsigned lookups_sent = 0;
  int unsigned prefetches_sent = 0;
  int unsigned results_seen = 0;
  logic [GEN_W-1:0] generation[NUM_SLOTS];
  bit          stale_test = 1'b0;

  function automatic entry_t table_entry(int unsigned key);
    return u_dram.read_entry(table_address(cfg.defect_base, cfg.defect_size_log2, key));
  endfunction

  // One driver process serves every request, which keeps the inlined test code small.
  typedef struct {
    bit            prefetch;
    int unsigned   slot;
    int unsigned   key;
    bit            has_also;  // the outcome may also come from this entry
    bit            only_also;  // the outcome comes from that entry alone
    entry_t        also;
    bit            bad_allowed;
    bit            exact;  // only exact_outcome, no plane check
    mask_outcome_e exact_outcome;
  } request_t;

  request_t    requests[$];
  bit          slot_waiting[NUM_SLOTS];
  int unsigned requests_taken = 0;
  int unsigned requests_done = 0;

  task automatic queue_request(request_t request);
    int unsigned ticket = requests_taken++;
    requests.push_back(request);
    while (!(requests_done > ticket)) @(posedge clk);
  endtask

  // Requests posted together reach the port back to back, because nothing waits between them.
  function automatic void post(request_t request);
    requests_taken++;
    requests.push_back(request);
  endfunction

  function automatic void post_lookup(int unsigned slot, int unsigned key);
    request_t request;
    request = '{slot: slot, key: key, exact_outcome: MASK_NONE, default: '0};
    post(request);
  endfunction

  function automatic void post_prefetch(int unsigned key);
    request_t request;
    request = '{prefetch: 1'b1, key: key, exact_outcome: MASK_NONE, default: '0};
    post(request);
  endfunction

  task automatic prefetch(int unsigned key);
    request_t request;
    request = '{prefetch: 1'b1, key: key, exact_outcome: MASK_NONE, default: '0};
    queue_request(request);
  endtask

  // A lookup for a slot whose last lookup has ended. The outcome may come from the table as it is
  // now or from the entry given in also.
  task automatic lookup(int unsigned slot, int unsigned key, bit bad_allowed = 1'b0);
    request_t request;
    request = '{
        slot: slot,
        key: key,
        bad_allowed: bad_allowed,
        exact_outcome: MASK_NONE,
        default: '0
    };
    queue_request(request);
  endtask

  task automatic lookup_also(int unsigned slot, int unsigned key, entry_t also);
    request_t request;
    request = '{
        slot: slot,
        key: key,
        has_also: 1'b1,
        also: also,
        exact_outcome: MASK_NONE,
        default: '0
    };
    queue_request(request);
  endtask

  // A lookup answered from the entry given, which DRAM does not hold yet.
  function automatic request_t request_of(int unsigned slot, int unsigned key, entry_t entry);
    return
    '{
        slot: slot,
        key: key,
        has_also: 1'b1,
        only_also: 1'b1,
        also: entry,
        exact_outcome: MASK_NONE,
        default: '0
    }
    ;
  endfunction

  task automatic lookup_of(int unsigned slot, int unsigned key, entry_t entry);
    queue_request(request_of(slot, key, entry));
  endtask

  function automatic void post_lookup_of(int unsigned slot, int unsigned key, entry_t entry);
    post(request_of(slot, key, entry));
  endfunction

  function automatic void post_lookup_expect(int unsigned slot, int unsigned key,
                                             mask_outcome_e outcome);
    request_t request;
    request = '{slot: slot, key: key, exact: 1'b1, exact_outcome: outcome, default: '0};
    post(request);
  endfunction

  task automatic lookup_expect(int unsigned slot, int unsigned key, mask_outcome_e outcome);
    request_t request;
    request = '{slot: slot, key: key, exact: 1'b1, exact_outcome: outcome, default: '0};
    queue_request(request);
  endtask

  initial begin : request_driver
    forever begin
      request_t request;
      expect_t item;
      entry_t  entry;
      tid_t    tid;
      while (!(requests.size() != 0)) @(posedge clk);
      request = requests.pop_front();
      tid = '0;
      if (request.prefetch) begin
        prefetches_sent++;
      end else begin
        // A slot sends its next lookup only once the result of the last one has come.
        while (!(!lookup_if.slot_live[request.slot] && !slot_waiting[request.slot])) @(posedge clk);
        slot_waiting[request.slot] = 1'b1;
        generation[request.slot]++;
        tid.slot = SLOT_W'(request.slot);
        tid.gen = generation[request.slot];
        item.tid = tid;
        item.key = request.key;
        item.allowed.delete();
        item.entries.delete();
        entry = table_entry(request.key);
        if (request.exact) begin
          item.check_plane = 1'b0;
          item.allowed.push_back(request.exact_outcome);
          item.entries.push_back(entry);
        end else begin
          item.check_plane = !stale_test;
          if (!request.only_also) begin
            item.allowed.push_back(mask_outcome(entry, request.key, cfg.promote_threshold));
            item.entries.push_back(entry);
          end
          if (request.has_also) begin
            item.allowed.push_back(mask_outcome(request.also, request.key, cfg.promote_threshold));
            item.entries.push_back(request.also);
          end
          if (request.bad_allowed) begin
            item.allowed.push_back(MASK_BAD);
            item.entries.push_back(entry);
          end
        end
        plane_writes[request.slot] = 0;
        plane_last_column[request.slot] = -1;
        for (int column = 0; column < NUM_COLS; column++) plane[request.slot][column] = 'x;
        lookup_if.slot_gen[request.slot] <= tid.gen;
        lookup_if.slot_live[request.slot] <= 1'b1;
        expected.push_back(item);
        lookups_sent++;
      end
      lookup_if.lookup_valid <= 1'b1;
      lookup_if.lookup_key <= key_t'(request.key[KEY_W-1:0]);
      lookup_if.lookup_prefetch <= request.prefetch;
      lookup_if.lookup_tid <= tid;
      do @(posedge clk); while (!(lookup_if.lookup_ready && rst_n));
      // Valid stays up when the next request goes out in this time step, because Verilator does
      // not keep the order of two nonblocking writes to one signal across a resumed process.
      if (!(requests.size() != 0 && (requests[0].prefetch ||
            (!lookup_if.slot_live[requests[0].slot] && !slot_waiting[requests[0].slot]))))
        lookup_if.lookup_valid <= 1'b0;
      requests_done++;
    end
  end

  bit accept_current = 1'b0;  // also the table as it is when the result arrives

  function automatic bit plane_matches(int unsigned slot, entry_t entry);
    plane_t want;
    bit     any;
    expected_plane(entry, cfg.promote_threshold, want, any);
    if (plane_writes[slot] != NUM_COLS) return 1'b0;
    foreach (want[column]) if (plane[slot][column] !== want[column]) return 1'b0;
    return 1'b1;
  endfunction

  tid_t result_order[$];

  always @(posedge clk) begin
    if (rst_n && lookup_if.result_valid) begin
      expect_t item;
      int      match;
      int      found;
      results_seen++;
      result_order.push_back(lookup_if.result_tid);
      if (expected.size() == 0) begin
        fail($sformatf(
             "result for tid %0d/%0d with no lookup",
             lookup_if.result_tid.slot,
             lookup_if.result_tid.gen
             ));
      end else begin
        found = -1;
        foreach (expected[index]) if (expected[index].tid == lookup_if.result_tid) found = index;
        if (found < 0) begin
          fail($sformatf(
               "result tid %0d/%0d matches no lookup",
               lookup_if.result_tid.slot,
               lookup_if.result_tid.gen
               ));
          item = expected[0];
        end else begin
          item = expected[found];
          expected.delete(found);
        end
        slot_waiting[item.tid.slot] = 1'b0;
        if (lookup_if.result_tid != item.tid) begin
          fail($sformatf(
               "result tid %0d/%0d, expected %0d/%0d",
               lookup_if.result_tid.slot,
               lookup_if.result_tid.gen,
               item.tid.slot,
               item.tid.gen
               ));
        end
        if (accept_current) begin
          automatic entry_t entry = table_entry(item.key);
          item.allowed.push_back(mask_outcome(entry, item.key, cfg.promote_threshold));
          item.entries.push_back(entry);
        end
        match = -1;
        foreach (item.allowed[index]) begin
          if (item.allowed[index] == lookup_if.result_outcome && match < 0) begin
            if (lookup_if.result_outcome != MASK_BUILT || !item.check_plane || plane_matches(
                    item.tid.slot, item.entries[index]
                )) begin
              match = index;
            end
          end
        end
        if (match < 0) begin
          fail($sformatf(
               "key %h outcome %s, expected %s, or its M plane differs (%0d words)",
               item.key,
               lookup_if.result_outcome.name(),
               item.allowed[0].name(),
               plane_writes[item.tid.slot]
               ));
        end
        lookup_if.slot_live[item.tid.slot] <= 1'b0;
      end
    end
  end

  // The slot's job leaves: its lookup goes stale and must give no result.
  task automatic leave_slot(int unsigned slot);
    lookup_if.slot_live[slot] <= 1'b0;
    foreach (expected[index]) begin
      if (expected[index].tid.slot == SLOT_W'(slot)) begin
        expected.delete(index);
        break;
      end
    end
    slot_waiting[slot] = 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_results();
    int unsigned guard = 0;
    while (expected.size() != 0 || lookup_if.lookup_valid || requests_done < requests_taken) begin
      @(posedge clk);
      guard++;
      if (guard > 100000) begin
        fail("results never came");
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // Waits until the DRAM port has nothing in flight.
  task automatic wait_quiet();
    int unsigned guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while ((u_dram.outstanding != 0 || axi_if.arvalid || axi_if.awvalid || axi_if.wvalid ||
                lookup_if.lookup_valid) && guard < 100000);
    repeat (12) @(posedge clk);
  endtask

  // LEARNER PORT
  int unsigned learn_pending = 0;
  bit          answer_seen;
  entry_outcome_e answer;
  entry_t      answer_beats;
  int unsigned beats_seen;

  always @(posedge clk) begin
    if (rst_n && learn_if.answer_valid) begin
      if (learn_pending == 0) fail("answer with no learner lookup");
      answer_seen = 1'b1;
      answer = learn_if.answer_outcome;
      beats_seen = 0;
    end
    if (rst_n && learn_if.beat_valid) begin
      if (!answer_seen || answer != ENTRY_PRESENT) fail("entry beat without a present answer");
      if (int'(learn_if.beat_index) != int'(beats_seen)) begin
        fail($sformatf("beat index %0d, expected %0d", learn_if.beat_index, beats_seen));
      end
      if (beats_seen < ENTRY_BEATS) answer_beats[beats_seen] = learn_if.beat_data;
      beats_seen++;
    end
  end

  // One learner driver, for the same reason as the lookup driver. A reset ends its operation.
  typedef enum {
    LEARN_LOOKUP,
    LEARN_COMMIT
  } learn_op_e;

  learn_op_e      learn_op;
  int unsigned    learn_key;
  bit             learn_again;
  entry_t         learn_entry;
  entry_outcome_e learn_outcome;
  bit             learn_error;
  int unsigned    learn_taken = 0;
  int unsigned    learn_done = 0;
  int unsigned    resets = 0;

  // A second fetch after a corrupt answer is marked with again.
  task automatic learn_lookup(int unsigned key, output entry_outcome_e outcome,
                              output entry_t beats, input bit again = 1'b0);
    int unsigned ticket = learn_taken++;
    learn_op = LEARN_LOOKUP;
    learn_key = key;
    learn_again = again;
    while (!(learn_done > ticket)) @(posedge clk);
    outcome = learn_outcome;
    beats = answer_beats;
  endtask

  task automatic learn_commit(entry_t entry, output bit error);
    int unsigned ticket = learn_taken++;
    learn_op = LEARN_COMMIT;
    learn_entry = entry;
    while (!(learn_done > ticket)) @(posedge clk);
    error = learn_error;
  endtask

  initial begin : learn_driver
    forever begin
      int unsigned reset_count;
      entry_t      entry;
      int unsigned read_errors;
      int unsigned flips;
      bit          error_in_flight;
      while (!(learn_taken > learn_done)) @(posedge clk);
      reset_count = resets;
      if (learn_op == LEARN_LOOKUP) begin
        entry = table_entry(learn_key);
        read_errors = u_dram.read_errors;
        flips = u_dram.flips;
        // A read of the entry with an error beat may already be in flight, and the lookup joins it.
        error_in_flight = 1'b0;
        foreach (u_dram.reads[index]) begin
          if (u_dram.reads[index].addr == table_address(
                  cfg.defect_base, cfg.defect_size_log2, learn_key
              ) && u_dram.reads[index].error_beat >= 0) begin
            error_in_flight = 1'b1;
          end
        end
        answer_seen = 1'b0;
        learn_pending = 1;
        learn_if.lookup_valid <= 1'b1;
        learn_if.lookup_key <= key_t'(learn_key[KEY_W-1:0]);
        learn_if.lookup_again <= learn_again;
        do @(posedge clk); while (!(learn_if.lookup_ready && rst_n));
        learn_if.lookup_valid <= 1'b0;
        learn_if.lookup_again <= 1'b0;
        while (!(answer_seen || resets != reset_count)) @(posedge clk);
        learn_outcome = answer;
        if (learn_outcome == ENTRY_PRESENT) begin
          while (beats_seen < ENTRY_BEATS && resets == reset_count) @(posedge clk);
          if (answer_beats != entry) fail("learner beats differ from the table");
        end
        learn_pending = 0;
        if (learn_outcome != entry_outcome(
                entry, learn_key
            ) && !(learn_outcome == ENTRY_BAD &&
                   (u_dram.read_errors != read_errors || error_in_flight)) &&
                !(learn_outcome == ENTRY_CORRUPT && u_dram.flips != flips)) begin
          fail($sformatf(
               "learner key %h outcome %s, expected %s",
               learn_key,
               learn_outcome.name(),
               entry_outcome(
                   entry, learn_key
               ).name()
               ));
        end
      end else begin
        for (int beat = 0; beat < ENTRY_BEATS && resets == reset_count; beat++) begin
          learn_if.commit_valid <= 1'b1;
          learn_if.commit_data <= learn_entry[beat];
          learn_if.commit_last <= beat == ENTRY_BEATS - 1;
          do @(posedge clk); while (!learn_if.commit_ready && resets == reset_count);
        end
        learn_if.commit_valid <= 1'b0;
        learn_if.commit_last <= 1'b0;
        do @(posedge clk); while (!learn_if.commit_done && resets == reset_count);
        learn_error = learn_if.commit_error;
      end
      learn_done++;
    end
  end

  task automatic learn_abandon();
    learn_if.abandon <= 1'b1;
    @(posedge clk);
    learn_if.abandon <= 1'b0;
  endtask

  // LEARNER ANSWER TIMING
  // Cycle of the last R handshake of a burst and of the learner's answer, on one counter.
  longint answer_clock = 0;
  longint rlast_cycle = 0;
  longint answer_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && axi_if.rvalid && axi_if.rready && axi_if.rlast) rlast_cycle = answer_clock;
    if (rst_n && learn_if.answer_valid) answer_cycle = answer_clock;
    answer_clock++;
  end

  // TAG STAGE PROBE
  // The first cycle of every lookup in the tag stage, with the events of that cycle and of the one
  // before, read off the ports of the tag stage. The meeting tests prove their cycle with it. The
  // probe counts its own cycles, so its numbers compare only with each other.
  typedef struct {
    longint            cycle;
    entry_addr_t       addr;
    logic [1:0]        source;
    bit                left;                // left the tag stage in this cycle
    bit                allocated;
    logic [LINE_W-1:0] alloc_line;
    bit                hit;                 // counted in DEFECT_HITS
    bit                alloc_before;        // a lookup allocated in the cycle before
    entry_addr_t       alloc_addr_before;
    bit                fill_end;            // a fill ended in this cycle
    logic [LINE_W-1:0] fill_end_line;
    bit                commit_end;          // the write response reached the tag stage
    bit                commit_error;
    bit                commit_error_before;
    bit                abandon;             // the learner abandoned in this cycle
    bit                abandon_before;
    bit                registers_busy;      // every miss-status register in use
  } decision_t;

  typedef struct {
    longint            cycle;
    logic [LINE_W-1:0] line;
    bit                stage_waiting;  // a lookup stays in the tag stage
    bit                expander_idle;
  } fill_end_t;

  decision_t   decisions[$];
  fill_end_t   fill_ends[$];
  longint      race_cycles[$];  // learner taken while a prefetch was refused
  logic [NUM_SLOTS-1:0] ready_ties[$];  // slots whose records rose to ready in one cycle
  longint      probe_cycle = 0;
  bit          probe_loaded = 1'b0;
  entry_addr_t probe_addr;
  logic [1:0]  probe_source;
  bit          probe_alloc = 1'b0;
  entry_addr_t probe_alloc_addr;
  bit          probe_commit_error = 1'b0;
  bit          probe_abandon = 1'b0;

  always @(posedge clk) begin
    bit alloc_now;
    alloc_now = u_dut.alloc_valid && !u_dut.u_tags.refill;
    if (!rst_n) begin
      probe_loaded = 1'b0;
      probe_alloc = 1'b0;
      probe_commit_error = 1'b0;
      probe_abandon = 1'b0;
    end else begin
      if (probe_loaded) begin
        decision_t decision;
        decision.cycle = probe_cycle;
        decision.addr = probe_addr;
        decision.source = probe_source;
        decision.left = u_dut.u_tags.in_ready;
        decision.allocated = alloc_now;
        decision.alloc_line = u_dut.alloc_line;
        decision.hit = u_dut.u_tags.count_hit;
        decision.alloc_before = probe_alloc;
        decision.alloc_addr_before = probe_alloc_addr;
        decision.fill_end = u_dut.fill_done;
        decision.fill_end_line = u_dut.fill_done_line;
        decision.commit_end = learn_if.commit_done;
        decision.commit_error = learn_if.commit_done && learn_if.commit_error;
        decision.commit_error_before = probe_commit_error;
        decision.abandon = learn_if.abandon;
        decision.abandon_before = probe_abandon;
        decision.registers_busy = !u_dut.refill_room;
        decisions.push_back(decision);
      end
      if (u_dut.fill_done) begin
        fill_ends.push_back('{cycle: probe_cycle, line: u_dut.fill_done_line,
                            stage_waiting: !u_dut.u_tags.in_empty && !u_dut.u_tags.in_ready,
                            expander_idle: u_dut.expander_idle});
      end
      if (learn_if.lookup_valid && learn_if.lookup_ready && lookup_if.lookup_valid &&
          lookup_if.lookup_prefetch && !lookup_if.lookup_ready) begin
        race_cycles.push_back(probe_cycle);
      end
      if ($countones(u_dut.u_tags.ready_rise) > 1) ready_ties.push_back(u_dut.u_tags.ready_rise);
      probe_loaded = u_dut.u_tags.in_valid && u_dut.u_tags.in_ready;
      probe_addr = u_dut.u_tags.in_addr;
      probe_source = u_dut.u_tags.in_source;
      probe_alloc = alloc_now;
      probe_alloc_addr = u_dut.alloc_addr;
      probe_commit_error = learn_if.commit_done && learn_if.commit_error;
      probe_abandon = learn_if.abandon;
    end
    probe_cycle++;
  end

  // RESET
  task automatic reset_dut(int unsigned cycles = 5);
    resets++;
    rst_n <= 1'b0;
    lookup_if.lookup_valid <= 1'b0;
    learn_if.lookup_valid <= 1'b0;
    learn_if.lookup_again <= 1'b0;
    learn_if.commit_valid <= 1'b0;
    learn_if.abandon <= 1'b0;
    lookup_if.slot_live <= '0;
    expected.delete();
    foreach (slot_waiting[slot]) slot_waiting[slot] = 1'b0;
    repeat (cycles) @(posedge clk);
    u_dram.read_log.delete();
    u_dram.error_log.delete();
    u_dram.read_errors = 0;
    rst_n <= 1'b1;
  endtask

  // KEYS
  // Keys whose table address falls in one set.
  function automatic int unsigned key_in_set(int unsigned set, int unsigned avoid[$] = {});
    forever begin
      int unsigned key = $urandom() & 32'h3FFF_FFFF;
      logic [39:0] addr = table_address(cfg.defect_base, cfg.defect_size_log2, key);
      bit clash = 1'b0;
      foreach (avoid[index]) begin
        if (table_address(cfg.defect_base, cfg.defect_size_log2, avoid[index]) == addr) clash = 1;
      end
      if (addr[12:9] == 4'(set) && !clash) return key;
    end
  endfunction

  function automatic void store(int unsigned key, entry_t entry);
    u_dram.write_entry(table_address(cfg.defect_base, cfg.defect_size_log2, key), entry);
  endfunction

  function automatic entry_t present_entry(int unsigned key, int unsigned slots);
    return encode(random_fields(key, slots));
  endfunction

  function automatic entry_t promoted_entry(int unsigned key, int unsigned slots);
    entry_fields_t fields = random_fields(key, slots);
    fields.slots[0].count = 15;
    return encode(fields);
  endfunction

  // Checks the statistics against the DRAM reads and the expected drops.
  task automatic check_statistics(int unsigned dropped, int unsigned bad, int unsigned learner = 0);
    int unsigned reads = u_dram.read_log.size();
    repeat (4) @(posedge clk);
    if (stat_misses != reads)
      fail($sformatf("DEFECT_MISSES %0d, DRAM reads %0d", stat_misses, reads));
    if (stat_hits + stat_misses != lookups_sent + prefetches_sent + learner - dropped) begin
      fail($sformatf(
           "hits %0d + misses %0d, lookups %0d prefetches %0d learner %0d dropped %0d",
           stat_hits,
           stat_misses,
           lookups_sent,
           prefetches_sent,
           learner,
           dropped
           ));
    end
    if (stat_bad != bad) fail($sformatf("DEFECT_BAD %0d, expected %0d", stat_bad, bad));
  endtask

  function automatic void clear_counts();
    lookups_sent = 0;
    prefetches_sent = 0;
  endfunction

  `include "tb_cache_tests.svh"
  `include "tb_cache_meet.svh"
  `include "tb_cache_rebuild.svh"

  // MAIN
  initial begin
    string test_name;
    int    seed;
    rst_n = 1'b0;
    cfg = '0;
    cfg.promote_threshold = 4'd3;
    cfg.defect_base = 40'h00_1234_0000;
    cfg.defect_size_log2 = 5'd12;
    lookup_if.lookup_valid = 1'b0;
    lookup_if.lookup_key = '0;
    lookup_if.lookup_prefetch = 1'b0;
    lookup_if.lookup_tid = '0;
    lookup_if.slot_live = '0;
    lookup_if.slot_gen = '0;
    learn_if.lookup_valid = 1'b0;
    learn_if.lookup_key = '0;
    learn_if.lookup_again = 1'b0;
    learn_if.commit_valid = 1'b0;
    learn_if.commit_data = '0;
    learn_if.commit_last = 1'b0;
    learn_if.abandon = 1'b0;
    foreach (generation[slot]) generation[slot] = '0;
    foreach (plane_last_column[slot]) plane_last_column[slot] = -1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hit";
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed);
    reset_dut();
    @(posedge clk);

    case (test_name)
      "hit": test_hit();
      "miss": test_miss();
      "pending": test_pending();
      "inflight": test_inflight();
      "pinned": test_pinned();
      "corrupt": test_corrupt();
      "error": test_error();
      "full64": test_full64();
      "stale": test_stale();
      "stale_sweep": test_stale_sweep();
      "sizes": test_sizes();
      "learn": test_learn();
      "race": test_race();
      "wb_error": test_wb_error();
      "wb_pinned": test_wb_pinned();
      "wb_owner_commit": test_wb_owner_commit();
      "wb_reread_order": test_wb_reread_order();
      "reset": test_reset();
      "random": test_random();
      "rebuild": test_rebuild();
      "rebuild_meet": test_rebuild_meet();
      "meet_alloc_join": test_meet_alloc_join(1'b0);
      "meet_offer_join": test_meet_alloc_join(1'b1);
      "meet_alloc_tag": test_meet_stale_tag(1'b0);
      "meet_offer_tag": test_meet_stale_tag(1'b1);
      "meet_alloc_pin": test_meet_alloc_pin();
      "meet_touch": test_meet_touch();
      "meet_fill_end": test_meet_fill_end();
      "meet_fill_pin": test_meet_fill_pin();
      "meet_refill_join": test_meet_write_error(WRITE_ERROR_JOIN);
      "meet_refill_prefetch": test_meet_write_error(WRITE_ERROR_PREFETCH);
      "meet_write_error": test_meet_write_error(WRITE_ERROR_LOOKUP);
      "meet_unpin_commit": test_meet_unpin_commit();
      "meet_unpin_abandon": test_meet_unpin_abandon(1'b0);
      "meet_abandon_cycle": test_meet_unpin_abandon(1'b1);
      "meet_fill_hits": test_meet_fill_hits();
      "meet_result_live": test_meet_result_live();
      "meet_learn_prefetch": test_meet_learn_prefetch();
      "meet_eight_mix": test_meet_eight_mix();
      "meet_ready_tie": test_meet_ready_tie();
      "meet_rebuild_okay": test_meet_rebuild_okay();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (20) @(posedge clk);
    errors += u_dram.errors;
    $display("lookups %0d, prefetches %0d, results %0d, DRAM reads %0d, read errors %0d",
             lookups_sent, prefetches_sent, results_seen, u_dram.read_log.size(),
             u_dram.read_errors);
    $display("hits %0d, misses %0d, bad %0d, most reads in flight %0d, interleaved beats %0d",
             stat_hits, stat_misses, stat_bad, u_dram.max_outstanding, u_dram.interleaves);
    if (expected.size() != 0) fail($sformatf("%0d lookups without a result", expected.size()));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED by the cycle watchdog");
    $finish;
  end

  // STOP AT THE FIRST ERROR
  // Every error has already been reported by $error, which fails the run. The blocks come last, so
  // that the processes above keep their random seeds.
  bit stop_at_error;
  initial stop_at_error = $test$plusargs("STOP_AT_ERROR");

  always @(posedge clk) begin
    if (stop_at_error && (errors != 0 || u_dram.errors != 0)) begin
      $display("TEST FAILED with %0d errors", errors + u_dram.errors);
      $finish;
    end
  end

endmodule
