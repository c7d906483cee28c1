// Handshake, ordering and committed-entry rules of the stuck-cell learner.
module bs_stuck_learner_checker
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned SORT_KEY_W = 1 + HIT_COUNT_W + AGE_W + 1 + POSITION_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start_valid,
    input logic                    start_ready,
    input logic [      SLOT_W-1:0] start_slot,
    input key_t                    start_key,
    input logic                    done_valid,
    input logic [      SLOT_W-1:0] done_slot,
    input logic                    done_learned,
    input logic                    lookup_valid,
    input logic                    lookup_ready,
    input key_t                    lookup_key,
    input logic                    lookup_again,
    input logic                    answer_valid,
    input entry_outcome_e          answer_outcome,
    input logic                    beat_valid,
    input logic                    commit_valid,
    input logic                    commit_ready,
    input logic [  AXI_DATA_W-1:0] commit_data,
    input logic                    commit_last,
    input logic                    commit_done,
    input logic                    commit_error,
    input logic                    abandon,
    input logic                    stat_commit,
    input logic                    stat_error,
    input logic                    stat_rebuild,
    input logic                    slot_en,
    input logic                    slot_we,
    input logic [      SLOT_W-1:0] slot_slot,
    input logic [       COL_W-1:0] slot_addr,

    input logic                                          found_valid,
    input logic [                      POSITION_W-1:0]   found_position,
    input logic                                          new_full,
    input logic [                    SLOT_COUNT_W-1:0]   new_count,
    input logic [                    SLOT_COUNT_W-1:0]   alive_count,
    input logic [   2*ENTRY_SLOTS-1:0]                   candidate_valid,
    input logic [   2*ENTRY_SLOTS-1:0][SORT_KEY_W-1:0]   candidate_key,
    input logic                                          scan_start,
    input logic                                          select_start,
    input logic                                          merge_start,
    input logic [   2*ENTRY_SLOTS-1:0]                   merge_keep,
    input defect_slot_t [ENTRY_SLOTS-1:0]                merged_slot,
    input logic [                    SLOT_COUNT_W-1:0]   merged_count,
    input logic [                    SLOT_COUNT_W-1:0]   old_count,
    input logic                                          merge_busy,
    input logic                                          found_wrapped,
    input logic                                          probe_valid,
    input logic [                    ENTRY_SLOT_W-1:0]   probe_index
);

  // From the entry's arrival to the first commit beat or the abandon, the learner works without
  // waiting on anyone: a probe, a scan, the selection, the merge and the CRC pass.
  localparam int unsigned WORK_LIMIT = 1024;

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_LOOKUP,
    PH_ANSWER,
    PH_ENTRY,
    PH_COMMIT,
    PH_RESPONSE,
    PH_FINISH
  } phase_e;

  phase_e phase_q;
  logic   present_q;
  logic   bad_q;
  logic   learned_q;
  logic   committed_q;
  logic   second_q;   // the first answer was corrupt
  logic   rebuild_q;  // the second was corrupt too
  logic   [BEAT_INDEX_W:0] beats_in_q;
  logic   [BEAT_INDEX_W:0] beats_out_q;

  key_t   job_key_q;
  logic   [SLOT_W-1:0] job_slot_q;
  logic start;
  logic lookup;
  logic commit_beat;

  assign start = start_valid && start_ready;
  assign lookup = lookup_valid && lookup_ready;
  assign commit_beat = commit_valid && commit_ready;

  always_ff @(posedge clk) begin
    if (start) begin
      job_key_q  <= start_key;
      job_slot_q <= start_slot;
    end
  end

  // HANDSHAKES
  // The sampled rst_n keeps the last edge of a reset from starting an attempt. Disable iff sees the
  // current rst_n, which a release in the same time step has already raised.
  start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && start_valid && !start_ready |=> start_valid && $stable(
      start_slot
  ) && $stable(
      start_key
  ))
  else $error("learner start changed before it was taken");

  lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup_key
  ))
  else $error("learner lookup changed before it was taken");

  commit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && commit_valid && !commit_ready |=>
      commit_valid && $stable(
      commit_data
  ) && $stable(
      commit_last
  ))
  else $error("commit beat changed before it was taken");

  // ORDER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q     <= PH_IDLE;
      present_q   <= 1'b0;
      bad_q       <= 1'b0;
      learned_q   <= 1'b0;
      committed_q <= 1'b0;
      second_q    <= 1'b0;
      rebuild_q   <= 1'b0;
      beats_in_q  <= '0;
      beats_out_q <= '0;
    end else begin
      case (phase_q)
        PH_IDLE: begin
          if (start) begin
            phase_q     <= PH_LOOKUP;
            learned_q   <= 1'b0;
            committed_q <= 1'b0;
            second_q    <= 1'b0;
            rebuild_q   <= 1'b0;
            beats_in_q  <= '0;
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
            if (answer_outcome == ENTRY_CORRUPT) begin
              if (second_q) begin
                rebuild_q <= 1'b1;
              end else begin
                phase_q  <= PH_LOOKUP;
                second_q <= 1'b1;
              end
            end
          end
        end
        PH_ENTRY, PH_COMMIT: begin
          if (abandon) begin
            phase_q <= PH_FINISH;
          end else if (commit_beat) begin
            phase_q     <= commit_last ? PH_RESPONSE : PH_COMMIT;
            beats_out_q <= beats_out_q + 1'b1;
          end
        end
        PH_RESPONSE: begin
          if (commit_done) begin
            phase_q     <= PH_FINISH;
            committed_q <= 1'b1;
            learned_q   <= !commit_error;
          end
        end
        PH_FINISH: begin
          if (done_valid) phase_q <= PH_IDLE;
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

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> phase_q == PH_IDLE)
  else $error("learner took a start while a job was open");

  lookup_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> phase_q == PH_LOOKUP)
  else $error("lookup outside its step");

  answer_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |-> phase_q == PH_ANSWER)
  else $error("answer without a waiting lookup");

  beats_of_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> phase_q == PH_ENTRY && present_q && 32'(beats_in_q) < ENTRY_BEATS)
  else $error("entry beat outside a present answer");

  commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> (phase_q == PH_ENTRY || phase_q == PH_COMMIT) && !bad_q &&
      (!present_q || 32'(beats_in_q) == ENTRY_BEATS))
  else $error("commit outside its step, after a bad answer or before the entry arrived");

  commit_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_beat |-> commit_last == (32'(beats_out_q) == ENTRY_BEATS - 1))
  else $error("commit_last on beat %0d", $sampled(beats_out_q));

  abandon_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      abandon |-> phase_q == PH_ENTRY && !commit_valid)
  else $error("abandon outside its step");

  // REBUILD
  // A corrupt answer is fetched once more, and only a second corrupt answer starts a rebuild, which
  // is always written.
  second_fetch_marked :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> lookup_again == second_q)
  else
    $error(
        "lookup marked as a second fetch %b after %0d corrupt answers",
        $sampled(
            lookup_again
        ),
        $sampled(
            second_q
        )
    );

  rebuild_counted :
  assert property (@(posedge clk) disable iff (!rst_n) stat_rebuild == (rebuild_q && scan_start))
  else $error("DEFECT_REBUILDS pulse out of step");

  rebuild_not_abandoned :
  assert property (@(posedge clk) disable iff (!rst_n) abandon |-> !rebuild_q)
  else $error("rebuild abandoned");

  response_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> phase_q == PH_RESPONSE)
  else $error("write response without a commit");

  done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> phase_q == PH_FINISH)
  else $error("done before the abandon or the write response");

  learned_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> done_learned == (committed_q && learned_q))
  else
    $error(
        "learned flag %b for a write-back %b with response OKAY %b",
        $sampled(
            done_learned
        ),
        $sampled(
            committed_q
        ),
        $sampled(
            learned_q
        )
    );

  statistics :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_commit == (done_valid && committed_q && learned_q) &&
      stat_error == (done_valid && committed_q && !learned_q))
  else $error("learner statistics pulse out of step");

  // The learner reads and reports only the slot of its own run, which the scheduler relies on.
  done_slot_of_run :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_slot == job_slot_q)
  else
    $error(
        "learner done for slot %0d, run was for slot %0d", $sampled(done_slot), $sampled(job_slot_q)
    );

  // SLOT PORT
  slot_reads_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_en |-> !slot_we && 32'(slot_addr) < NUM_COLS && phase_q == PH_ENTRY)
  else $error("learner slot access outside its scan or out of range");

  slot_of_run :
  assert property (@(posedge clk) disable iff (!rst_n) slot_en |-> slot_slot == job_slot_q)
  else
    $error(
        "learner read slot %0d during a run for slot %0d", $sampled(slot_slot), $sampled(job_slot_q)
    );

  // LISTS
  // Candidates 0 to 63 are the old slots and 64 to 127 the new list, and every key ends in the
  // inverted position. The functions take the lists as arguments so that they see sampled values.
  typedef logic [2*ENTRY_SLOTS-1:0][SORT_KEY_W-1:0] key_list_t;

  function automatic logic stored(logic [POSITION_W-1:0] position, logic [2*ENTRY_SLOTS-1:0] valid,
                                  key_list_t key);
    for (int index = 0; index < 2 * ENTRY_SLOTS; index++) begin
      if (valid[index] && ~key[index][POSITION_W-1:0] == position) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic candidates_unique(logic [2*ENTRY_SLOTS-1:0] valid, key_list_t key);
    for (int first = 0; first < 2 * ENTRY_SLOTS; first++) begin
      for (int second = first + 1; second < 2 * ENTRY_SLOTS; second++) begin
        if (valid[first] && valid[second] &&
            key[first][POSITION_W-1:0] == key[second][POSITION_W-1:0]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic merged_ascending(defect_slot_t [ENTRY_SLOTS-1:0] slots,
                                            logic [SLOT_COUNT_W-1:0] count);
    for (int index = 1; index < ENTRY_SLOTS; index++) begin
      if (index < 32'(count) && slots[index].position <= slots[index-1].position) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The alive count and the merged list are loaded at the scan and the merge start.
  logic listed_q;
  logic merged_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed_q <= 1'b0;
      merged_q <= 1'b0;
    end else begin
      if (scan_start) listed_q <= 1'b1;
      if (merge_start) merged_q <= 1'b1;
    end
  end

  // SCAN ORDER
  // Probes come in slot order, and finds in scan order from c0, wrapped columns last.
  logic [SLOT_COUNT_W-1:0] probes_q;
  logic                    any_found_q;
  logic [  POSITION_W:0]   last_found_q;

  always_ff @(posedge clk) begin
    if (!rst_n || scan_start) begin
      probes_q    <= '0;
      any_found_q <= 1'b0;
    end else begin
      if (probe_valid) probes_q <= probes_q + 1'b1;
      if (found_valid) any_found_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (found_valid) last_found_q <= {found_wrapped, found_position};
  end

  probe_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_valid |-> 32'(probe_index) == 32'(probes_q) && probes_q < old_count)
  else $error("probe of slot %0d after %0d probes", $sampled(probe_index), $sampled(probes_q));

  found_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      found_valid && any_found_q |-> {found_wrapped, found_position} > last_found_q)
  else $error("scan found position %0d out of scan order", $sampled(found_position));

  insert_unstored :
  assert property (@(posedge clk) disable iff (!rst_n) found_valid && !new_full |-> !stored(
      found_position, candidate_valid, candidate_key
  ))
  else $error("scan inserted position %0d, which a list already holds", $sampled(found_position));

  // Checked where the lists are handed to the selection and to the merge, because the pairwise
  // compare is too slow to run every cycle of a top-level test.
  candidates_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_start || merge_start |-> candidates_unique(
      candidate_valid, candidate_key
  ))
  else $error("two list slots hold one position");

  merged_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) merged_q |-> merged_ascending(
      merged_slot, merged_count
  ))
  else $error("merged list not strictly ascending");

  lists_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(new_count) <= ENTRY_SLOTS && (!listed_q || 32'(alive_count) <= ENTRY_SLOTS) &&
      (!merged_q || 32'(merged_count) <= ENTRY_SLOTS))
  else
    $error(
        "list over capacity: new %0d, alive %0d, merged %0d",
        $sampled(
            new_count
        ),
        $sampled(
            alive_count
        ),
        $sampled(
            merged_count
        )
    );

  kept_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) merge_start |-> $countones(
      merge_keep
  ) <= ENTRY_SLOTS && (merge_keep & ~candidate_valid) == '0)
  else $error("merge keeps %0d slots", $countones($sampled(merge_keep)));

  // OVERFLOW POLICY
  // A dropped candidate ranks below every kept one, and as many are kept as fit. The key orders
  // promoted, count, age and scan order, so the rank is a plain compare of keys.
  function automatic logic kept_outrank(logic [2*ENTRY_SLOTS-1:0] valid, key_list_t key,
                                        logic [2*ENTRY_SLOTS-1:0] kept);
    for (int first = 0; first < 2 * ENTRY_SLOTS; first++) begin
      for (int second = 0; second < 2 * ENTRY_SLOTS; second++) begin
        if (kept[first] && valid[second] && !kept[second] && key[first] <= key[second]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic promoted_alive(logic [2*ENTRY_SLOTS-1:0] valid, key_list_t key,
                                          logic [SLOT_COUNT_W-1:0] count);
    for (int index = 0; index < ENTRY_SLOTS; index++) begin
      if (index < 32'(count) && key[index][SORT_KEY_W-1] && !valid[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  kept_by_rank :
  assert property (@(posedge clk) disable iff (!rst_n) merge_start |-> kept_outrank(
      candidate_valid, candidate_key, merge_keep
  ))
  else $error("merge keeps a slot that ranks below a dropped one");

  kept_all_that_fit :
  assert property (@(posedge clk) disable iff (!rst_n) merge_start |-> $countones(
      merge_keep
  ) == (($countones(
      candidate_valid
  ) < ENTRY_SLOTS) ? $countones(
      candidate_valid
  ) : ENTRY_SLOTS))
  else
    $error(
        "merge keeps %0d slots of %0d",
        $countones(
            $sampled(merge_keep)
        ),
        $countones(
            $sampled(candidate_valid)
        )
    );

  // An old slot is promoted in its key once probed, and the probes end before the scan does.
  promoted_not_aged :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_start || merge_start |-> promoted_alive(
      candidate_valid, candidate_key, old_count
  ))
  else $error("promoted slot dropped for age");

  // Every kept candidate reaches the merged list, found by position at the end of the merge.
  logic [2*ENTRY_SLOTS-1:0]                 kept_q;
  logic [2*ENTRY_SLOTS-1:0][POSITION_W-1:0] kept_position_q;
  logic                                     merging_q;
  logic                                     merge_busy_q;
  logic                                     merge_end;

  assign merge_end = merging_q && merge_busy_q && !merge_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merging_q    <= 1'b0;
      merge_busy_q <= 1'b0;
    end else begin
      merge_busy_q <= merge_busy;
      if (merge_start) merging_q <= 1'b1;
      else if (merge_end) merging_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_start) begin
      kept_q <= merge_keep;
      for (int index = 0; index < 2 * ENTRY_SLOTS; index++) begin
        kept_position_q[index] <= ~candidate_key[index][POSITION_W-1:0];
      end
    end
  end

  function automatic logic kept_merged(
      logic [2*ENTRY_SLOTS-1:0] kept, logic [2*ENTRY_SLOTS-1:0][POSITION_W-1:0] position,
      defect_slot_t [ENTRY_SLOTS-1:0] slots, logic [SLOT_COUNT_W-1:0] count);
    logic found;
    if (32'(count) != $countones(kept)) return 1'b0;
    for (int index = 0; index < 2 * ENTRY_SLOTS; index++) begin
      found = 1'b0;
      for (int slot = 0; slot < ENTRY_SLOTS; slot++) begin
        if (slot < 32'(count) && slots[slot].position == position[index]) found = 1'b1;
      end
      if (kept[index] && !found) return 1'b0;
    end
    return 1'b1;
  endfunction

  merge_keeps_kept :
  assert property (@(posedge clk) disable iff (!rst_n) merge_end |-> kept_merged(
      kept_q, kept_position_q, merged_slot, merged_count
  ))
  else $error("merged list of %0d slots lost a kept slot", $sampled(merged_count));

  // WORK BOUND
  logic [$clog2(WORK_LIMIT+1)-1:0] work_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n || phase_q != PH_ENTRY || (present_q && 32'(beats_in_q) < ENTRY_BEATS)) begin
      work_cycles_q <= '0;
    end else if (32'(work_cycles_q) < WORK_LIMIT) begin
      work_cycles_q <= work_cycles_q + 1'b1;
    end
  end

  work_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(work_cycles_q) < WORK_LIMIT)
  else $error("learner held its line for %0d cycles without committing", WORK_LIMIT);

  // COMMITTED ENTRY
  // The CRC runs over the beats as they are taken, with the CRC field of the header taken as zero.
  function automatic logic [15:0] crc_step(logic [15:0] crc, logic [AXI_DATA_W-1:0] data);
    for (int byte_index = 0; byte_index < AXI_DATA_W / 8; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        if (crc[15] ^ data[8*byte_index+bit_index]) crc = (crc << 1) ^ 16'h1021;
        else crc = crc << 1;
      end
    end
    return crc;
  endfunction

  logic [SLOT_COUNT_W-1:0]     header_count_q;
  logic [15:0]                 header_crc_q;
  logic          [15:0]       crc_q;
  logic          [POSITION_W:0] last_position_q;  // one above the previous slot's position
  slot_beat_t                 slots;
  entry_header_t              header;
  logic          [15:0]       crc_next;
  logic                       slots_ascending;
  logic                       slots_clear;
  int                         slot_base;

  assign header = commit_data;
  assign slots = commit_data;
  assign slot_base = SLOTS_PER_BEAT * (32'(beats_out_q) - 1);

  always_comb begin
    logic [AXI_DATA_W-1:0] crc_data;
    logic [POSITION_W:0] floor;
    crc_data = commit_data;
    if (beats_out_q == '0) crc_data[AXI_DATA_W-1-:16] = '0;
    crc_next = crc_step((beats_out_q == '0) ? 16'hFFFF : crc_q, crc_data);
    slots_ascending = 1'b1;
    slots_clear = 1'b1;
    floor = last_position_q;
    for (int lane = 0; lane < SLOTS_PER_BEAT; lane++) begin
      if (slot_base + lane < 32'(header_count_q)) begin
        if ({1'b0, slots[lane].position} < floor || 32'(slots[lane].position) >= CODE_BITS ||
            slots[lane].reserved != '0) begin
          slots_ascending = 1'b0;
        end
        floor = {1'b0, slots[lane].position} + 1'b1;
      end else if (slots[lane] != '0) begin
        slots_clear = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_beat) begin
      crc_q <= crc_next;
      if (beats_out_q == '0) begin
        header_count_q  <= header.count;
        header_crc_q    <= header.crc;
        last_position_q <= '0;
      end else begin
        for (int lane = 0; lane < SLOTS_PER_BEAT; lane++) begin
          if (slot_base + lane < 32'(header_count_q)) begin
            last_position_q <= {1'b0, slots[lane].position} + 1'b1;
          end
        end
      end
    end
  end

  header_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_beat && beats_out_q == '0 |->
      header.valid && header.key == job_key_q && 32'(header.count) <= ENTRY_SLOTS && 32'(header.next_column) < NUM_COLS &&
      header.reserved_low == '0 && header.reserved_mid == '0 && header.reserved_high == '0)
  else $error("committed header %h out of format", $sampled(commit_data));

  slots_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_beat && beats_out_q != '0 |-> slots_ascending && slots_clear)
  else $error("slot beat %0d out of order or not clear", $sampled(beats_out_q));

  // Nothing of the corrupt entry is used, so the rebuilt header starts from the empty entry.
  rebuilt_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_beat && beats_out_q == '0 && rebuild_q |->
      header.overflow == '0 && 32'(header.next_column) == 1)
  else $error("rebuilt header %h does not start from an empty entry", $sampled(commit_data));

  crc_correct :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_beat && commit_last |-> crc_next == header_crc_q)
  else $error("committed CRC-16 %h, computed %h", $sampled(header_crc_q), $sampled(crc_next));


endmodule
