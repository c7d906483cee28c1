// Decoder unit testbench, frame by frame against the bit-exact model.
module tb_decoder;
  timeunit 1ns; timeprecision 1ps;

  import bs_pkg::*;
  import bs_dec_model_pkg::*;
  import tb_decoder_pkg::*;

  localparam time CLOCK_PERIOD = 2ns;
  localparam int unsigned HANG_CYCLES = 200000;  // longer than any frame at 63 iterations
  localparam int unsigned QUIET_CYCLES = 64;
  localparam int unsigned CYCLE_BUDGET = 6547;  // cycles a codeword for 300 MB/s at 480 MHz
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned FLIP_FRAMES = 4;  // frames of the flip search

  // DUT
  logic                 clk;
  logic                 rst_n;
  cfg_t                 cfg;
  logic [NUM_STATS-1:0] stat_event;

  bs_dec_if dec ();
  bs_matrix_if matrix ();
  bs_slot_if plane_read ();
  bs_slot_if plane_write ();

  bs_ldpc_decoder u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .dec        (dec),
      .matrix     (matrix),
      .plane_read (plane_read),
      .plane_write(plane_write),
      .stat_event (stat_event)
  );

  tb_decoder_slots u_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .done_valid(dec.done_valid),
      .done_slot (dec.done_slot),
      .read_port (plane_read),
      .write_port(plane_write)
  );

  // TESTBENCH STATE
  string           test_name;
  int unsigned     seed;
  int unsigned     errors;
  longint unsigned cycle;
  bs_dec_model     model;
  tb_rng           rng;
  tb_rng           control_rng;
  tb_word          pool[$];
  matrix_entry_t   team_image[$];

  tb_frame         pending[$];  // in a slot, waiting for dispatch
  tb_frame         inflight[$];  // dispatched, waiting for the result
  bit              slot_busy[NUM_SLOTS];
  longint unsigned slot_free_at[NUM_SLOTS];
  int unsigned     frame_count;

  bit              dispatch_gaps;  // random idle cycles between dispatches
  int unsigned     reuse_delay;  // largest random wait before a slot is filled again
  bit              reset_request;
  int unsigned     reset_hold;
  bit              release_ok;
  bit              in_reset;
  bit              flush_due;
  int unsigned     progress_wait;
  bit              verbose;  // one line a frame
  bit              stop_at_error;  // +STOP_AT_ERROR

  // results
  int unsigned     done_count;
  int unsigned     fail_count;
  int unsigned     iteration_sum;
  int unsigned     stat_count[NUM_STATS];
  int unsigned     end_layer_hits[NUM_LAYERS];
  int unsigned     success_count;
  int unsigned     checked_count;
  longint unsigned done_cycles[$];
  longint unsigned stall_at_done[$];

  // fer output
  int              results_handle;

  int unsigned     full_limits[2] = '{10, 20};

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // REPORTING

  function automatic void fail(string text);
    errors++;
    if (errors <= REPORT_LIMIT) $display("[%0t] ERROR: %s", $time, text);
    else if (errors == REPORT_LIMIT + 1) $display("[%0t] further errors not shown", $time);
  endfunction

  // CONTROL: RESET, DISPATCH AND WATCHDOG

  task automatic drive_idle_dispatch();
    dec.start_valid      <= 1'b0;
    dec.start_slot       <= SLOT_W'(control_rng.below(4));
    dec.start_mode       <= read_mode_e'(control_rng.below(4));
    dec.start_page_type  <= page_type_e'(control_rng.below(4));
    dec.start_use_mask   <= control_rng.below(2) == 1;
    dec.start_iter_limit <= ITER_W'(control_rng.below(64));
  endtask

  task automatic drive_dispatch(tb_frame frame);
    dec.start_valid      <= 1'b1;
    dec.start_slot       <= SLOT_W'(frame.slot);
    dec.start_mode       <= frame.mode;
    dec.start_page_type  <= frame.page_type;
    dec.start_use_mask   <= frame.use_mask;
    dec.start_iter_limit <= ITER_W'(frame.limit);
  endtask

  function automatic void flush_frames();
    pending.delete();
    inflight.delete();
    foreach (slot_busy[s]) slot_busy[s] = 1'b0;
    u_slots.store.release_all();
    done_count    = 0;
    fail_count    = 0;
    iteration_sum = 0;
    foreach (stat_count[n]) stat_count[n] = 0;
  endfunction

  initial begin : control
    int unsigned held;
    rst_n = 1'b0;
    dec.start_valid = 1'b0;
    wait (control_rng != null);
    drive_idle_dispatch();
    in_reset      = 1'b1;
    flush_due     = 1'b0;
    held          = 0;
    progress_wait = 0;
    cycle         = 0;
    forever begin
      @(posedge clk);
      cycle++;

      // Frames are dropped one cycle after rst_n falls, because requests of the cycle
      // before reset still complete.
      if (reset_request) begin
        reset_request = 1'b0;
        rst_n <= 1'b0;
        drive_idle_dispatch();
        flush_due = 1'b1;
      end else if (flush_due) begin
        flush_due = 1'b0;
        in_reset  = 1'b1;
        held      = 1;
        flush_frames();
      end else if (in_reset) begin
        held++;
        if (held >= reset_hold && release_ok) begin
          rst_n <= 1'b1;
          in_reset = 1'b0;
          // the first frame is offered in the first cycle after reset
          if (pending.size() > 0) drive_dispatch(pending[0]);
        end
      end else begin
        if (rst_n && dec.start_valid && dec.start_ready === 1'b1) begin
          inflight.push_back(pending.pop_front());
          drive_idle_dispatch();
        end
        if (pending.size() > 0 && !(dec.start_valid && dec.start_ready !== 1'b1)) begin
          if (!dispatch_gaps || control_rng.below(4) != 0) drive_dispatch(pending[0]);
        end
      end

      // watchdog
      if (inflight.size() > 0) progress_wait++;
      else progress_wait = 0;
      if (progress_wait > HANG_CYCLES) begin
        fail($sformatf("hang, no result for %0d cycles", HANG_CYCLES));
        finish();
      end
    end
  end

  // RESULTS

  function automatic void check_result(tb_frame frame, logic success, int unsigned iterations);
    plane_t      x;
    string       name;
    int unsigned unsatisfied;
    int unsigned wrong_bits;
    int          first_column;
    bit          word_ok;

    x = u_slots.store.x_plane(frame.slot);

    name = frame.describe();
    if (success !== frame.success || iterations != frame.iterations)
      fail($sformatf(
           "%s: result %0d in %0d iterations, model %0d in %0d",
           name,
           success,
           iterations,
           frame.success,
           frame.iterations
           ));

    unsatisfied = model.syndrome_weight(x);
    if (success === 1'b1) begin
      if (unsatisfied != 0)
        fail($sformatf("%s: declared success, X fails %0d checks", name, unsatisfied));
      if (frame.success) begin
        wrong_bits   = 0;
        first_column = -1;
        for (int c = 0; c < NUM_COLS; c++) begin
          if (x[c] !== frame.x[c]) begin
            wrong_bits += $countones(x[c] ^ frame.x[c]);
            if (first_column < 0) first_column = c;
          end
        end
        if (wrong_bits != 0)
          fail($sformatf(
               "%s: X differs in %0d bits from column %0d on", name, wrong_bits, first_column));
      end
    end

    word_ok = 1'b1;
    for (int c = 0; c < NUM_COLS; c++) if (x[c] !== frame.codeword[c]) word_ok = 1'b0;
    if (frame.want_success && success !== 1'b1)
      fail($sformatf("%s: must decode, decoder reports failure", name));
    if (frame.want_success && !frame.success)
      fail($sformatf("%s: must decode, the model fails it", name));
    if (frame.want_codeword && success === 1'b1 && !word_ok)
      fail($sformatf("%s: X is not the transmitted codeword", name));

    if (success === frame.success && iterations == frame.iterations && frame.early)
      end_layer_hits[frame.end_pass%NUM_LAYERS]++;
    if (verbose)
      $display(
          "%s: success %0d iterations %0d, model %0d %0d end pass %0d",
          name,
          success,
          iterations,
          frame.success,
          frame.iterations,
          frame.end_pass
      );
    if (success === 1'b1) success_count++;
    checked_count++;
    if (results_handle != 0)
      $fdisplay(
          results_handle,
          "%0d %0d %0d %0d %0d",
          frame.id,
          success === 1'b1,
          iterations,
          word_ok,
          unsatisfied
      );

    done_count++;
    if (!frame.success) fail_count++;
    iteration_sum += frame.iterations;
  endfunction

  initial begin : results
    tb_frame         frame;
    logic [SLOT_W-1:0] slot;
    logic            success;
    int unsigned     iterations;
    forever begin
      @(posedge clk);
      if (rst_n && dec.done_valid === 1'b1) begin
        slot       = dec.done_slot;
        success    = dec.done_success;
        iterations = dec.done_iterations;
        done_cycles.push_back(cycle);
        stall_at_done.push_back(stat_count[STAT_STALL_CYCLES]);
        progress_wait = 0;
        // the slot memory takes a write of this cycle first
        @(negedge clk);
        if (inflight.size() == 0) begin
          fail($sformatf("done for slot %0d with no frame dispatched", slot));
        end else begin
          frame = inflight.pop_front();
          if (slot != frame.slot)
            fail($sformatf("%s: done names slot %0d", frame.describe(), slot));
          check_result(frame, success, iterations);
          slot_free_at[frame.slot] = cycle + control_rng.range(1, reuse_delay + 1);
          slot_busy[frame.slot]    = 1'b0;
        end
      end
    end
  end

  // STATISTICS AND RESET OUTPUTS

  localparam logic [NUM_STATS-1:0] DECODER_STATS = (1 << STAT_DECODES) | (1 << STAT_DECODE_FAILS)
      | (1 << STAT_ITERATIONS) | (1 << STAT_STALL_CYCLES);

  initial begin : statistics
    logic reset_seen;
    reset_seen = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n) begin
        reset_seen = 1'b0;
        for (int n = 0; n < NUM_STATS; n++) if (stat_event[n] === 1'b1) stat_count[n]++;
        if ((stat_event & ~DECODER_STATS) !== '0)
          fail($sformatf("stat_event %b drives bits of other units", stat_event));
      end else begin
        // outputs must be quiet once reset has been sampled
        if (reset_seen && dec.done_valid !== 1'b0) fail("done_valid during reset");
        if (reset_seen && plane_write.en !== 1'b0) fail("X write during reset");
        if (reset_seen && stat_event !== '0) fail("statistics pulse during reset");
        reset_seen = 1'b1;
      end
    end
  end

  // TEST TASKS
  // The tests and their helpers are static tasks of a class, which Verilator compiles once each and
  // in units of their own, apart from the top's evaluation. The test runner compiles the units of
  // a class named tests at the lower level of test bodies, so the name must stay.
  class tests;

    // FRAME PREPARATION

    static task automatic step(int unsigned count);
      repeat (count) @(posedge clk);
    endtask

    static task automatic wait_idle();
      while (pending.size() > 0 || inflight.size() > 0) @(posedge clk);
      step(QUIET_CYCLES);
    endtask

    static function automatic tb_frame new_frame(
        string label, read_mode_e mode, page_type_e page_type, bit use_mask, int unsigned limit);
      tb_frame frame;
      frame = new();
      frame.id = frame_count++;
      frame.label = label;
      frame.mode = mode;
      frame.page_type = page_type;
      frame.use_mask = use_mask;
      frame.limit = limit;
      return frame;
    endfunction

    // kind 0 a pool word, 1 all zeros, 2 all ones
    static function automatic void pick_codeword(tb_frame frame, int unsigned kind);
      if (kind == 0) frame.copy_codeword(pool[rng.below(pool.size())]);
      else frame.constant_codeword(kind == 2);
    endfunction

    static function automatic tb_frame channel_frame(
        string label, read_mode_e mode, page_type_e page_type, int unsigned limit,
        int unsigned error_ppm, int unsigned word_kind = 0);
      tb_frame frame;
      frame = new_frame(label, mode, page_type, 1'b0, limit);
      pick_codeword(frame, word_kind);
      frame.channel(rng, error_ppm);
      return frame;
    endfunction

    // Waits for a free slot, evaluates the frame, fills the slot and queues the dispatch.
    static task automatic submit(tb_frame frame, bit evaluated = 1'b0);
      int unsigned slot;
      bit          found;
      found = 1'b0;
      while (!found) begin
        for (int s = 0; s < NUM_SLOTS && !found; s++) begin
          if (!slot_busy[s] && cycle >= slot_free_at[s]) begin
            slot  = s;
            found = 1'b1;
          end
        end
        if (!found) @(posedge clk);
      end
      frame.slot = slot;
      if (!evaluated) frame.evaluate(model);
      u_slots.store.load_frame(frame);
      slot_busy[slot] = 1'b1;
      pending.push_back(frame);
    endtask

    // CONFIGURATION AND MATRIX

    static task automatic configure(int unsigned offset, bit early_term, llr_tables_t tables);
      wait_idle();
      cfg.offset     = OFFSET_W'(offset);
      cfg.early_term = early_term;
      cfg.llr_tables = tables;
      model.set_offset(offset);
      model.set_early_term(early_term);
      model.set_tables(tables);
      step(4);
    endtask

    // Writes all 640 entries (random ones past the image) and reads the image back.
    static task automatic load_matrix(matrix_entry_t image[$]);
      matrix_entry_t expected[$];
      int unsigned   mismatches;
      wait_idle();
      if (!model.set_matrix(image)) begin
        fail({"matrix image rejected by the model: ", model.matrix_error});
        return;
      end

      for (int e = 0; e < MAX_EDGES; e++) begin
        @(posedge clk);
        matrix.en    <= 1'b1;
        matrix.we    <= 1'b1;
        matrix.addr  <= EDGE_W'(e);
        matrix.wdata <= (e < image.size()) ? image[e] : matrix_entry_t'(rng.next());
      end

      mismatches = 0;
      for (int e = 0; e < image.size() + MATRIX_RD_LAT; e++) begin
        @(posedge clk);
        if (e >= MATRIX_RD_LAT + 1 && matrix.rdata !== expected[0]) begin
          mismatches++;
          if (mismatches <= 3)
            fail($sformatf("matrix entry reads %05h, written %05h", matrix.rdata, expected[0]));
        end
        if (e >= MATRIX_RD_LAT + 1) void'(expected.pop_front());
        if (e < image.size()) begin
          matrix.en   <= 1'b1;
          matrix.we   <= 1'b0;
          matrix.addr <= EDGE_W'(e);
          expected.push_back(image[e]);
        end else begin
          matrix.en <= 1'b0;
        end
      end
      @(posedge clk);
      if (expected.size() > 0 && matrix.rdata !== expected[0])
        fail($sformatf("last matrix entry reads %05h, written %05h", matrix.rdata, expected[0]));
      matrix.en <= 1'b0;
      matrix.we <= 1'b0;
      step(4);
    endtask

    static task automatic apply_reset(int unsigned hold);
      reset_hold    = hold;
      release_ok    = 1'b1;
      reset_request = 1'b1;
      wait (in_reset);
      wait (!in_reset);
    endtask

    // Idle counters must match the frames checked since the last reset.
    static task automatic check_statistics();
      int unsigned decodes;
      int unsigned failures;
      int unsigned iterations;
      wait_idle();
      decodes    = stat_count[STAT_DECODES];
      failures   = stat_count[STAT_DECODE_FAILS];
      iterations = stat_count[STAT_ITERATIONS];
      if (decodes != done_count)
        fail($sformatf("DECODES counted %0d, %0d frames finished", decodes, done_count));
      if (failures != fail_count)
        fail($sformatf("DECODE_FAILS counted %0d, model expects %0d", failures, fail_count));
      if (iterations != iteration_sum)
        fail($sformatf("ITERATIONS counted %0d, model expects %0d", iterations, iteration_sum));
    endtask

    // TESTS

    static function automatic read_mode_e any_mode();
      return read_mode_e'(rng.below(3));
    endfunction

    static function automatic page_type_e any_page();
      return page_type_e'(rng.below(4));
    endfunction

    // the reset tables decode up to about 6,000 ppm
    static function automatic int unsigned any_rate();
      int unsigned rates[8] = '{0, 1000, 2000, 3000, 4000, 6000, 10000, 30000};
      return rates[rng.below(8)];
    endfunction

    // mostly reset and sign-true random tables, some of any sign or at full magnitude
    static function automatic int unsigned any_table_kind();
      int unsigned kinds[10] = '{0, 0, 0, 0, 0, 1, 1, 1, 2, 3};
      return kinds[rng.below(10)];
    endfunction

    static task automatic test_smoke();
      configure(1, 1'b1, tb_tables::make(rng, 0));
      for (int i = 0; i < 6; i++) begin
        submit(channel_frame("smoke", read_mode_e'(i % 3), any_page(), 20, (i < 3) ? 0 : 5000));
      end
      check_statistics();
    endtask

    static task automatic test_random();
      int unsigned index;
      int unsigned kind;
      int unsigned limit;
      int unsigned word_kind;
      tb_frame     frame;
      index = 0;
      for (int offset = 0; offset < 4; offset++) begin
        for (int et = 1; et >= 0; et--) begin
          // large offsets decode mainly with full-magnitude tables
          kind = (offset >= 2 && rng.below(10) < 7) ? 3 : any_table_kind();
          configure(offset, et[0], tb_tables::make(rng, kind));
          dispatch_gaps = rng.below(2) == 1;
          for (int i = 0; i < 8; i++) begin
            limit = et ? rng.range(1, 30) : rng.range(2, 6);
            word_kind = (rng.below(8) == 0) ? rng.range(1, 2) : 0;
            frame = channel_frame("random", read_mode_e'(index % 3), page_type_e'((index / 3) % 4),
                                  limit, any_rate(), word_kind);
            if (rng.below(4) == 0) begin
              frame.use_mask = 1'b1;
              frame.scatter_mask(rng, 10000);
            end
            submit(frame);
            index++;
          end
          check_statistics();
        end
      end
    endtask

    // Every layer position must end a frame by early termination at least once.
    static task automatic test_positions();
      tb_frame     frame;
      int unsigned planned[NUM_LAYERS];
      int unsigned candidates;
      int unsigned wanted;
      bit          complete;
      int unsigned rates[4] = '{3000, 8000, 15000, 25000};
      configure(1, 1'b1, tb_tables::make(rng, 0));
      dispatch_gaps = 1'b0;
      reuse_delay   = 0;
      foreach (planned[k]) planned[k] = 0;
      candidates = 0;
      wanted     = 2;
      complete   = 1'b0;
      while (!complete && candidates < 4000) begin
        frame = channel_frame("positions", any_mode(), any_page(), 20, rates[rng.below(4)]);
        frame.evaluate(model);
        candidates++;
        if (frame.success && frame.early && planned[frame.end_pass%NUM_LAYERS] < wanted) begin
          planned[frame.end_pass%NUM_LAYERS]++;
          submit(frame, 1'b1);
        end
        complete = 1'b1;
        foreach (planned[k]) if (planned[k] < wanted) complete = 1'b0;
      end
      $display("positions: %0d candidates screened", candidates);
      check_statistics();
      for (int k = 0; k < NUM_LAYERS; k++) begin
        $display("layer position %2d: %0d frames ended there", k, end_layer_hits[k]);
        if (end_layer_hits[k] == 0)
          fail($sformatf("no frame ended by early termination at layer position %0d", k));
      end
    endtask

    static task automatic test_hazard();
      matrix_entry_t image[$];
      int unsigned   stalls_before;
      hazard_schedule(team_image, image);
      load_matrix(image);
      configure(1, 1'b1, tb_tables::make(rng, 0));
      stalls_before = stat_count[STAT_STALL_CYCLES];
      for (int i = 0; i < 10; i++) begin
        submit(channel_frame(
               "hazard", any_mode(), any_page(), (i < 8) ? 20 : 2, (i % 2) ? 10000 : 3000));
        if (i == 7) configure(2, 1'b0, tb_tables::make(rng, 1));
      end
      check_statistics();
      $display("hazard schedule: %0d stall cycles", stat_count[STAT_STALL_CYCLES] - stalls_before);
      if (stat_count[STAT_STALL_CYCLES] == stalls_before)
        fail("no STALL_CYCLES pulse on the hazard schedule");
      load_matrix(team_image);
    endtask

    // Matrices of other layer sizes and edge counts, on the all-zero codeword.
    static task automatic test_shapes();
      matrix_entry_t image[$];
      tb_frame       frame;
      string         label;
      for (int style = 0; style < 3; style++) begin
        random_matrix(rng, style, image);
        $display("matrix style %0d: %0d edges", style, image.size());
        load_matrix(image);
        configure(rng.below(2), 1'b1, tb_tables::make(rng, 0));
        label = $sformatf("shape %0d", style);
        for (int i = 0; i < 6; i++) begin
          frame = channel_frame(label, read_mode_e'(i % 3), any_page(), (i < 4) ? 12 : 3,
                                (i % 2) ? 3000 : 500, 1);
          if (i == 5) begin
            frame.use_mask = 1'b1;
            frame.scatter_mask(rng, 5000);
          end
          submit(frame);
        end
        configure(1, 1'b0, tb_tables::make(rng, 3));
        for (int i = 0; i < 2; i++) begin
          submit(channel_frame(label, any_mode(), any_page(), 2, 1000, 1));
        end
        check_statistics();
      end
      load_matrix(team_image);
    endtask

    // Frames whose pass after the ending pass would flip a hard decision, so the X writes of the
    // passes still in flight must be dropped. Random noise on the team's matrix does not reach the
    // case, so the frames come from a search on the team's base matrix with every shift zero, where
    // each lane decodes on its own. Each frame is run once with a follower waiting behind it and
    // once alone.
    static function automatic void zero_shifts(matrix_entry_t image[$],
                                               ref matrix_entry_t result[$]);
      result = image;
      foreach (result[e]) result[e].shift = '0;
    endfunction

    static task automatic test_flip_after_end();
      string         frames_path = "dv/tests/cases/flip_frames.hex";
      string         tables_path = "dv/tests/cases/flip_tables.hex";
      matrix_entry_t image[$];
      llr_tables_t   tables;
      tb_frame       cases[$];
      tb_frame       frame;
      tb_frame       follower;
      int            handle;
      bit            complete;

      if (!read_tables(tables_path, tables)) begin
        fail({"cannot read the LLR tables ", tables_path});
        return;
      end
      handle = $fopen(frames_path, "r");
      if (handle == 0) begin
        fail({"cannot open ", frames_path});
        return;
      end
      forever begin
        frame = new_frame("flip after end", READ_SOFT3, any_page(), 1'b1, 20);
        if (!read_plane(handle, frame.h)) break;
        complete = read_plane(handle, frame.s1);
        complete = complete && read_plane(handle, frame.s2);
        complete = complete && read_plane(handle, frame.m);
        if (!complete) begin
          fail($sformatf("%s ends inside frame %0d", frames_path, cases.size()));
          break;
        end
        frame.constant_codeword(1'b0);
        cases.push_back(frame);
      end
      $fclose(handle);
      if (cases.size() != FLIP_FRAMES)
        fail($sformatf("%s holds %0d frames, %0d expected", frames_path, cases.size(), FLIP_FRAMES
             ));

      zero_shifts(team_image, image);
      load_matrix(image);
      configure(1, 1'b1, tables);
      dispatch_gaps = 1'b0;
      reuse_delay   = 0;
      for (int round = 0; round < 2; round++) begin
        foreach (cases[i]) begin
          frame = new_frame(cases[i].label, READ_SOFT3, any_page(), 1'b1, 20);
          frame.h = cases[i].h;
          frame.s1 = cases[i].s1;
          frame.s2 = cases[i].s2;
          frame.m = cases[i].m;
          frame.codeword = cases[i].codeword;
          frame.want_success  = 1'b1;
          frame.want_codeword = 1'b1;
          frame.evaluate(model);
          $display("%s: ends at pass %0d, the next pass flips %0d decisions", frame.describe(),
                   frame.end_pass, model.next_pass_flips);
          if (!(frame.success && frame.early && frame.next_pass_flip))
            fail({frame.describe(), ": the model shows no flip in the pass after the end"});
          submit(frame, 1'b1);
          if (round == 0) begin
            // Pool words are codewords of the team's matrix only, so the follower carries the
            // all-zero word. It has no errors, because lanes of this matrix fail at 1,000 ppm.
            follower = channel_frame("follower", any_mode(), any_page(), 20, 0, 1);
            follower.want_success  = 1'b1;
            follower.want_codeword = 1'b1;
            submit(follower);
          end else begin
            wait_idle();
          end
        end
      end
      check_statistics();
      load_matrix(team_image);
    endtask

    // Error-free and low-error frames run to the limit without early termination, all of
    // which must decode.
    static task automatic test_full_limit();
      tb_frame frame;
      configure(1, 1'b0, tb_tables::make(rng, 0));
      foreach (full_limits[i]) begin
        for (int mode = 0; mode < 3; mode++) begin
          for (int rate = 0; rate < 2; rate++) begin
            frame = channel_frame("full limit", read_mode_e'(mode), any_page(), full_limits[i],
                                  rate ? 2000 : 0, (mode == 2 && rate == 0) ? 2 : 0);
            frame.want_success  = 1'b1;
            frame.want_codeword = 1'b1;
            submit(frame);
          end
        end
      end
      check_statistics();
    endtask

    static task automatic test_mask();
      tb_frame frame;
      int unsigned column;
      configure(1, 1'b1, tb_tables::make(rng, 0));

      // scattered mask
      for (int i = 0; i < 3; i++) begin
        frame = channel_frame("mask scattered", read_mode_e'(i), any_page(), 20, 2000);
        frame.use_mask = 1'b1;
        frame.scatter_mask(rng, 10000);
        submit(frame);
      end

      // every lane of a few columns
      frame = channel_frame("mask columns", READ_SOFT3, any_page(), 20, 2000);
      frame.use_mask = 1'b1;
      for (int i = 0; i < 4; i++) begin
        column = (i == 0) ? 0 : (i == 1) ? NUM_COLS - 1 : rng.below(NUM_COLS);
        frame.m[column] = '1;
      end
      submit(frame);

      // mask exactly on the bits in error
      for (int i = 0; i < 2; i++) begin
        frame = channel_frame("mask on errors", (i == 0) ? READ_HARD : READ_SOFT3, any_page(), 20,
                              30000);
        frame.use_mask = 1'b1;
        for (int c = 0; c < NUM_COLS; c++) frame.m[c] = frame.h[c] ^ frame.codeword[c];
        submit(frame);
      end

      // mask plane present but not in use
      frame = channel_frame("mask off", READ_SOFT3, any_page(), 20, 3000);
      frame.scatter_mask(rng, 50000);
      submit(frame);

      // offset 0 and random tables with the mask
      configure(0, 1'b1, tb_tables::make(rng, 1));
      for (int i = 0; i < 3; i++) begin
        frame = channel_frame("mask random tables", any_mode(), any_page(), 15, 3000);
        frame.use_mask = 1'b1;
        frame.scatter_mask(rng, 5000);
        submit(frame);
      end
      check_statistics();
    endtask

    // Reset in mid-frame, then a frame offered in the first cycle after reset.
    static task automatic test_reset();
      tb_frame     frame;
      int unsigned results_before;
      configure(1, 1'b1, tb_tables::make(rng, 0));
      for (int round = 0; round < 4; round++) begin
        for (int i = 0; i < 3; i++) begin
          submit(channel_frame("before reset", any_mode(), any_page(), 20, 40000));
        end
        if (round == 3) begin
          // around a frame switch
          results_before = done_cycles.size();
          while (done_cycles.size() == results_before) @(posedge clk);
          step(rng.below(40));
        end else begin
          step(rng.range(20, 3000));
        end
        $display("reset at cycle %0d with %0d frames dispatched", cycle, inflight.size());
        reset_hold    = rng.range(1, 4);
        release_ok    = 1'b0;
        reset_request = 1'b1;
        wait (in_reset);
        @(negedge clk);
        for (int i = 0; i < 3; i++) begin
          frame = channel_frame("after reset", any_mode(), any_page(), 20, (i == 0) ? 5000 : 15000);
          submit(frame);
        end
        release_ok = 1'b1;
        wait (!in_reset);
        check_statistics();
      end
    endtask

    static task automatic test_extreme();
      tb_frame     frame;
      llr_tables_t tables;

      // every LLR zero through the tables
      configure(1, 1'b1, tb_tables::make(rng, 4));
      for (int i = 0; i < 3; i++)
        submit(channel_frame("all erased", read_mode_e'(i), any_page(), 5, 10000));
      configure(1, 1'b0, tb_tables::make(rng, 4));
      submit(channel_frame("all erased, full limit", READ_SOFT3, any_page(), 2, 10000));

      // every LLR zero through the mask
      configure(1, 1'b1, tb_tables::make(rng, 0));
      frame = channel_frame("all masked", READ_SOFT3, any_page(), 5, 10000);
      frame.use_mask = 1'b1;
      for (int c = 0; c < NUM_COLS; c++) frame.m[c] = '1;
      submit(frame);

      // all-ones codeword
      for (int i = 0; i < 3; i++) begin
        frame = channel_frame("all ones", read_mode_e'(i), any_page(), 20, (i == 0) ? 0 : 10000, 2);
        frame.want_success  = i == 0;
        frame.want_codeword = 1'b1;
        submit(frame);
      end
      configure(1, 1'b0, tb_tables::make(rng, 0));
      frame = channel_frame("all ones, full limit", READ_HARD, any_page(), 3, 0, 2);
      frame.want_success  = 1'b1;
      frame.want_codeword = 1'b1;
      submit(frame);

      // largest magnitudes and offsets
      configure(0, 1'b1, tb_tables::make(rng, 3));
      for (int i = 0; i < 3; i++)
        submit(channel_frame("maximum table", read_mode_e'(i), any_page(), 20, 20000 + 20000 * i));
      configure(15, 1'b1, tb_tables::make(rng, 3));
      submit(channel_frame("offset 15", READ_SOFT3, any_page(), 4, 5000));
      configure(7, 1'b1, tb_tables::make(rng, 2));
      submit(channel_frame("offset 7", READ_SOFT2, any_page(), 4, 5000));
      configure(3, 1'b1, tb_tables::make(rng, 0));
      submit(channel_frame("limit 63", READ_HARD, any_page(), 63, 90000));

      // entries of -8, below the range of the interface, where companding saturates
      tables = tb_tables::make(rng, 3);
      for (int page = 0; page < 4; page++) begin
        tables[page].hard[1] = llr_t'(-8);
        for (int i = 2; i < 4; i++) tables[page].soft2[i] = llr_t'(-8);
        for (int i = 4; i < 8; i++) tables[page].soft3[i] = llr_t'(-8);
      end
      configure(1, 1'b1, tables);
      for (int i = 0; i < 3; i++) begin
        frame =
            channel_frame("entries of -8", read_mode_e'(i), any_page(), 20, 10000 + 10000 * i, 2);
        submit(frame);
      end
      check_statistics();
    endtask

    // Cycles a codeword at 10 iterations without early termination, slots kept full.
    static task automatic test_throughput();
      int unsigned     frames;
      longint unsigned span;
      longint unsigned stalls;
      int unsigned     first;
      configure(1, 1'b0, tb_tables::make(rng, 0));
      dispatch_gaps = 1'b0;
      reuse_delay   = 0;
      frames        = 8;
      first         = done_cycles.size();
      for (int i = 0; i < frames; i++)
        submit(channel_frame("throughput", READ_SOFT3, any_page(), 10, 10000));
      check_statistics();
      // the first result still holds the pipeline fill, so measure between results
      span   = done_cycles[first+frames-1] - done_cycles[first];
      stalls = stall_at_done[first+frames-1] - stall_at_done[first];
      $display(
          "throughput: %0d.%02d cycles a codeword, %0d.%02d of them hazard stalls (budget %0d)",
          span / (frames - 1), (span * 100 / (frames - 1)) % 100, stalls / (frames - 1),
          (stalls * 100 / (frames - 1)) % 100, CYCLE_BUDGET);
      if (span > longint'(CYCLE_BUDGET) * (frames - 1))
        fail($sformatf("%0d cycles for %0d codewords, over the budget", span, frames - 1));
    endtask

    static task automatic test_statistics();
      tb_frame frame;
      configure(1, 1'b1, tb_tables::make(rng, 0));
      for (int i = 0; i < 10; i++) begin
        frame = channel_frame("statistics", any_mode(), any_page(), rng.range(1, 4),
                              (i % 2) ? 60000 : 2000);
        submit(frame);
      end
      check_statistics();
      $display("statistics: %0d decodes, %0d failures, %0d iterations, %0d stall cycles",
               stat_count[STAT_DECODES], stat_count[STAT_DECODE_FAILS],
               stat_count[STAT_ITERATIONS], stat_count[STAT_STALL_CYCLES]);
      if (fail_count == 0 || fail_count == done_count) fail("statistics test needs both outcomes");
    endtask

    // 3-bit frames of the FER study at 20 iterations with early termination.
    static task automatic test_fer();
      string       directory;
      string       tables_path;
      int unsigned page_type;
      int unsigned offset;
      int unsigned limit_count;
      int          planes_handle;
      int          code_handle;
      llr_tables_t tables;
      tb_frame     frame;
      int unsigned frames;
      bit          complete;

      if (!$value$plusargs("FRAMES=%s", directory)) begin
        fail("fer needs +FRAMES=<directory>");
        return;
      end
      if (!$value$plusargs("TABLES=%s", tables_path)) tables_path = "dv/tests/cases/llr_tables.hex";
      if (!$value$plusargs("PAGE_TYPE=%d", page_type)) begin
        fail("fer needs +PAGE_TYPE=<n> from the channel model");
        return;
      end
      if (!$value$plusargs("OFFSET=%d", offset)) begin
        fail("fer needs +OFFSET=<n> from the channel model");
        return;
      end
      if (!$value$plusargs("FER_COUNT=%d", limit_count)) limit_count = 0;
      if (!read_tables(tables_path, tables)) begin
        fail({"cannot read the LLR tables ", tables_path});
        return;
      end
      planes_handle = $fopen({directory, "/frames_planes.hex"}, "r");
      code_handle = $fopen({directory, "/frames_code.hex"}, "r");
      results_handle = $fopen({directory, "/rtl_results.txt"}, "w");
      if (planes_handle == 0 || code_handle == 0 || results_handle == 0) begin
        fail({"cannot open the frame files in ", directory});
        return;
      end

      configure(offset, 1'b1, tables);
      dispatch_gaps = 1'b0;
      reuse_delay   = 0;
      frames        = 0;
      frame_count   = 0;
      while (limit_count == 0 || frames < limit_count) begin
        frame = new_frame("fer", READ_SOFT3, page_type_e'(page_type), 1'b0, 20);
        if (!read_plane(planes_handle, frame.h)) break;
        complete = read_plane(planes_handle, frame.s1);
        complete = complete && read_plane(planes_handle, frame.s2);
        complete = complete && read_plane(code_handle, frame.codeword);
        if (!complete) begin
          fail($sformatf("frame files end inside frame %0d", frames));
          break;
        end
        for (int c = 0; c < NUM_COLS; c++) frame.m[c] = '0;
        submit(frame);
        frames++;
      end
      check_statistics();
      $fclose(planes_handle);
      $fclose(code_handle);
      $fclose(results_handle);
      results_handle = 0;
      $display("fer: %0d frames, %0d decoded", frames, success_count);
      if (frames == 0) fail("no FER frames read");
    endtask

    // Frames of the FER study that once ended with success on the complement of the word sent, a
    // codeword because every row has even weight. Each must now decode to the word sent.
    static task automatic test_miscorrection();
      string       path = "dv/tests/cases/miscorrection_frames.hex";
      int          handle;
      llr_tables_t tables;
      tb_frame     frame;
      int unsigned frames;
      bit          complete;

      if (!read_tables("dv/tests/cases/llr_tables.hex", tables)) begin
        fail("cannot read the LLR tables");
        return;
      end
      handle = $fopen(path, "r");
      if (handle == 0) begin
        fail({"cannot open ", path});
        return;
      end

      configure(1, 1'b1, tables);
      frames = 0;
      forever begin
        frame = new_frame("miscorrection", READ_SOFT3, PAGE_MIDDLE, 1'b0, 20);
        if (!read_plane(handle, frame.h)) break;
        complete = read_plane(handle, frame.s1);
        complete = complete && read_plane(handle, frame.s2);
        complete = complete && read_plane(handle, frame.codeword);
        if (!complete) begin
          fail($sformatf("%s ends inside frame %0d", path, frames));
          break;
        end
        for (int c = 0; c < NUM_COLS; c++) frame.m[c] = '0;
        frame.want_success  = 1'b1;
        frame.want_codeword = 1'b1;
        submit(frame);
        frames++;
      end
      $fclose(handle);
      wait_idle();
      if (frames != 3) fail($sformatf("%s holds %0d frames, 3 expected", path, frames));
    endtask
  endclass

  `include "tests_mutants.svh"

  // MAIN

  task automatic finish();
    $display("slot memory: %0d reads, %0d X writes, %0d errors", u_slots.reads, u_slots.writes,
             u_slots.errors);
    errors += u_slots.errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in test %s", errors, test_name);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  initial begin : main
    bit          handled;
    string       matrix_path;
    string       pool_path;
    int          words;
    longint unsigned max_cycles;

    errors         = 0;
    frame_count    = 0;
    results_handle = 0;
    dispatch_gaps  = 1'b1;
    reuse_delay    = 16;
    reset_request  = 1'b0;
    reset_hold     = 4;
    release_ok     = 1'b0;
    success_count  = 0;
    checked_count  = 0;
    foreach (end_layer_hits[k]) end_layer_hits[k] = 0;
    foreach (slot_busy[s]) begin
      slot_busy[s]    = 1'b0;
      slot_free_at[s] = 0;
    end
    foreach (stat_count[n]) stat_count[n] = 0;
    done_count    = 0;
    fail_count    = 0;
    iteration_sum = 0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    verbose = $test$plusargs("VERBOSE");
    stop_at_error = $test$plusargs("STOP_AT_ERROR");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MATRIX=%s", matrix_path)) matrix_path = "dv/tests/cases/code_matrix.hex";
    if (!$value$plusargs("POOL=%s", pool_path)) pool_path = "build/code/pool.hex";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 20_000_000;
    $display("test %s seed %0d", test_name, seed);
    rng         = new(seed);
    control_rng = new(seed + 1000);
    void'($urandom(seed));

    // configuration at its reset values
    cfg = '0;
    cfg.llr_tables       = bs_dec_model::default_tables();
    cfg.iter_limit       = {4{ITER_W'(20)}};
    cfg.offset           = 1;
    cfg.early_term       = 1'b1;
    cfg.erased_threshold = 64;
    cfg.sense_timeout    = 24'h100000;
    cfg.reliability      = 4;
    cfg.promote_threshold = 3;
    cfg.age_limit        = 8;
    cfg.defect_size_log2 = 10;
    matrix.en    = 1'b0;
    matrix.we    = 1'b0;
    matrix.addr  = '0;
    matrix.wdata = '0;
    model = new();
    model.keep_decisions = 1'b1;

    if (!read_image(matrix_path, team_image)) fail({"cannot read the matrix image ", matrix_path});
    words = read_words(pool_path, pool);
    if (words <= 0) fail({"cannot read the codeword pool ", pool_path});
    else $display("%0d codewords in the pool", words);
    if (errors != 0) finish();

    fork
      begin
        wait (cycle >= max_cycles);
        fail($sformatf("test still running after %0d cycles", max_cycles));
        finish();
      end
    join_none

    // the DUT starts from whatever state it holds, reset is applied after a few cycles
    tests::step(3);
    tests::apply_reset(5);
    tests::load_matrix(team_image);
    if (errors != 0) finish();

    case (test_name)
      "smoke":      tests::test_smoke();
      "random":     tests::test_random();
      "positions":  tests::test_positions();
      "hazard":     tests::test_hazard();
      "shapes":     tests::test_shapes();
      "flip":       tests::test_flip_after_end();
      "full_limit": tests::test_full_limit();
      "mask":       tests::test_mask();
      "reset":      tests::test_reset();
      "extreme":    tests::test_extreme();
      "throughput": tests::test_throughput();
      "statistics": tests::test_statistics();
      "fer":        tests::test_fer();
      "miscorrection": tests::test_miscorrection();
      default: begin
        mutant_tests::run(test_name, handled);
        if (!handled) fail({"unknown test ", test_name});
      end
    endcase

    tests::check_statistics();
    $display("%0d frames checked, %0d decoded", checked_count, success_count);
    finish();
  end

  // STOP AT THE FIRST ERROR
  // The block comes last, so that the processes above keep their random seeds.
  always @(posedge clk) begin
    if (stop_at_error && (errors != 0 || u_slots.errors != 0)) finish();
  end

endmodule
