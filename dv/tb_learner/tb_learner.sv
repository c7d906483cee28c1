// Unit testbench of the stuck-cell learner against the reference model of the defect map.
module tb_learner;
  timeunit 1ns; timeprecision 1ps;

  import bs_pkg::*;
  import bs_defect_pkg::*;
  import tb_learner_model_pkg::*;

  localparam time CLOCK_PERIOD = 2ns;
  localparam int JOB_TIMEOUT = 20000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam logic [31:0] HARD_DEFAULT = 32'h000000C4;
  localparam logic [31:0] SOFT2_DEFAULT = 32'h0000EA26;
  localparam logic [31:0] SOFT3_DEFAULT = 32'hFDB91357;

  // The answers of a run in turn: the last one decides, and a corrupt one before it asks for a
  // second fetch.
  typedef enum int {
    OUTCOME_AUTO,
    OUTCOME_BAD,
    OUTCOME_CORRUPT_ONCE,     // then the entry as DRAM holds it
    OUTCOME_CORRUPT_THEN_BAD,
    OUTCOME_CORRUPT_TWICE     // rebuild
  } forced_outcome_e;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic [NUM_STATS-1:0] stat_event;

  bs_learn_job_if job_if ();
  bs_learn_if entry_if ();
  bs_slot_if slot_if ();

  bs_stuck_learner u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .job       (job_if),
      .entry     (entry_if),
      .slot      (slot_if),
      .stat_event(stat_event)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // TEST STATE
  int errors;
  int seed;
  string test_name;
  model_cfg_t model_cfg;
  model_entry_t dram_entry;
  bit dram_valid;
  int key;
  forced_outcome_e forced_outcome;
  int corrupt_count;
  int corrupt_column;
  bit commit_error_next;
  int max_delay;
  int jobs_run;
  int commits_seen;
  int abandons_seen;

  // SLOT BUFFER
  logic [Z-1:0] planes[NUM_SLOTS][NUM_PLANES][NUM_COLS];
  logic read_pending;
  logic [SLOT_W-1:0] read_slot;
  logic [COL_W-1:0] read_column;
  read_mode_e job_mode;

  always @(posedge clk) begin
    read_pending <= slot_if.en && !slot_if.we;
    read_slot <= slot_if.slot;
    read_column <= slot_if.addr;
    if (read_pending) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        slot_if.rdata[plane] <= planes[read_slot][plane][read_column];
      end
      // soft planes the latest read did not write
      if (job_mode != READ_SOFT3) slot_if.rdata[PLANE_S2] <= 'x;
      if (job_mode == READ_HARD) slot_if.rdata[PLANE_S1] <= 'x;
    end
  end

  function automatic model_planes_t planes_of(int slot);
    model_planes_t result;
    for (int column = 0; column < NUM_COLS; column++) begin
      result.h[column] = planes[slot][PLANE_H][column];
      result.s1[column] = planes[slot][PLANE_S1][column];
      result.s2[column] = planes[slot][PLANE_S2][column];
      result.d[column] = planes[slot][PLANE_D][column];
      result.x[column] = planes[slot][PLANE_X][column];
    end
    return result;
  endfunction

  function automatic logic [Z-1:0] random_word();
    logic [Z-1:0] word;
    word = '0;
    for (int part = 0; 32 * part < Z; part++) word |= Z'($urandom) << (32 * part);
    return word;
  endfunction

  // A position written for Z = 256 keeps its column and takes its lane modulo Z, so the fixed
  // cases of the tests run at every circulant size.
  function automatic int fold(int position);
    return (position / 256) * Z + (position % 256) % Z;
  endfunction

  // Clean read: H equals X everywhere, D clear, S1 and S2 random.
  task automatic clean_planes(int slot);
    for (int column = 0; column < NUM_COLS; column++) begin
      planes[slot][PLANE_X][column] = random_word();
      planes[slot][PLANE_H][column] = planes[slot][PLANE_X][column];
      planes[slot][PLANE_S1][column] = random_word();
      planes[slot][PLANE_S2][column] = random_word();
      planes[slot][PLANE_D][column] = '0;
      planes[slot][PLANE_M][column] = random_word();
    end
  endtask

  // The cell reads value while the decoded bit is its complement.
  task automatic set_error(int slot, int position, bit value);
    planes[slot][PLANE_H][position/Z][position%Z] = value;
    planes[slot][PLANE_X][position/Z][position%Z] = !value;
  endtask

  // The cell reads the decoded bit, whose value is given.
  task automatic set_match(int slot, int position, bit value);
    planes[slot][PLANE_H][position/Z][position%Z] = value;
    planes[slot][PLANE_X][position/Z][position%Z] = value;
  endtask

  task automatic random_errors(int slot, int count, int disagree_count);
    for (int index = 0; index < count; index++) begin
      int position;
      position = $urandom_range(CODE_BITS - 1);
      planes[slot][PLANE_H][position/Z][position%Z] = !planes[slot][PLANE_X][position/Z][position%Z];
    end
    for (int index = 0; index < disagree_count; index++) begin
      int position;
      position = $urandom_range(CODE_BITS - 1);
      planes[slot][PLANE_D][position/Z][position%Z] = 1'b1;
    end
  endtask

  // CONFIGURATION
  task automatic default_cfg();
    cfg = '0;
    for (int page = 0; page < 4; page++) begin
      cfg.llr_tables[page].hard = HARD_DEFAULT[7:0];
      cfg.llr_tables[page].soft2 = SOFT2_DEFAULT[15:0];
      cfg.llr_tables[page].soft3 = SOFT3_DEFAULT;
    end
    cfg.reliability = 4'd4;
    cfg.promote_threshold = 4'd3;
    cfg.age_limit = 4'd8;
    cfg.iter_limit = {4{6'd20}};
    cfg.defect_size_log2 = 5'd10;
  endtask

  task automatic random_tables();
    for (int page = 0; page < 4; page++) begin
      for (int index = 0; index < 8; index++) begin
        // -8 is reserved, so values stay within -7 to 7
        cfg.llr_tables[page].soft3[index] = llr_t'($urandom_range(14) - 7);
      end
      for (int index = 0; index < 4; index++) begin
        cfg.llr_tables[page].soft2[index] = llr_t'($urandom_range(14) - 7);
      end
      for (int index = 0; index < 2; index++) begin
        cfg.llr_tables[page].hard[index] = llr_t'($urandom_range(14) - 7);
      end
    end
  endtask

  function automatic model_cfg_t model_cfg_of(cfg_t value);
    model_cfg_t result;
    result.tables = value.llr_tables;
    result.reliability = int'(value.reliability);
    result.promote = int'(value.promote_threshold);
    result.age_limit = int'(value.age_limit);
    return result;
  endfunction

  // CACHE SIDE
  typedef enum int {
    CACHE_IDLE,
    CACHE_LOOKUP,
    CACHE_ANSWER,
    CACHE_BEATS,
    CACHE_HOLD,
    CACHE_RESPONSE
  } cache_state_e;

  cache_state_e cache_state;
  int cache_delay;
  int beat_count;
  entry_outcome_e answer_outcome;  // of the last lookup of the run
  entry_outcome_e answers[$];
  int lookups_in_job;
  entry_beats_t answer_beats;
  entry_beats_t commit_beats;
  int commit_count;
  bit committed;
  bit abandoned;
  bit response_error;

  function automatic int random_delay();
    return max_delay == 0 ? 0 : $urandom_range(max_delay);
  endfunction

  // Inputs change at the falling edge, so a handshake is judged on the values seen there.
  always @(negedge clk) begin
    if (!rst_n) begin
      cache_state = CACHE_IDLE;
      entry_if.lookup_ready <= 1'b0;
      entry_if.answer_valid <= 1'b0;
      entry_if.answer_outcome <= ENTRY_ABSENT;
      entry_if.beat_valid <= 1'b0;
      entry_if.beat_index <= '0;
      entry_if.beat_data <= '0;
      entry_if.commit_ready <= 1'b0;
      entry_if.commit_done <= 1'b0;
      entry_if.commit_error <= 1'b0;
    end else begin
      entry_if.lookup_ready <= 1'b0;
      entry_if.answer_valid <= 1'b0;
      entry_if.beat_valid <= 1'b0;
      entry_if.beat_data <= 'x;
      entry_if.commit_done <= 1'b0;
      entry_if.commit_error <= 1'b0;
      entry_if.commit_ready <= 1'b0;
      case (cache_state)
        CACHE_IDLE: begin
          if (entry_if.lookup_valid) begin
            cache_delay = random_delay();
            cache_state = CACHE_LOOKUP;
          end
          if (entry_if.commit_valid || entry_if.abandon) begin
            $error("commit or abandon without a lookup");
            errors++;
          end
        end
        CACHE_LOOKUP: begin
          if (cache_delay == 0) begin
            entry_if.lookup_ready <= 1'b1;
            if (int'(entry_if.lookup_key) != key) begin
              $error("lookup key %h, expected %h", entry_if.lookup_key, key);
              errors++;
            end
            if (entry_if.lookup_again != (lookups_in_job != 0)) begin
              $error("lookup %0d of the run marked again %b", lookups_in_job,
                     entry_if.lookup_again);
              errors++;
            end
            if (lookups_in_job >= answers.size()) begin
              $error("lookup %0d of a run that has %0d answers", lookups_in_job, answers.size());
              errors++;
            end
            lookups_in_job++;
            cache_delay = 1 + random_delay();
            cache_state = CACHE_ANSWER;
          end else begin
            cache_delay--;
          end
        end
        CACHE_ANSWER: begin
          if (cache_delay == 1) begin
            entry_if.answer_valid <= 1'b1;
            entry_if.answer_outcome <= answers[lookups_in_job-1];
            beat_count = 0;
            commit_count = 0;
            if (lookups_in_job < answers.size()) cache_state = CACHE_IDLE;
            else if (answer_outcome == ENTRY_PRESENT) cache_state = CACHE_BEATS;
            else cache_state = CACHE_HOLD;
          end else begin
            cache_delay--;
          end
        end
        CACHE_BEATS: begin
          if (max_delay == 0 || $urandom_range(3) != 0) begin
            entry_if.beat_valid <= 1'b1;
            entry_if.beat_index <= BEAT_INDEX_W'(beat_count);
            entry_if.beat_data <= answer_beats[beat_count];
            beat_count++;
            if (beat_count == ENTRY_BEATS) cache_state = CACHE_HOLD;
          end
        end
        CACHE_HOLD: begin
          if (entry_if.abandon) begin
            abandoned = 1'b1;
            cache_state = CACHE_IDLE;
          end else if (entry_if.commit_valid) begin
            bit ready;
            ready = max_delay == 0 || $urandom_range(2) != 0;
            entry_if.commit_ready <= ready;
            if (ready) begin
              commit_beats[commit_count] = entry_if.commit_data;
              if (entry_if.commit_last != (commit_count == ENTRY_BEATS - 1)) begin
                $error("commit_last %b on beat %0d", entry_if.commit_last, commit_count);
                errors++;
              end
              commit_count++;
              if (commit_count == ENTRY_BEATS) begin
                committed = 1'b1;
                cache_delay = 1 + random_delay();
                cache_state = CACHE_RESPONSE;
              end
            end
          end
        end
        CACHE_RESPONSE: begin
          if (entry_if.commit_valid) begin
            $error("commit beat past the last");
            errors++;
          end
          if (cache_delay == 1) begin
            entry_if.commit_done <= 1'b1;
            entry_if.commit_error <= response_error;
            cache_state = CACHE_IDLE;
          end else begin
            cache_delay--;
          end
        end
        default: cache_state = CACHE_IDLE;
      endcase
    end
  end

  // STATISTICS
  int commit_events;
  int error_events;
  int rebuild_events;
  int done_events;

  always @(negedge clk) begin
    if (!rst_n) begin
      lookups_in_job = 0;
    end else begin
      if ((stat_event & ~(NUM_STATS'(1) << STAT_LEARN_COMMITS | NUM_STATS'(1) << STAT_LEARN_ERRORS |
                          NUM_STATS'(1) << STAT_DEFECT_REBUILDS)) != '0) begin
        $error("statistic pulse outside the learner's own: %b", stat_event);
        errors++;
      end
      commit_events += int'(stat_event[STAT_LEARN_COMMITS]);
      error_events += int'(stat_event[STAT_LEARN_ERRORS]);
      rebuild_events += int'(stat_event[STAT_DEFECT_REBUILDS]);
      done_events += int'(job_if.done_valid);
    end
  end

  // JOBS
  // Runs one job against the model and checks its entry, flag and statistics. The result tells
  // whether the entry was written back with an OKAY response.
  task automatic run_job(int slot, read_mode_e mode, page_type_e page_type, output bit learned);
    model_entry_t expected_entry;
    model_entry_t written_entry;
    entry_beats_t expected_beats;
    bit present;
    bit expect_write;
    bit done_learned;
    int cycles;
    int commits_before;
    int errors_before;
    int rebuilds_before;
    bit rebuild;

    model_cfg = model_cfg_of(cfg);
    if (dram_valid && dram_entry.key == key) begin
      answer_outcome = ENTRY_PRESENT;
    end else begin
      answer_outcome = ENTRY_ABSENT;
    end
    case (forced_outcome)
      OUTCOME_BAD: answers = {ENTRY_BAD};
      OUTCOME_CORRUPT_ONCE: answers = {ENTRY_CORRUPT, answer_outcome};
      OUTCOME_CORRUPT_THEN_BAD: answers = {ENTRY_CORRUPT, ENTRY_BAD};
      OUTCOME_CORRUPT_TWICE: answers = {ENTRY_CORRUPT, ENTRY_CORRUPT};
      default: answers = {answer_outcome};
    endcase
    answer_outcome = answers[$];
    lookups_in_job = 0;
    rebuild = answer_outcome == ENTRY_CORRUPT;
    present = answer_outcome == ENTRY_PRESENT;
    if (present) answer_beats = learner_model::pack_entry(dram_entry);
    response_error = commit_error_next;

    // A header out of range must never reach the learner, which then drops the update.
    if (present && corrupt_count != 0) answer_beats[0][38:32] = 7'(corrupt_count);
    if (present && corrupt_column != 0) answer_beats[0][71:64] = 8'(corrupt_column);

    expect_write = 0;
    if (answer_outcome != ENTRY_BAD && !(present && (corrupt_count != 0 || corrupt_column != 0)))
    begin
      expect_write = learner_model::update_entry(
          present,
          dram_entry,
          key,
          planes_of(
              slot
          ),
          mode,
          page_type,
          model_cfg,
          expected_entry,
          rebuild
      );
    end
    if (expect_write) expected_beats = learner_model::pack_entry(expected_entry);

    committed = 0;
    abandoned = 0;
    commits_before = commit_events;
    errors_before = error_events;
    rebuilds_before = rebuild_events;

    @(negedge clk);
    job_if.start_valid <= 1'b1;
    job_if.start_slot <= SLOT_W'(slot);
    job_if.start_key <= key_t'(key);
    job_if.start_page_type <= page_type;
    job_if.start_mode <= mode;
    while (!job_if.start_ready) @(negedge clk);
    @(negedge clk);
    job_if.start_valid <= 1'b0;

    cycles = 0;
    done_learned = 0;
    while (1) begin
      @(negedge clk);
      if (job_if.done_valid) begin
        done_learned = job_if.done_learned;
        if (int'(job_if.done_slot) != slot) begin
          $error("done for slot %0d, expected %0d", job_if.done_slot, slot);
          errors++;
        end
        break;
      end
      cycles++;
      if (cycles > JOB_TIMEOUT) begin
        $error("job %0d did not finish within %0d cycles", jobs_run, JOB_TIMEOUT);
        errors++;
        break;
      end
    end
    @(negedge clk);

    if (expect_write) begin
      if (!committed || abandoned) begin
        $error("job %0d: expected a commit, saw commit %b abandon %b", jobs_run, committed,
               abandoned);
        errors++;
      end else begin
        for (int beat = 0; beat < ENTRY_BEATS; beat++) begin
          if (commit_beats[beat] !== expected_beats[beat]) begin
            $error("job %0d beat %0d: %h, expected %h", jobs_run, beat, commit_beats[beat],
                   expected_beats[beat]);
            errors++;
          end
        end
      end
      if (done_learned != !response_error) begin
        $error("job %0d: learned %b after a response error %b", jobs_run, done_learned,
               response_error);
        errors++;
      end
      if (commit_events - commits_before != int'(!response_error) ||
          error_events - errors_before != int'(response_error)) begin
        $error("job %0d: %0d commit and %0d error pulses", jobs_run,
               commit_events - commits_before, error_events - errors_before);
        errors++;
      end
    end else begin
      if (committed || !abandoned || done_learned) begin
        $error("job %0d: expected an abandon, saw commit %b abandon %b learned %b", jobs_run,
               committed, abandoned, done_learned);
        errors++;
      end
      if (commit_events != commits_before || error_events != errors_before) begin
        $error("job %0d: statistic pulse on an abandoned update", jobs_run);
        errors++;
      end
    end

    if (lookups_in_job != answers.size()) begin
      $error("job %0d: %0d lookups, expected %0d", jobs_run, lookups_in_job, answers.size());
      errors++;
    end
    if (rebuild_events - rebuilds_before != int'(rebuild)) begin
      $error("job %0d: %0d rebuild pulses for a rebuild %b", jobs_run,
             rebuild_events - rebuilds_before, rebuild);
      errors++;
    end

    learned = committed && !response_error;
    if (learned) begin
      written_entry = learner_model::unpack_entry(commit_beats);
      dram_entry = written_entry;
      dram_valid = 1;
    end
    commits_seen += int'(committed);
    abandons_seen += int'(abandoned);
    jobs_run++;
  endtask

  // Every test hands its jobs to one process, so that run_job has a single caller.
  bit job_request;
  int job_slot;
  page_type_e job_page_type;
  bit job_learned;

  initial begin : job_server
    job_request = 0;
    forever begin
      wait (job_request);
      run_job(job_slot, job_mode, job_page_type, job_learned);
      job_request = 0;
    end
  end

  task automatic job(int slot, read_mode_e mode = READ_HARD, page_type_e page_type = PAGE_LOWER);
    job_slot = slot;
    job_mode = mode;
    job_page_type = page_type;
    job_request = 1;
    wait (!job_request);
  endtask

  // ENTRY HELPERS
  function automatic int slot_index_of(int position);
    for (int index = 0; index < dram_entry.count; index++) begin
      if (dram_entry.slots[index].position == position) return index;
    end
    return -1;
  endfunction

  task automatic expect_slot(string what, int position, int stuck, int count, int age);
    int index;
    index = slot_index_of(position);
    if (!dram_valid || index < 0) begin
      $error("%s: position %0d not in the entry", what, position);
      errors++;
    end else if (int'(dram_entry.slots[index].stuck) != stuck ||
                 dram_entry.slots[index].count != count || dram_entry.slots[index].age != age) begin
      $error("%s: position %0d holds stuck %0d count %0d age %0d, expected %0d %0d %0d", what,
             position, dram_entry.slots[index].stuck, dram_entry.slots[index].count,
             dram_entry.slots[index].age, stuck, count, age);
      errors++;
    end
  endtask

  task automatic expect_absent_slot(string what, int position);
    if (dram_valid && slot_index_of(position) >= 0) begin
      $error("%s: position %0d still in the entry", what, position);
      errors++;
    end
  endtask

  function automatic model_slot_t slot_value(int position, bit stuck, int count, int age);
    model_slot_t result;
    result.position = position;
    result.stuck = stuck;
    result.count = count;
    result.age = age;
    return result;
  endfunction

  // Sorts the first count slots of the DRAM entry by position.
  task automatic sort_dram_entry();
    model_slot_t swap;
    for (int outer = 0; outer < dram_entry.count; outer++) begin
      for (int inner = 0; inner + 1 < dram_entry.count - outer; inner++) begin
        if (dram_entry.slots[inner+1].position < dram_entry.slots[inner].position) begin
          swap = dram_entry.slots[inner];
          dram_entry.slots[inner] = dram_entry.slots[inner+1];
          dram_entry.slots[inner+1] = swap;
        end
      end
    end
  endtask

  task automatic empty_entry(int next_column);
    dram_entry.key = key;
    dram_entry.count = 0;
    dram_entry.overflow = 0;
    dram_entry.next_column = next_column;
    for (int index = 0; index < MAX_SLOTS; index++)
      dram_entry.slots[index] = slot_value(0, 0, 0, 0);
    dram_valid = 1;
  endtask

  // Fills the DRAM entry with count distinct random slots.
  task automatic random_entry(int count, int next_column);
    bit used[int];
    empty_entry(next_column);
    dram_entry.overflow = $urandom_range(3) == 0 ? 65535 - $urandom_range(40) : $urandom_range(500);
    while (dram_entry.count < count) begin
      int position;
      position = $urandom_range(CODE_BITS - 1);
      if (used.exists(position)) continue;
      used[position] = 1;
      dram_entry.slots[dram_entry.count] = slot_value(position, 1'($urandom), $urandom_range(15),
                                                      $urandom_range(15));
      dram_entry.count++;
    end
    sort_dram_entry();
  endtask

  // TESTS
  task automatic test_promote();
    int stuck_cells[5] = '{3, 4100, 9000, 20000, 36863};
    bit values[5] = '{1, 0, 1, 1, 0};
    foreach (stuck_cells[item]) stuck_cells[item] = fold(stuck_cells[item]);
    dram_valid = 0;
    for (int round = 1; round <= 4; round++) begin
      clean_planes(round % NUM_SLOTS);
      foreach (stuck_cells[item]) set_error(round % NUM_SLOTS, stuck_cells[item], values[item]);
      job(round % NUM_SLOTS);
      foreach (stuck_cells[item]) begin
        expect_slot($sformatf("round %0d", round), stuck_cells[item], values[item], round, 0);
      end
    end
    foreach (dram_entry.slots[index]) begin
      if (index < dram_entry.count && dram_entry.slots[index].count < int'(cfg.promote_threshold)) begin
        $error("slot %0d not promoted after four errors", index);
        errors++;
      end
    end
  endtask

  task automatic test_match_data();
    empty_entry(5);
    dram_entry.slots[0] = slot_value(fold(1000), 1, 2, 0);
    dram_entry.slots[1] = slot_value(fold(2000), 0, 6, 3);
    dram_entry.slots[2] = slot_value(fold(3000), 1, 1, 1);
    dram_entry.count = 3;
    for (int round = 1; round <= 3; round++) begin
      clean_planes(0);
      // the stuck cells read their stuck value, and so does the decoded data
      set_match(0, fold(1000), 1);
      set_match(0, fold(2000), 0);
      set_match(0, fold(3000), 1);
      set_error(0, fold(500), 1);
      job(0);
      expect_slot("unpromoted", fold(1000), 1, 2, round);
      expect_slot("promoted", fold(2000), 0, 6, 3);
      expect_slot("unpromoted", fold(3000), 1, 1, 1 + round);
      expect_slot("new", fold(500), 1, round, 0);
    end
  endtask

  task automatic test_opposite();
    empty_entry(0);
    dram_entry.slots[0] = slot_value(fold(700), 0, 5, 2);
    dram_entry.slots[1] = slot_value(fold(800), 1, 15, 0);
    dram_entry.slots[2] = slot_value(fold(900), 1, 2, 4);
    dram_entry.count = 3;
    clean_planes(1);
    set_error(1, fold(700), 1);
    set_error(1, fold(800), 1);
    set_error(1, fold(900), 0);
    job(1);
    expect_slot("opposite", fold(700), 1, 1, 0);
    expect_slot("saturated", fold(800), 1, 15, 0);
    expect_slot("opposite", fold(900), 0, 1, 0);
    clean_planes(1);
    set_error(1, fold(700), 0);
    job(1, READ_SOFT3, PAGE_UPPER);
  endtask

  task automatic test_ageing();
    cfg.age_limit = 4'd4;
    empty_entry(10);
    dram_entry.slots[0] = slot_value(fold(100), 1, 1, 0);
    dram_entry.slots[1] = slot_value(fold(200), 0, 2, 2);
    dram_entry.slots[2] = slot_value(fold(300), 1, 3, 14);
    dram_entry.slots[3] = slot_value(fold(400), 1, 0, 3);
    dram_entry.count = 4;
    sort_dram_entry();
    for (int round = 1; round <= 5; round++) begin
      clean_planes(2);
      job(2);
      if (round < 4) expect_slot("ageing", fold(100), 1, 1, round);
      else expect_absent_slot("aged out", fold(100));
      if (round < 2) expect_slot("ageing", fold(200), 0, 2, 2 + round);
      else expect_absent_slot("aged out", fold(200));
      expect_slot("promoted", fold(300), 1, 3, 14);
      expect_absent_slot("aged out", fold(400));
    end
    // an entry of promoted slots at the limit of 15 ages
    cfg.age_limit = 4'd15;
    cfg.promote_threshold = 4'd15;
    empty_entry(143);
    dram_entry.slots[0] = slot_value(fold(36000), 1, 14, 14);
    dram_entry.slots[1] = slot_value(fold(36001), 1, 14, 13);
    dram_entry.count = 2;
    clean_planes(2);
    job(2);
    expect_absent_slot("age 15", fold(36000));
    expect_slot("age 14", fold(36001), 1, 14, 14);
    if (dram_entry.next_column != 0) begin
      $error("next scan column %0d after 143", dram_entry.next_column);
      errors++;
    end
  endtask

  task automatic test_capacity();
    int overflow_before;
    int old_positions[$];
    int wrap_first;
    int wrap_stride;
    int wrap_column;
    // full entry with a spread of ranks
    random_entry(64, 40);
    dram_entry.overflow = 100;
    for (int index = 0; index < 64; index++) begin
      dram_entry.slots[index].count = index % 7;
      dram_entry.slots[index].age = index % 5;
      old_positions.push_back(dram_entry.slots[index].position);
    end
    clean_planes(0);
    random_errors(0, 120, 0);
    // evidence on a few old slots
    for (int index = 0; index < 64; index += 9) set_error(0, old_positions[index], 1);
    overflow_before = dram_entry.overflow;
    job(0);
    if (dram_entry.count != 64 || dram_entry.overflow <= overflow_before) begin
      $error("entry at capacity: count %0d overflow %0d from %0d", dram_entry.count,
             dram_entry.overflow, overflow_before);
      errors++;
    end
    // saturation of the overflow count
    dram_entry.overflow = 65530;
    clean_planes(1);
    random_errors(1, 400, 0);
    job(1, READ_SOFT2, PAGE_MIDDLE);
    if (dram_entry.overflow != 65535) begin
      $error("overflow %0d, expected saturation", dram_entry.overflow);
      errors++;
    end
    // promoted slots survive ahead of every new slot
    cfg.promote_threshold = 4'd1;
    clean_planes(2);
    random_errors(2, 300, 0);
    job(2);
    cfg.promote_threshold = 4'd0;
    clean_planes(2);
    random_errors(2, 300, 0);
    job(2, READ_SOFT3, PAGE_TOP);
    cfg.promote_threshold = 4'd3;

    // equal ranks across the wrap, kept in scan order from column 140
    // At a small Z the new slots start lower so that they stay in the code, and the scan start
    // moves down to keep them past it.
    wrap_stride = (2 * Z >= 200) ? 5 : 1;
    wrap_first = (2 * Z >= 40 * wrap_stride) ? 142 * Z : CODE_BITS - 40;
    wrap_column = (wrap_first / Z < 140) ? wrap_first / Z : 140;
    empty_entry(wrap_column);
    for (int index = 0; index < 40; index++) begin
      dram_entry.slots[index] = slot_value(3 * Z + 2 * index, 0, 2, 4);
    end
    dram_entry.count = 40;
    clean_planes(0);
    for (int index = 0; index < 40; index++) begin
      set_error(0, 3 * Z + 2 * index, 1);
      set_error(0, wrap_first + wrap_stride * index, 1);
    end
    job(0);
    for (int index = 0; index < 40; index++) begin
      expect_slot("scan order tie", wrap_first + wrap_stride * index, 1, 1, 0);
      if (index < 24) expect_slot("scan order tie", 3 * Z + 2 * index, 1, 1, 0);
      else expect_absent_slot("scan order tie", 3 * Z + 2 * index);
    end
    if (dram_entry.overflow != 16) begin
      $error("scan order tie: overflow %0d, expected 16", dram_entry.overflow);
      errors++;
    end
  endtask

  task automatic test_high_columns();
    int stuck_cells[16];
    for (int item = 0; item < 16; item++)
      stuck_cells[item] = (128 + item) * Z + (17 * item + 3) % Z;
    empty_entry(100);
    for (int round = 0; round < 60; round++) begin
      int slot;
      slot = round % NUM_SLOTS;
      clean_planes(slot);
      random_errors(slot, 600, 200);
      foreach (stuck_cells[item]) set_error(slot, stuck_cells[item], item % 2);
      foreach (stuck_cells[item])
      planes[slot][PLANE_D][stuck_cells[item]/Z][stuck_cells[item]%Z] = 0;
      job(slot);
    end
    foreach (stuck_cells[item]) begin
      int index;
      index = slot_index_of(stuck_cells[item]);
      if (index < 0 || dram_entry.slots[index].count < int'(cfg.promote_threshold)) begin
        $error("stuck cell at %0d in column %0d not learned", stuck_cells[item],
               stuck_cells[item] / Z);
        errors++;
      end
    end
  endtask

  task automatic test_absent();
    dram_valid = 0;
    clean_planes(0);
    job(0);
    if (commits_seen != 0 || abandons_seen != 1) begin
      $error("absent entry without evidence was not abandoned");
      errors++;
    end
    // an entry of another key counts as absent
    random_entry(10, 77);
    dram_entry.key = key ^ 1;
    clean_planes(0);
    random_errors(0, 5, 2);
    set_error(0, 0, 1);
    job(0);
    expect_slot("absent", 0, 1, 1, 0);
    if (dram_entry.next_column != 1 || dram_entry.overflow != 0) begin
      $error("absent entry written with next column %0d overflow %0d", dram_entry.next_column,
             dram_entry.overflow);
      errors++;
    end
    // the same entry as present without evidence is still written
    clean_planes(1);
    job(1);
    if (commits_seen != 2) begin
      $error("present entry without evidence was not written");
      errors++;
    end
  endtask

  task automatic test_bad();
    random_entry(20, 3);
    forced_outcome = OUTCOME_BAD;
    clean_planes(0);
    random_errors(0, 30, 0);
    job(0);
    forced_outcome = OUTCOME_AUTO;
    job(0);
    dram_valid = 0;
    forced_outcome = OUTCOME_BAD;
    job(0);
    forced_outcome = OUTCOME_AUTO;
    // present answers whose header is out of range
    random_entry(8, 20);
    corrupt_count = 65;
    job(0);
    corrupt_count = 0;
    corrupt_column = 144;
    job(0);
    corrupt_column = 0;
    if (commits_seen != 1 || abandons_seen != 4) begin
      $error("bad entries: %0d commits and %0d abandons", commits_seen, abandons_seen);
      errors++;
    end
  endtask

  // A corrupt answer is fetched again, and only a second corrupt answer rebuilds the entry from
  // this job alone, with or without evidence.
  task automatic test_rebuild();
    random_entry(20, 7);
    clean_planes(0);
    random_errors(0, 30, 0);
    forced_outcome = OUTCOME_CORRUPT_TWICE;
    job(0);
    clean_planes(1);
    job(1);
    if (dram_entry.count != 0 || dram_entry.next_column != 1) begin
      $error("rebuild without evidence wrote %0d slots, next column %0d", dram_entry.count,
             dram_entry.next_column);
      errors++;
    end
    random_entry(10, 50);
    random_errors(0, 20, 0);
    forced_outcome = OUTCOME_CORRUPT_ONCE;
    job(0);
    dram_valid = 0;
    job(1);
    forced_outcome = OUTCOME_CORRUPT_THEN_BAD;
    job(0);
    commit_error_next = 1;
    forced_outcome = OUTCOME_CORRUPT_TWICE;
    job(0);
    commit_error_next = 0;
    random_entry(64, 100);
    clean_planes(2);
    random_errors(2, 300, 20);
    job(2, READ_SOFT3, PAGE_UPPER);
    forced_outcome = OUTCOME_AUTO;
    if (rebuild_events != 4 || commits_seen != 5 || abandons_seen != 2) begin
      $error("rebuild test: %0d rebuilds, %0d commits and %0d abandons", rebuild_events,
             commits_seen, abandons_seen);
      errors++;
    end
  endtask

  task automatic test_write_error();
    random_entry(12, 9);
    clean_planes(0);
    random_errors(0, 20, 0);
    commit_error_next = 1;
    job(0);
    if (job_learned || error_events != 1 || commit_events != 0) begin
      $error("write error: learned %b, %0d errors and %0d commits counted", job_learned,
             error_events, commit_events);
      errors++;
    end
    commit_error_next = 0;
    job(0);
    if (!job_learned || error_events != 1 || commit_events != 1) begin
      $error("write error: learned %b, %0d errors and %0d commits counted", job_learned,
             error_events, commit_events);
      errors++;
    end
  endtask

  task automatic test_reliability();
    for (int round = 0; round < 24; round++) begin
      read_mode_e mode;
      mode = read_mode_e'(round % 3);
      cfg.reliability = 4'(round % 9);
      if (round >= 12) random_tables();
      random_entry($urandom_range(20), $urandom_range(NUM_COLS - 1));
      clean_planes(round % NUM_SLOTS);
      random_errors(round % NUM_SLOTS, $urandom_range(90), $urandom_range(10));
      for (int index = 0; index < dram_entry.count; index += 2) begin
        set_error(round % NUM_SLOTS, dram_entry.slots[index].position, 1'($urandom));
      end
      job(round % NUM_SLOTS, mode, page_type_e'($urandom_range(3)));
    end
  endtask

  task automatic test_random();
    for (int round = 0; round < 40; round++) begin
      read_mode_e mode;
      int slot;
      slot = $urandom_range(NUM_SLOTS - 1);
      mode = read_mode_e'($urandom_range(2));
      cfg.reliability = 4'($urandom_range(8));
      cfg.promote_threshold = 4'($urandom_range(5));
      cfg.age_limit = 4'($urandom_range(15));
      if ($urandom_range(3) == 0) random_tables();
      case ($urandom_range(
          5
      ))
        0: dram_valid = 0;
        1: random_entry(64, $urandom_range(NUM_COLS - 1));
        2: random_entry($urandom_range(64), $urandom_range(NUM_COLS - 1));
        default: ;
      endcase
      case ($urandom_range(
          19
      ))
        0, 1: forced_outcome = OUTCOME_BAD;
        2: forced_outcome = OUTCOME_CORRUPT_ONCE;
        3: forced_outcome = OUTCOME_CORRUPT_THEN_BAD;
        4: forced_outcome = OUTCOME_CORRUPT_TWICE;
        default: forced_outcome = OUTCOME_AUTO;
      endcase
      commit_error_next = $urandom_range(7) == 0;
      max_delay = $urandom_range(4);
      clean_planes(slot);
      random_errors(slot, $urandom_range(3) == 0 ? $urandom_range(300) : $urandom_range(40),
                    $urandom_range(30));
      if (dram_valid) begin
        for (int index = 0; index < dram_entry.count; index++) begin
          if ($urandom_range(2) == 0)
            set_error(slot, dram_entry.slots[index].position, 1'($urandom));
          else if ($urandom_range(1) == 0)
            set_match(slot, dram_entry.slots[index].position, 1'($urandom));
        end
      end
      job(slot, mode, page_type_e'($urandom_range(3)));
    end
    forced_outcome = OUTCOME_AUTO;
    commit_error_next = 0;
  endtask

  // A job cut by reset before its commit leaves no trace, and the next job runs normally.
  task automatic test_reset();
    int cut_points[6] = '{0, 2, 9, 30, 75, 140};
    foreach (cut_points[point]) begin
      int done_before;
      random_entry(40, $urandom_range(NUM_COLS - 1));
      clean_planes(1);
      random_errors(1, 60, 5);
      done_before = done_events;
      committed = 0;
      abandoned = 0;
      answer_outcome = ENTRY_PRESENT;
      answers = {ENTRY_PRESENT};
      lookups_in_job = 0;
      answer_beats = learner_model::pack_entry(dram_entry);
      @(negedge clk);
      job_if.start_valid <= 1'b1;
      job_if.start_slot <= SLOT_W'(1);
      job_if.start_key <= key_t'(key);
      job_if.start_page_type <= PAGE_LOWER;
      job_if.start_mode <= READ_SOFT3;
      while (!job_if.start_ready) @(negedge clk);
      @(negedge clk);
      job_if.start_valid <= 1'b0;
      repeat (cut_points[point]) @(negedge clk);
      if (committed || abandoned || done_events != done_before) begin
        $error("job finished before the reset at cycle %0d", cut_points[point]);
        errors++;
      end
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      repeat (2) @(negedge clk);
      if (!job_if.start_ready || entry_if.lookup_valid || entry_if.commit_valid || slot_if.en) begin
        $error("learner not idle after a reset at cycle %0d", cut_points[point]);
        errors++;
      end
      job(1, READ_SOFT3);
      job(2, READ_SOFT2, PAGE_TOP);
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    jobs_run = 0;
    commits_seen = 0;
    abandons_seen = 0;
    commit_events = 0;
    error_events = 0;
    rebuild_events = 0;
    done_events = 0;
    forced_outcome = OUTCOME_AUTO;
    corrupt_count = 0;
    corrupt_column = 0;
    commit_error_next = 0;
    max_delay = 3;
    dram_valid = 0;
    key = 30'h2A5_1C3F;
    default_cfg();
    for (int slot = 0; slot < NUM_SLOTS; slot++) clean_planes(slot);
    job_if.start_valid = 1'b0;
    job_if.start_slot = '0;
    job_if.start_key = '0;
    job_if.start_page_type = PAGE_LOWER;
    job_if.start_mode = READ_HARD;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test_name)
      "promote": test_promote();
      "match_data": test_match_data();
      "opposite": test_opposite();
      "ageing": test_ageing();
      "capacity": test_capacity();
      "high_columns": test_high_columns();
      "absent": test_absent();
      "bad": test_bad();
      "write_error": test_write_error();
      "rebuild": test_rebuild();
      "reliability": test_reliability();
      "random": test_random();
      "reset": test_reset();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    repeat (10) @(negedge clk);
    if (done_events != jobs_run) begin
      $error("%0d done pulses for %0d jobs", done_events, jobs_run);
      errors++;
    end
    if (jobs_run == 0) begin
      $error("no job ran");
      errors++;
    end
    $display("Z = %0d, %0d jobs, %0d commits, %0d abandons", Z, jobs_run, commits_seen,
             abandons_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  // A learner that never finishes a job also never raises start_ready again, and the next job
  // would wait on it for good.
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
    if (stop_at_error && errors != 0) begin
      $display("TEST FAILED with %0d errors", errors);
      $finish;
    end
  end

endmodule
