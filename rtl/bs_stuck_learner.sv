// Stuck-cell learner: updates a codeword's defect entry from a clean decode and commits it.
module bs_stuck_learner
  import bs_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  cfg_t                 cfg,
    bs_learn_job_if.learner      job,
    bs_learn_if.learner          entry,
    bs_slot_if.client            slot,
    output logic [NUM_STATS-1:0] stat_event    // one-cycle pulses at STAT_LEARN_COMMITS (OKAY response), STAT_LEARN_ERRORS and STAT_DEFECT_REBUILDS, zero elsewhere
);

  import bs_defect_pkg::*;

  localparam int unsigned CANDIDATES = 2 * ENTRY_SLOTS;
  localparam int unsigned SORT_KEY_W = 1 + HIT_COUNT_W + AGE_W + 1 + POSITION_W;
  localparam int unsigned TOTAL_W = SLOT_COUNT_W + 1;
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(ENTRY_BEATS - 1);
  localparam logic [OVERFLOW_W-1:0] OVERFLOW_MAX = '1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOOKUP,
    ST_ANSWER,
    ST_CAPTURE,
    ST_SCAN,
    ST_SELECT,
    ST_MERGE,
    ST_CRC,
    ST_CRC_WAIT,
    ST_COMMIT,
    ST_RESPONSE,
    ST_ABANDON,
    ST_DONE
  } state_e;

  state_e                               state_q;
  logic              [SLOT_W-1:0]       slot_id_q;
  key_t                                 key_q;
  logic              [7:0]              reliable_index_q;
  read_mode_e                           read_mode_q;
  logic              [3:0]              promote_threshold_q;
  logic              [3:0]              age_limit_q;
  logic                                 present_q;
  logic              [SLOT_COUNT_W-1:0] old_count_q;
  logic              [OVERFLOW_W-1:0]   old_overflow_q;
  logic              [COL_W-1:0]        first_column_q;
  logic              [BEAT_INDEX_W:0]   beats_seen_q;
  logic                                 scan_start_q;
  logic                                 select_start_q;
  logic                                 merge_start_q;
  entry_header_t                        header_q;
  logic              [BEAT_INDEX_W-1:0] beat_q;
  logic                                 committed_q;
  logic                                 learned_q;
  logic                                 again_q;  // second fetch after a corrupt answer
  logic                                 rebuild_q;  // corrupt twice, written afresh

  logic                                 start;
  logic                                 capture;
  logic                                 header_beat;
  entry_header_t                        captured_header;
  logic                                 header_sane;
  logic                                 scan_busy;
  logic                                 select_busy;
  logic                                 merge_busy;
  logic                                 commit_beat;
  logic                                 crc_last;
  logic              [SLOT_COUNT_W:0]   total;  // surviving old slots and new slots
  logic              [15:0]             crc;

  logic [ENTRY_SLOTS-1:0][POSITION_W-1:0] old_position;
  logic                                   new_full;
  logic [SLOT_COUNT_W-1:0]                new_count;
  logic [SLOT_COUNT_W-1:0]                alive_count;
  logic                                   probe_valid;
  logic [ENTRY_SLOT_W-1:0]                probe_index;
  logic                                   probe_h;
  logic                                   probe_evidence;
  logic                                   found_valid;
  logic [POSITION_W-1:0]                  found_position;
  logic                                   found_h;
  logic                                   found_wrapped;


  // RELIABLE TABLE INDICES
  // Every mode is spread over the 8-entry index {H, S1, S2}, so the scan needs one lookup a lane.
  function automatic logic [LLR_W:0] magnitude_of(llr_t value);
    logic signed [LLR_W:0] wide;
    wide = {value[LLR_W-1], value};
    return wide[LLR_W] ? -wide : wide;
  endfunction

  logic [7:0] reliable_index;

  always_comb begin
    for (int index = 0; index < 8; index++) begin
      case (job.start_mode)
        READ_SOFT3: begin
          reliable_index[index] = magnitude_of(cfg.llr_tables[job.start_page_type].soft3[index]) >=
              (LLR_W + 1)'(cfg.reliability);
        end
        READ_SOFT2: begin
          reliable_index[index] = magnitude_of(
              cfg.llr_tables[job.start_page_type].soft2[index>>1]) >= (LLR_W + 1)'(cfg.reliability);
        end
        default: reliable_index[index] = 1'b1;
      endcase
    end
  end

  // JOB
  assign job.start_ready = state_q == ST_IDLE;
  assign start = job.start_valid && job.start_ready;

  always_ff @(posedge clk) begin
    if (start) begin
      slot_id_q           <= job.start_slot;
      key_q               <= job.start_key;
      reliable_index_q    <= reliable_index;
      read_mode_q         <= job.start_mode;
      promote_threshold_q <= cfg.promote_threshold;
      age_limit_q         <= cfg.age_limit;
    end
  end

  // ENTRY CAPTURE
  assign capture = entry.beat_valid && (state_q == ST_ANSWER || state_q == ST_CAPTURE);
  assign header_beat = capture && entry.beat_index == '0;
  assign captured_header = entry.beat_data;
  assign header_sane = 32'(old_count_q) <= ENTRY_SLOTS && 32'(first_column_q) < NUM_COLS;

  always_ff @(posedge clk) begin
    if (state_q == ST_ANSWER && entry.answer_valid) begin
      present_q      <= entry.answer_outcome == ENTRY_PRESENT;
      old_count_q    <= '0;
      old_overflow_q <= '0;
      first_column_q <= '0;
    end
    if (header_beat) begin
      old_count_q    <= captured_header.count;
      old_overflow_q <= captured_header.overflow;
      first_column_q <= captured_header.next_column;
    end
  end

  // Entry beats are written into the lists a cycle after they arrive, so the port's input delay
  // does not meet the write select of the old list. The beat is decoded ahead of that register,
  // because the select fans out to every old slot.
  logic [ENTRY_BEATS-2:0] capture_select_q;  // bit 0 for slot beat 1
  logic [ AXI_DATA_W-1:0] capture_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_select_q <= '0;
    end else begin
      for (int beat = 1; beat < ENTRY_BEATS; beat++) begin
        capture_select_q[beat-1] <= capture && 32'(entry.beat_index) == beat;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      capture_data_q <= entry.beat_data;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_LOOKUP) begin
      beats_seen_q <= '0;
    end else if (capture) begin
      beats_seen_q <= beats_seen_q + 1'b1;
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      scan_start_q   <= 1'b0;
      select_start_q <= 1'b0;
      merge_start_q  <= 1'b0;
      committed_q    <= 1'b0;
      learned_q      <= 1'b0;
      again_q        <= 1'b0;
      rebuild_q      <= 1'b0;
    end else begin
      scan_start_q   <= 1'b0;
      select_start_q <= 1'b0;
      merge_start_q  <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q     <= ST_LOOKUP;
            committed_q <= 1'b0;
            learned_q   <= 1'b0;
            again_q     <= 1'b0;
            rebuild_q   <= 1'b0;
          end
        end
        ST_LOOKUP: begin
          if (entry.lookup_ready) begin
            state_q <= ST_ANSWER;
          end
        end
        ST_ANSWER: begin
          if (entry.answer_valid) begin
            case (entry.answer_outcome)
              ENTRY_PRESENT: state_q <= ST_CAPTURE;
              ENTRY_ABSENT: begin
                state_q      <= ST_SCAN;
                scan_start_q <= 1'b1;
              end
              // A corrupt entry is read once more, because one bad read of a good copy must not
              // overwrite it. Corrupt again, it is built afresh from this job alone.
              ENTRY_CORRUPT: begin
                if (again_q) begin
                  state_q      <= ST_SCAN;
                  scan_start_q <= 1'b1;
                  rebuild_q    <= 1'b1;
                end else begin
                  state_q <= ST_LOOKUP;
                  again_q <= 1'b1;
                end
              end
              default: state_q <= ST_ABANDON;
            endcase
          end
        end
        ST_CAPTURE: begin
          if (32'(beats_seen_q) == ENTRY_BEATS) begin
            if (header_sane) begin
              state_q      <= ST_SCAN;
              scan_start_q <= 1'b1;
            end else begin
              state_q <= ST_ABANDON;
            end
          end
        end
        ST_SCAN: begin
          if (!scan_start_q && !scan_busy) begin
            if (!present_q && !rebuild_q && new_count == '0) begin
              state_q <= ST_ABANDON;
            end else if (32'(total) > ENTRY_SLOTS) begin
              state_q        <= ST_SELECT;
              select_start_q <= 1'b1;
            end else begin
              state_q       <= ST_MERGE;
              merge_start_q <= 1'b1;
            end
          end
        end
        ST_SELECT: begin
          if (!select_start_q && !select_busy) begin
            state_q       <= ST_MERGE;
            merge_start_q <= 1'b1;
          end
        end
        ST_MERGE: begin
          if (!merge_start_q && !merge_busy) begin
            state_q <= ST_CRC;
          end
        end
        ST_CRC: begin
          if (beat_q == LAST_BEAT) begin
            state_q <= ST_CRC_WAIT;
          end
        end
        ST_CRC_WAIT: begin
          if (crc_last) begin
            state_q <= ST_COMMIT;
          end
        end
        ST_COMMIT: begin
          if (commit_beat && beat_q == LAST_BEAT) begin
            state_q <= ST_RESPONSE;
          end
        end
        ST_RESPONSE: begin
          if (entry.commit_done) begin
            state_q     <= ST_DONE;
            committed_q <= 1'b1;
            learned_q   <= !entry.commit_error;
          end
        end
        ST_ABANDON: begin
          state_q <= ST_DONE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // LOOKUP AND ABANDON
  assign entry.lookup_valid = state_q == ST_LOOKUP;
  assign entry.lookup_key = key_q;
  assign entry.lookup_again = again_q;
  assign entry.abandon = state_q == ST_ABANDON;

  // SCAN
  bs_learn_scan #(
      .SLOTS(ENTRY_SLOTS)
  ) u_scan (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (scan_start_q),
      .slot_id       (slot_id_q),
      .first_column  (first_column_q),
      .old_count     (old_count_q),
      .old_position  (old_position),
      .reliable_index(reliable_index_q),
      .read_mode     (read_mode_q),
      .halt          (new_full),
      .busy          (scan_busy),
      .slot          (slot),
      .probe_valid   (probe_valid),
      .probe_index   (probe_index),
      .probe_h       (probe_h),
      .probe_evidence(probe_evidence),
      .found_valid   (found_valid),
      .found_position(found_position),
      .found_h       (found_h),
      .found_wrapped (found_wrapped)
  );

  // LISTS AND SELECTION
  logic         [CANDIDATES-1:0]                 candidate_valid;
  logic         [CANDIDATES-1:0][SORT_KEY_W-1:0] candidate_key;
  logic         [CANDIDATES-1:0]                 keep;
  logic         [CANDIDATES-1:0]                 merge_keep;
  defect_slot_t [ENTRY_SLOTS-1:0]                merged_slot;
  logic         [SLOT_COUNT_W-1:0]               merged_count;

  bs_learn_lists #(
      .SLOTS     (ENTRY_SLOTS),
      .SORT_KEY_W(SORT_KEY_W)
  ) u_lists (
      .clk              (clk),
      .rst_n            (rst_n),
      .promote_threshold(promote_threshold_q),
      .age_limit        (age_limit_q),
      .capture_select   (capture_select_q),
      .capture_data     (capture_data_q),
      .init             (scan_start_q),
      .init_count       (old_count_q),
      .first_column     (first_column_q),
      .probe_valid      (probe_valid),
      .probe_index      (probe_index),
      .probe_h          (probe_h),
      .probe_evidence   (probe_evidence),
      .found_valid      (found_valid),
      .found_position   (found_position),
      .found_h          (found_h),
      .found_wrapped    (found_wrapped),
      .old_position     (old_position),
      .new_full         (new_full),
      .new_count        (new_count),
      .alive_count      (alive_count),
      .candidate_valid  (candidate_valid),
      .candidate_key    (candidate_key),
      .keep             (merge_keep),
      .merge_start      (merge_start_q),
      .merge_busy       (merge_busy),
      .merged_slot      (merged_slot),
      .merged_count     (merged_count)
  );

  bs_learn_select #(
      .SLOTS     (ENTRY_SLOTS),
      .CANDIDATES(CANDIDATES),
      .SORT_KEY_W(SORT_KEY_W)
  ) u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (select_start_q),
      .candidate_valid(candidate_valid),
      .candidate_key  (candidate_key),
      .busy           (select_busy),
      .keep           (keep)
  );

  // The search runs only when the entry overflows, and every candidate is kept otherwise.
  assign merge_keep = (32'(total) > ENTRY_SLOTS) ? keep : candidate_valid;

  // HEADER
  logic [OVERFLOW_W:0] overflow_sum;

  assign total = TOTAL_W'(alive_count) + TOTAL_W'(new_count);
  assign overflow_sum = (OVERFLOW_W + 1)'(old_overflow_q) +
      (OVERFLOW_W + 1)'(total - TOTAL_W'(merged_count));

  always_ff @(posedge clk) begin
    if (state_q == ST_MERGE) begin
      header_q             <= '0;
      header_q.key         <= key_q;
      header_q.valid       <= 1'b1;
      header_q.count       <= merged_count;
      header_q.overflow    <= overflow_sum[OVERFLOW_W] ? OVERFLOW_MAX : overflow_sum[OVERFLOW_W-1:0];
      header_q.next_column <= (first_column_q == COL_W'(NUM_COLS - 1)) ? '0 : first_column_q + 1'b1;
    end else if (state_q == ST_CRC_WAIT && crc_last) begin
      header_q.crc <= crc;
    end
  end

  // BEATS
  localparam int unsigned SLOT_BEAT_W = $clog2(ENTRY_BEATS - 1);

  logic       [AXI_DATA_W-1:0]        beat_data;
  slot_beat_t [ENTRY_BEATS-2:0]        merged_beats;

  assign merged_beats = merged_slot;

  always_comb begin
    if (beat_q == '0) begin
      beat_data = header_q;
    end else begin
      beat_data = merged_beats[SLOT_BEAT_W'(beat_q-1'b1)];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q != ST_CRC && state_q != ST_COMMIT) begin
      beat_q <= '0;
    end else if (state_q == ST_CRC || commit_beat) begin
      beat_q <= (beat_q == LAST_BEAT) ? '0 : beat_q + 1'b1;
    end
  end

  // CRC-16
  bs_crc16_128 u_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (state_q == ST_MERGE),
      .in_valid(state_q == ST_CRC),
      .in_last (beat_q == LAST_BEAT),
      .in_data (beat_data),
      .out_last(crc_last),
      .crc     (crc)
  );

  // COMMIT
  assign entry.commit_valid = state_q == ST_COMMIT;
  assign entry.commit_data = beat_data;
  assign entry.commit_last = beat_q == LAST_BEAT;
  assign commit_beat = entry.commit_valid && entry.commit_ready;

  // DONE AND STATISTICS
  assign job.done_valid = state_q == ST_DONE;
  assign job.done_slot = slot_id_q;
  assign job.done_learned = learned_q;

  always_comb begin
    stat_event = '0;
    stat_event[STAT_LEARN_COMMITS] = state_q == ST_DONE && committed_q && learned_q;
    stat_event[STAT_LEARN_ERRORS] = state_q == ST_DONE && committed_q && !learned_q;
    stat_event[STAT_DEFECT_REBUILDS] = scan_start_q && rebuild_q;
  end

  // UNUSED
  logic unused_signals;

  assign unused_signals = ^{cfg, captured_header};

endmodule
