// Cover points of the stuck-cell learner: a full list of new positions and an overflowing entry.
module bs_stuck_learner_cover
  import bs_defect_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           merge,
    input logic           overflow,
    input logic           new_full,
    input logic           answer_valid,
    input entry_outcome_e answer_outcome,
    input logic           again,          // the answer is to the second fetch
    input logic           rebuild,
    input logic           empty           // no slot survives the merge
);

  // The scan halts on a full list, so evidence past 64 new positions is never offered.
  learn_new_list_full :
  cover property (@(posedge clk) disable iff (!rst_n) new_full);
  learn_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) merge && overflow);

  // SECOND FETCH AND REBUILD
  learn_second_fetch_passes :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer_valid && again && answer_outcome inside {ENTRY_PRESENT, ENTRY_ABSENT});
  learn_second_fetch_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer_valid && again && answer_outcome == ENTRY_BAD);
  learn_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer_valid && again && answer_outcome == ENTRY_CORRUPT);
  learn_rebuild_empty :
  cover property (@(posedge clk) disable iff (!rst_n) merge && rebuild && empty);

endmodule

bind bs_stuck_learner bs_stuck_learner_cover u_stuck_learner_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .merge         (state_q == ST_MERGE),
    .overflow      (32'(total) > ENTRY_SLOTS),
    .new_full      (u_lists.new_full),
    .answer_valid  (state_q == ST_ANSWER && entry.answer_valid),
    .answer_outcome(entry.answer_outcome),
    .again         (again_q),
    .rebuild       (rebuild_q),
    .empty         (total == '0)
);
