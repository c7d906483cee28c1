// Formal harness of the stuck-cell learner's run sequence against a free cache and slot buffer.
module bs_stuck_learner_formal
  import bs_pkg::*;
  import bs_defect_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input logic              start_valid,
    input logic [SLOT_W-1:0] start_slot,
    input key_t              start_key,
    input page_type_e        start_page_type,
    input read_mode_e        start_mode,

    input logic                        lookup_ready,
    input logic                        answer_valid,
    input entry_outcome_e              answer_outcome,
    input logic                        beat_valid,
    input logic     [AXI_DATA_W-1:0]   beat_data,
    input logic                        commit_ready,
    input logic                        commit_done,
    input logic                        commit_error,
    input logic [NUM_PLANES-1:0][Z-1:0] slot_rdata
);

  // DESIGN
  bs_learn_job_if job ();
  bs_learn_if entry ();
  bs_slot_if slot ();

  logic [NUM_STATS-1:0] stat_event;
  logic [BEAT_INDEX_W:0] beats_in_q;

  assign job.start_valid     = start_valid;
  assign job.start_slot      = start_slot;
  assign job.start_key       = start_key;
  assign job.start_page_type = start_page_type;
  assign job.start_mode      = start_mode;
  assign entry.lookup_ready  = lookup_ready;
  assign entry.answer_valid  = answer_valid;
  assign entry.answer_outcome = answer_outcome;
  assign entry.beat_valid    = beat_valid;
  assign entry.beat_index    = BEAT_INDEX_W'(beats_in_q);
  assign entry.beat_data     = beat_data;
  assign entry.commit_ready  = commit_ready;
  assign entry.commit_done   = commit_done;
  assign entry.commit_error  = commit_error;
  assign slot.rdata          = slot_rdata;

  bs_stuck_learner u_learner (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .job       (job),
      .entry     (entry),
      .slot      (slot),
      .stat_event(stat_event)
  );

  // RESET
  logic started_q = 1'b0;
  logic out_of_reset_q;
  logic checking;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    out_of_reset_q <= rst_n;
  end

  assign checking = rst_n && out_of_reset_q;

  // RUN PHASES
  // The same phase tracker as the checker's ORDER group.
  typedef enum logic [2:0] {
    PH_IDLE,
    PH_LOOKUP,
    PH_ANSWER,
    PH_ENTRY,
    PH_COMMIT,
    PH_RESPONSE,
    PH_FINISH
  } phase_e;

  phase_e                phase_q;
  logic                  present_q;
  logic                  bad_q;
  logic                  second_q;  // the first answer was corrupt
  logic [BEAT_INDEX_W:0] beats_out_q;
  key_t                  job_key_q;
  logic [SLOT_W-1:0]     job_slot_q;
  logic                  start;
  logic                  lookup;
  logic                  commit_beat;
  entry_header_t         header;

  assign start = start_valid && job.start_ready;
  assign lookup = entry.lookup_valid && lookup_ready;
  assign commit_beat = entry.commit_valid && commit_ready;
  assign header = entry.commit_data;

  always_ff @(posedge clk) begin
    if (start) begin
      job_key_q  <= start_key;
      job_slot_q <= start_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q     <= PH_IDLE;
      present_q   <= 1'b0;
      bad_q       <= 1'b0;
      second_q    <= 1'b0;
      beats_in_q  <= '0;
      beats_out_q <= '0;
    end else begin
      case (phase_q)
        PH_IDLE: begin
          if (start) begin
            phase_q     <= PH_LOOKUP;
            second_q    <= 1'b0;
            beats_out_q <= '0;
          end
        end
        PH_LOOKUP: begin
          if (lookup) phase_q <= PH_ANSWER;
        end
        PH_ANSWER: begin
          if (answer_valid) begin
            phase_q   <= PH_ENTRY;
            present_q <= answer_outcome == ENTRY_PRESENT;
            bad_q     <= answer_outcome == ENTRY_BAD;
            if (answer_outcome == ENTRY_CORRUPT && !second_q) begin
              phase_q  <= PH_LOOKUP;
              second_q <= 1'b1;
            end
          end
        end
        PH_ENTRY, PH_COMMIT: begin
          if (entry.abandon) begin
            phase_q <= PH_FINISH;
          end else if (commit_beat) begin
            phase_q     <= entry.commit_last ? PH_RESPONSE : PH_COMMIT;
            beats_out_q <= beats_out_q + 1'b1;
          end
        end
        PH_RESPONSE: begin
          if (commit_done) phase_q <= PH_FINISH;
        end
        PH_FINISH: begin
          if (job.done_valid) phase_q <= PH_IDLE;
        end
        default: phase_q <= PH_IDLE;
      endcase
      if (phase_q == PH_IDLE && start) begin
        beats_in_q <= '0;
      end else if (beat_valid) begin
        beats_in_q <= beats_in_q + 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // The scheduler holds a start until it is taken (start_held). The cache answers once a lookup
  // is taken, sends a present entry's 17 beats in order after the answer and a write response
  // only after the last commit beat (answer_in_order, beats_of_present, response_in_order).
  logic start_pending_q;
  logic [SLOT_W-1:0] start_slot_q;
  key_t start_key_q;

  always_ff @(posedge clk) begin
    start_pending_q <= rst_n && start_valid && !job.start_ready;
    start_slot_q    <= start_slot;
    start_key_q     <= start_key;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      if (start_pending_q) begin
        assume (start_valid && start_slot == start_slot_q && start_key == start_key_q);
      end
      assume (!answer_valid || phase_q == PH_ANSWER);
      assume (!beat_valid || (phase_q == PH_ENTRY && present_q && 32'(beats_in_q) < ENTRY_BEATS));
      assume (!commit_done || phase_q == PH_RESPONSE);
    end
  end

  // PROPERTIES
  // Each names the concurrent assertion of bs_stuck_learner_checker that it mirrors.
  always_comb begin
    if (checking) begin
      assert (!start || phase_q == PH_IDLE);  // start_when_idle
      assert (!entry.lookup_valid || phase_q == PH_LOOKUP);  // lookup_in_order
      assert (!entry.lookup_valid || entry.lookup_again == second_q);  // second_fetch_marked
      // commit_in_order
      assert (!entry.commit_valid || ((phase_q == PH_ENTRY || phase_q == PH_COMMIT) && !bad_q &&
                                      (!present_q || 32'(beats_in_q) == ENTRY_BEATS)));
      // commit_length
      assert (!commit_beat || entry.commit_last == (32'(beats_out_q) == ENTRY_BEATS - 1));
      // header_fields, key and valid terms
      assert (!(commit_beat && beats_out_q == '0) || (header.valid && header.key == job_key_q));
      assert (!entry.abandon || (phase_q == PH_ENTRY && !entry.commit_valid));  // abandon_in_order
      assert (!job.done_valid || phase_q == PH_FINISH);  // done_in_order
      assert (!job.done_valid || job.done_slot == job_slot_q);  // done_slot_of_run
      assert (!slot.en || (!slot.we && phase_q == PH_ENTRY));  // slot_reads_in_job
      assert (!slot.en || slot.slot == job_slot_q);  // slot_of_run
    end
  end

endmodule
