// Cover points of the stuck-cell learner: a full list of new positions and an overflowing entry.
module bs_stuck_learner_cover (
    input logic clk,
    input logic rst_n,
    input logic merge,
    input logic overflow,
    input logic new_full
);

  // The scan halts on a full list, so evidence past 64 new positions is never offered.
  learn_new_list_full :
  cover property (@(posedge clk) disable iff (!rst_n) new_full);
  learn_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) merge && overflow);

endmodule

bind bs_stuck_learner bs_stuck_learner_cover u_stuck_learner_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .merge   (state_q == ST_MERGE),
    .overflow(32'(total) > ENTRY_SLOTS),
    .new_full(u_lists.new_full)
);
