// Formal harness of the learner's slot lists through capture, scan, merge and the next run.
module bs_learn_lists_formal
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned SLOTS      = 4,
    parameter int unsigned COUNT_W    = $clog2(SLOTS + 1),
    parameter int unsigned INDEX_W    = $clog2(SLOTS),
    parameter int unsigned SORT_KEY_W = 1 + HIT_COUNT_W + AGE_W + 1 + POSITION_W,
    parameter int unsigned GROUP = 0  // property group, 0 order, 1 capacity, 2 keeps
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [3:0]                    promote_threshold,
    input logic [3:0]                    age_limit,
    input logic [ENTRY_BEATS-2:0]        capture_select,
    input logic [AXI_DATA_W-1:0]         capture_data,
    input logic                          init,
    input logic [COUNT_W-1:0]       free_count,
    input logic [COL_W-1:0]              free_column,
    input logic                          probe_valid,
    input logic [INDEX_W-1:0]       probe_index,
    input logic                          probe_h,
    input logic                          probe_evidence,
    input logic                          found_valid,
    input logic [POSITION_W-1:0]         found_position,
    input logic                          found_h,
    input logic                          found_wrapped,
    input logic                          scan_done,
    input logic [2*SLOTS-1:0]      keep,
    input logic                          merge_start
);

  localparam int unsigned LANE_W = $clog2(Z);
  localparam int unsigned CANDIDATES = 2 * SLOTS;

  // RUN PHASES
  // The learner loads the old list, starts the scan with init, and starts the merge once the scan
  // and any selection are over. The old count and c0 are held from init to the end of the merge.
  // The merge phase ends with its last move, a cycle before merge_busy falls, which lets the next
  // run start a cycle early.
  typedef enum logic [1:0] {
    PH_LOAD,
    PH_SCAN,
    PH_HOLD,
    PH_MERGE
  } phase_e;

  phase_e                  phase_q;
  logic [COUNT_W-1:0] count_q;
  logic [COL_W-1:0]        column_q;
  logic [COUNT_W-1:0] init_count;
  logic [COL_W-1:0]        first_column;

  assign init_count   = (phase_q == PH_LOAD) ? free_count : count_q;
  assign first_column = (phase_q == PH_LOAD) ? free_column : column_q;

  // DESIGN
  logic [SLOTS-1:0][POSITION_W-1:0]   old_position;
  logic                                     new_full;
  logic [COUNT_W-1:0]                  new_count;
  logic [COUNT_W-1:0]                  alive_count;
  logic [CANDIDATES-1:0]                    candidate_valid;
  logic [CANDIDATES-1:0][SORT_KEY_W-1:0]    candidate_key;
  logic                                     merge_busy;
  defect_slot_t [SLOTS-1:0]           merged_slot;
  logic [COUNT_W-1:0]                  merged_count;

  bs_learn_lists #(
      .SLOTS     (SLOTS),
      .SORT_KEY_W(SORT_KEY_W)
  ) u_lists (
      .clk              (clk),
      .rst_n            (rst_n),
      .promote_threshold(promote_threshold),
      .age_limit        (age_limit),
      .capture_select   (capture_select),
      .capture_data     (capture_data),
      .init             (init),
      .init_count       (init_count),
      .first_column     (first_column),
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
      .keep             (keep),
      .merge_start      (merge_start),
      .merge_busy       (merge_busy),
      .merged_slot      (merged_slot),
      .merged_count     (merged_count)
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

  // LIST VIEW
  logic [SLOTS-1:0][POSITION_W-1:0] old_slot;
  logic [SLOTS-1:0][POSITION_W-1:0] new_slot;
  logic [SLOTS-1:0]                 new_wrapped;
  logic [COUNT_W-1:0]                old_left;
  logic [COUNT_W-1:0]                new_left;
  logic [COUNT_W-1:0]                wrapped_count;
  logic [SLOTS-1:0]                 alive;
  logic                                   insert;

  always_comb begin
    for (int index = 0; index < SLOTS; index++) begin
      old_slot[index]    = u_lists.old_slot_q[index].position;
      new_slot[index]    = u_lists.new_slot_q[index].position;
      new_wrapped[index] = u_lists.new_slot_q[index].wrapped;
    end
  end

  assign alive         = u_lists.alive_q;
  assign wrapped_count = u_lists.wrapped_count_q;
  assign insert        = found_valid && !new_full;

  // In the merge the lists shift down as they are used, and only the slots left are compared.
  assign old_left = (phase_q == PH_MERGE) ? u_lists.old_left_q : count_q;
  assign new_left = (phase_q == PH_MERGE) ? u_lists.new_left_q : new_count;

  function automatic logic [SLOTS-1:0] below(logic [COUNT_W-1:0] count);
    logic [SLOTS-1:0] mask;
    for (int index = 0; index < SLOTS; index++) begin
      mask[index] = index < 32'(count);
    end
    return mask;
  endfunction

  // A running sum from the top bit, so that the count of a list shifted down by one is a subterm
  // of the count before the shift.
  function automatic logic [COUNT_W:0] chain_count(logic [SLOTS-1:0] bits);
    logic [COUNT_W:0] sum;
    sum = '0;
    for (int index = SLOTS - 1; index >= 0; index--) begin
      sum = sum + (COUNT_W + 1)'(bits[index]);
    end
    return sum;
  endfunction

  function automatic logic in_code(logic [POSITION_W-1:0] position);
    return 32'(position) < CODE_BITS;
  endfunction

  function automatic logic wrapped_of(logic [POSITION_W-1:0] position, logic [COL_W-1:0] column);
    return position[LANE_W+:COL_W] < column;
  endfunction

  // SCAN TRACKING
  logic [SLOTS-1:0] probed_q;
  logic                   any_found_q;
  logic [POSITION_W:0]    last_rank_q;  // {wrapped, position} of the latest insert, scan order
  logic                   listed_q;
  logic                   merged_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q  <= PH_LOAD;
      listed_q <= 1'b0;
      merged_q <= 1'b0;
    end else begin
      case (phase_q)
        PH_LOAD:  if (init) phase_q <= PH_SCAN;
        PH_SCAN:  if (scan_done) phase_q <= PH_HOLD;
        PH_HOLD:  if (merge_start) phase_q <= PH_MERGE;
        PH_MERGE: if (!u_lists.old_ready && !u_lists.new_ready) phase_q <= PH_LOAD;
        default:  phase_q <= PH_LOAD;
      endcase
      if (init) listed_q <= 1'b1;
      if (merge_start) merged_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == PH_LOAD) begin
      count_q  <= free_count;
      column_q <= free_column;
    end
  end

  logic [COUNT_W-1:0] probes_q;
  logic [COUNT_W-1:0] dead_q;
  logic [COUNT_W-1:0] listed_count_q;  // old count of the latest init

  always_ff @(posedge clk) begin
    if (init) begin
      probed_q    <= '0;
      probes_q       <= '0;
      dead_q         <= '0;
      listed_count_q <= init_count;
      any_found_q <= 1'b0;
    end else begin
      if (probe_valid) begin
        probed_q[probe_index] <= 1'b1;
        probes_q <= probes_q + 1'b1;
        dead_q <= dead_q + COUNT_W'(u_lists.aged_out);
      end
      if (insert) begin
        any_found_q <= 1'b1;
        last_rank_q <= {found_wrapped, found_position};
      end
    end
  end

  // ENVIRONMENT
  // The old list at init is the checked entry, strictly ascending below the code length. The scan
  // probes each old slot once in index order before it ends, and finds positions in scan order from
  // c0, wrapped below c0, never one of the old entry. The selection keeps valid candidates only and
  // at most SLOTS of them, which the selection's own proof shows.
  logic old_ascending;

  always_comb begin
    old_ascending = 32'(free_count) <= SLOTS;
    for (int index = 0; index < SLOTS; index++) begin
      if (index < 32'(free_count) && !in_code(old_slot[index])) old_ascending = 1'b0;
      if (index > 0 && index < 32'(free_count) && old_slot[index] <= old_slot[index-1]) begin
        old_ascending = 1'b0;
      end
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume ((capture_select & (capture_select - 1'b1)) == '0);
      assume (!init || (phase_q == PH_LOAD && old_ascending && capture_select == '0));
      assume (capture_select == '0 || phase_q == PH_LOAD);
      assume (!probe_valid || (phase_q == PH_SCAN && 32'(probe_index) < 32'(count_q) &&
                               !probed_q[probe_index] && 32'(probe_index) == 32'(probes_q)));
      assume (!found_valid || phase_q == PH_SCAN);
      if (insert) begin
        assume (in_code(found_position));
        assume (found_wrapped == wrapped_of(found_position, column_q));
        assume (!any_found_q || {found_wrapped, found_position} > last_rank_q);
        for (int index = 0; index < SLOTS; index++) begin
          assume (!(index < 32'(count_q) && old_slot[index] == found_position));
        end
      end
      assume (!scan_done || (phase_q == PH_SCAN && probes_q == count_q));
      // The other groups take the capacity group's result that the merge never writes past the last
      // slot.
      if (GROUP != 1) begin
        assume (!merged_q || 32'(merged_count) <= SLOTS);
        assume (!(u_lists.take_old || u_lists.take_new) || 32'(merged_count) < SLOTS);
      end
      if (merge_start) begin
        assume (phase_q == PH_HOLD);
        assume ((keep & ~candidate_valid) == '0 && $countones(keep) <= SLOTS);
        // The same count, summed as the merge proof sums it.
        assume (32'(chain_count(
            keep[SLOTS-1:0]
        )) + 32'(chain_count(
            keep[2*SLOTS-1:SLOTS]
        )) <= SLOTS);
      end
    end
  end

  // PROPERTIES
  // Each names the concurrent assertion of bs_stuck_learner_checker that it mirrors.
  logic distinct;
  logic stored;

  always_comb begin
    distinct = 1'b1;
    for (int first = 0; first < CANDIDATES; first++) begin
      for (int second = first + 1; second < CANDIDATES; second++) begin
        if (candidate_valid[first] && candidate_valid[second] &&
            candidate_key[first][POSITION_W-1:0] == candidate_key[second][POSITION_W-1:0]) begin
          distinct = 1'b0;
        end
      end
    end
    stored = 1'b0;
    for (int index = 0; index < CANDIDATES; index++) begin
      if (candidate_valid[index] && ~candidate_key[index][POSITION_W-1:0] == found_position) begin
        stored = 1'b1;
      end
    end
  end

  always_comb begin
    if (checking && GROUP == 1) begin
      // lists_within_capacity
      assert (32'(new_count) <= SLOTS && (!listed_q || 32'(alive_count) <= SLOTS) &&
              (!merged_q || 32'(merged_count) <= SLOTS));
    end
    if (checking && GROUP == 0) begin
      assert (!insert || !stored);  // insert_unstored
      assert (!(phase_q == PH_HOLD) || distinct);  // candidates_distinct
      for (int index = 1; index < SLOTS; index++) begin
        // merged_in_order
        assert (!(merged_q && index < 32'(merged_count)) ||
                merged_slot[index].position > merged_slot[index-1].position);
      end
    end
  end

  // KEPT SLOTS
  // The keep mask and the candidates' positions as the merge starts, and how far each list has
  // moved since.
  logic [CANDIDATES-1:0]                 kept_q;
  logic [CANDIDATES-1:0][POSITION_W-1:0] kept_position_q;
  logic [COUNT_W-1:0]                    old_done;
  logic [COUNT_W-1:0]                    new_done;
  logic                                  merge_end;

  always_ff @(posedge clk) begin
    if (merge_start) begin
      kept_q <= keep;
      for (int index = 0; index < CANDIDATES; index++) begin
        kept_position_q[index] <= ~candidate_key[index][POSITION_W-1:0];
      end
    end
  end

  assign old_done  = count_q - old_left;
  assign new_done  = new_count - new_left;
  assign merge_end = phase_q == PH_MERGE && !u_lists.old_ready && !u_lists.new_ready;

  function automatic logic in_merged(logic [POSITION_W-1:0] position);
    for (int index = 0; index < SLOTS; index++) begin
      if (index < 32'(merged_count) && merged_slot[index].position == position) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_comb begin
    if (checking && GROUP == 2) begin
      if (phase_q == PH_HOLD) begin
        for (int index = 0; index < SLOTS; index++) begin
          // promoted_not_aged
          assert (!(index < 32'(count_q) && candidate_key[index][SORT_KEY_W-1]) ||
                  candidate_valid[index]);
        end
      end
      if (merge_end) begin
        assert ($countones(kept_q) == 32'(merged_count));  // merge_keeps_kept
        for (int index = 0; index < CANDIDATES; index++) begin
          assert (!kept_q[index] || in_merged(kept_position_q[index]));  // merge_keeps_kept
        end
      end
    end
  end

  // INDUCTION LEMMAS
  // Invariants that make the properties above inductive. They have no counterpart in the checker.
  always_comb begin
    // The first cycle after a reset holds the reset values, so induction cannot start there from a
    // state of its own choice.
    if (rst_n && !out_of_reset_q) begin
      assert (phase_q == PH_LOAD && !listed_q && !merged_q && !u_lists.merge_active_q &&
              new_count == '0 && wrapped_count == '0);
    end
    if (checking) begin
      assert ((phase_q == PH_MERGE) == u_lists.merge_active_q);
      assert (phase_q == PH_LOAD || 32'(count_q) <= SLOTS);
      assert (32'(new_count) <= SLOTS);
      if (phase_q != PH_LOAD) begin
        assert (listed_q);
        assert ((alive & ~below(count_q)) == '0);
      end
      if (phase_q == PH_MERGE) begin
        assert (32'(u_lists.old_left_q) <= SLOTS && 32'(u_lists.new_left_q) <= SLOTS);
      end
    end

    if (checking && GROUP == 1) begin
      if (listed_q) begin
        assert (32'(alive_count) == 32'(listed_count_q) - 32'(dead_q));
        assert (dead_q <= probes_q && probes_q <= listed_count_q);
        assert (32'(listed_count_q) <= SLOTS);
      end
      if (phase_q != PH_LOAD) begin
        assert (listed_count_q == count_q);
      end
      if (phase_q == PH_SCAN) begin
        assert ((probed_q & ~below(count_q)) == '0);
        assert ((below(count_q) & ~probed_q & ~alive) == '0);
      end
      if (phase_q == PH_MERGE) begin
        assert ((u_lists.old_keep_q & ~below(old_left)) == '0);
        assert ((u_lists.new_keep_q & ~below(new_left)) == '0);
        assert (32'(merged_count) + 32'(chain_count(
            u_lists.old_keep_q
        )) + 32'(chain_count(
            u_lists.new_keep_q
        )) <= SLOTS);
      end
      assert (!(u_lists.take_old || u_lists.take_new) || 32'(merged_count) < SLOTS);
    end

    if (checking && GROUP == 2) begin
      assert (probes_q <= count_q || phase_q == PH_LOAD);
      if (phase_q == PH_SCAN || phase_q == PH_HOLD) begin
        assert (probed_q == below(probes_q));
        for (int index = 0; index < SLOTS; index++) begin
          if (index < 32'(count_q)) begin
            assert (probed_q[index] || alive[index]);
            assert (!(probed_q[index] && u_lists.promoted_q[index]) || alive[index]);
          end
        end
      end
      if (phase_q == PH_HOLD) begin
        assert (probes_q == count_q);
      end
      if (phase_q == PH_MERGE) begin
        assert (32'(old_left) <= 32'(count_q) && 32'(new_left) <= 32'(new_count));
        assert ((u_lists.old_keep_q & ~below(old_left)) == '0);
        assert ((u_lists.new_keep_q & ~below(new_left)) == '0);
        assert ((kept_q[SLOTS-1:0] & ~below(count_q)) == '0);
        assert ((kept_q[CANDIDATES-1:SLOTS] & ~below(new_count)) == '0);
        assert (32'(merged_count) + $countones(
            u_lists.old_keep_q
        ) + $countones(
            u_lists.new_keep_q
        ) == $countones(
            kept_q
        ));
        for (int index = 0; index < SLOTS; index++) begin
          for (int done = 0; done <= SLOTS; done++) begin
            if (done == 32'(old_done) && index < 32'(old_left) && index + done < SLOTS) begin
              assert (old_slot[index] == kept_position_q[index+done]);
              assert (u_lists.old_keep_q[index] == kept_q[index+done]);
            end
            if (done == 32'(new_done) && index < 32'(new_left) && index + done < SLOTS) begin
              assert (new_slot[index] == kept_position_q[SLOTS+index+done]);
              assert (u_lists.new_keep_q[index] == kept_q[SLOTS+index+done]);
            end
          end
          if (index < 32'(old_done) && kept_q[index]) begin
            assert (in_merged(kept_position_q[index]));
          end
          if (index < 32'(new_done) && kept_q[SLOTS+index]) begin
            assert (in_merged(kept_position_q[SLOTS+index]));
          end
        end
      end
    end

    if (checking && GROUP == 0) begin
      assert (32'(wrapped_count) <= 32'(new_count));
      if (phase_q == PH_SCAN) begin
        assert (new_count == '0 || any_found_q);
      end

      // Order is stated for every pair, so that each pair's proof stays local.
      if (phase_q != PH_LOAD) begin
        for (int index = 0; index < SLOTS; index++) begin
          if (index < 32'(old_left)) begin
            assert (in_code(old_slot[index]));
            for (int other = index + 1; other < SLOTS; other++) begin
              if (other < 32'(old_left)) assert (old_slot[other] > old_slot[index]);
            end
          end
          if (index < 32'(new_left)) begin
            assert (in_code(new_slot[index]));
            for (int other = index + 1; other < SLOTS; other++) begin
              if (other < 32'(new_left)) assert (new_slot[other] > new_slot[index]);
            end
            for (int other = 0; other < SLOTS; other++) begin
              if (other < 32'(old_left)) assert (new_slot[index] != old_slot[other]);
            end
          end
        end
      end

      if (phase_q == PH_SCAN || phase_q == PH_HOLD) begin
        for (int index = 0; index < SLOTS; index++) begin
          if (index < 32'(new_count)) begin
            assert (new_wrapped[index] == (index < 32'(wrapped_count)));
            assert (new_wrapped[index] == wrapped_of(new_slot[index], column_q));
            if (phase_q == PH_SCAN) begin
              assert ({new_wrapped[index], new_slot[index]} <= last_rank_q);
            end
          end
        end
      end

      if (phase_q == PH_MERGE) begin
        assert (u_lists.old_lower_q == (old_slot[0] < new_slot[0]));
        if (merged_count != '0) begin
          assert (old_left == '0 ||
                  merged_slot[INDEX_W'(merged_count-1'b1)].position < old_slot[0]);
          assert (new_left == '0 ||
                  merged_slot[INDEX_W'(merged_count-1'b1)].position < new_slot[0]);
        end
      end
    end
  end

endmodule
