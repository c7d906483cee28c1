// Dispatch, hazard, FIFO, layer and termination rules of the decoder.
module bs_ldpc_decoder_checker
  import bs_pkg::*;
  import bs_dec_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    // DISPATCH
    input logic                    start_valid,
    input logic                    start_ready,
    input logic       [SLOT_W-1:0] start_slot,
    input read_mode_e              start_mode,
    input page_type_e              start_page_type,
    input logic                    start_use_mask,
    input logic       [ITER_W-1:0] start_iter_limit,
    input logic                    done_valid,
    input logic       [SLOT_W-1:0] done_slot,
    // ISSUE
    input logic                    context_active,
    input logic                    context_load,
    input logic       [ITER_W-1:0] context_iteration,
    input logic       [ITER_W-1:0] context_limit,
    input logic                    issue,
    input logic       [ COL_W-1:0] issue_column,
    input logic                    issue_last,
    input logic   [EDGE_POS_W-1:0] issue_position,
    input logic     [NUM_COLS-1:0] marks,
    input logic                    head_valid,
    input logic                    hazard,          // looked up a cycle ahead
    // SCOREBOARD AND APP PORTS
    input logic                    clear_valid,
    input logic       [ COL_W-1:0] clear_column,
    input logic                    app_ren,
    input logic       [ COL_W-1:0] app_raddr,
    input logic                    app_wen,
    input logic       [ COL_W-1:0] app_waddr,
    // Q FIFO AND RECORDS
    input logic                    q_push,
    input logic                    q_pop,
    input logic    [Q_LEVEL_W-1:0] q_level,
    input logic                    pop_start,
    input logic                    pop_busy,
    input logic                    active_loaded,
    input logic                    record_writing,
    // WRITE-BACK AND TERMINATION
    input logic                    b2_valid,
    input logic                    b2_last,
    input logic                    b2_pass_first,
    input logic       [     Z-1:0] b2_app_hd,
    input logic       [     Z-1:0] b2_read_hd,
    input logic                    x_write,
    input logic       [SLOT_W-1:0] x_slot,
    input logic                    finish,
    input logic                    success,
    input logic       [SLOT_W-1:0] finish_slot,
    input logic                    limit_pass_end,  // last write-back of a limit pass, frame not ended
    // MATRIX PORT
    input logic                    matrix_en
);

  localparam int unsigned WINDOW = NUM_LAYERS;
  localparam int unsigned COUNT_W = 16;

  // Rules that span cycles take the sampled rst_n in their antecedent, so that the last edge of a
  // reset starts no attempt. Disable iff sees the current rst_n, which a release in the same time
  // step has already raised.

  // DISPATCH
  start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && start_valid && !start_ready |=> start_valid && $stable(
      {start_slot, start_mode, start_page_type, start_use_mask, start_iter_limit}
  ))
  else $error("decoder dispatch dropped or changed while held off");

  start_limit_set :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> start_iter_limit != '0)
  else $error("decoder dispatch with an iteration limit of zero");

  done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && done_valid |=> !done_valid)
  else $error("decoder done held for more than one cycle");

  // SCOREBOARD
  logic [COUNT_W-1:0] in_flight_q;  // edges issued and not yet written back

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + COUNT_W'(issue) - COUNT_W'(app_wen);
    end
  end

  hazard_lookahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> hazard == (32'(issue_column) < NUM_COLS && marks[issue_column]))
  else $error("hazard flag %0b differs from the mark of column %0d", hazard, issue_column);

  issue_column_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !marks[issue_column])
  else $error("edge of column %0d issued while the column is marked", issue_column);

  read_under_mark :
  assert property (@(posedge clk) disable iff (!rst_n) app_ren |-> marks[app_raddr])
  else $error("APP read of column %0d without its mark", app_raddr);

  clear_of_mark :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> marks[clear_column])
  else $error("mark of column %0d cleared but not set", clear_column);

  clear_apart_from_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && clear_valid |-> issue_column != clear_column)
  else $error("column %0d marked and cleared in one cycle", clear_column);

  write_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) app_wen |-> !marks[app_waddr])
  else $error("APP write of column %0d before its mark was cleared", app_waddr);

  marks_clear_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q == '0 |-> marks == '0)
  else $error("scoreboard holds marks with no edge in flight");

  writes_follow_issues :
  assert property (@(posedge clk) disable iff (!rst_n) app_wen |-> in_flight_q != '0)
  else $error("APP write without an issued edge");

  // LAYER ATOMICITY
  logic                  in_pass_q;
  logic [EDGE_POS_W-1:0] next_position_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pass_q       <= 1'b0;
      next_position_q <= '0;
    end else if (issue) begin
      in_pass_q       <= !issue_last;
      next_position_q <= issue_last ? '0 : issue_position + 1'b1;
    end
  end

  pass_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_position == next_position_q)
  else $error("edge at position %0d issued, %0d expected", issue_position, next_position_q);

  no_switch_inside_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      context_load && in_pass_q |-> issue && issue_last)
  else $error("frame switch inside a layer pass");

  pass_not_abandoned :
  assert property (@(posedge clk) disable iff (!rst_n) in_pass_q |-> context_active)
  else $error("issue context dropped inside a layer pass");

  // Q FIFO AND BACK-END SCHEDULE
  q_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_push && !q_pop |-> 32'(q_level) < Q_FIFO_DEPTH)
  else $error("Q FIFO overflow");

  q_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) q_pop |-> q_level != '0)
  else $error("Q FIFO underflow");

  passes_do_not_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) pop_start |-> !pop_busy)
  else $error("pops of a pass started before the previous pass was popped");

  record_stored_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) active_loaded |-> !record_writing)
  else $error("check-node record replaced before it was written");

  // TERMINATION WINDOW
  // The pass results are formed again here from the lane vectors, apart from the reduction trees.
  logic              flip_acc_q;
  logic [     Z-1:0] parity_acc_q;
  logic              flip_now;
  logic [     Z-1:0] parity_now;
  logic              pass_ok;
  logic [WINDOW-1:0] history_q;
  logic [       4:0] passes_q;

  assign flip_now   = flip_acc_q || |(b2_app_hd ^ b2_read_hd);
  assign parity_now = parity_acc_q ^ b2_read_hd;
  assign pass_ok    = !flip_now && parity_now == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_acc_q   <= 1'b0;
      parity_acc_q <= '0;
      history_q    <= '0;
      passes_q     <= '0;
    end else if (b2_valid) begin
      flip_acc_q   <= !b2_last && flip_now;
      parity_acc_q <= b2_last ? '0 : parity_now;
      if (b2_last) begin
        history_q <= b2_pass_first ? WINDOW'(pass_ok) : {history_q[WINDOW-2:0], pass_ok};
        passes_q  <= b2_pass_first ? 5'd1 : ((32'(passes_q) < WINDOW) ? passes_q + 1'b1 : passes_q);
      end
    end
  end

  success_after_clean_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish && success |-> history_q == '1 && 32'(passes_q) == WINDOW)
  else $error("success declared without 16 clean layer passes (history %b)", history_q);

  // X WRITES AND RESULT
  logic [(1<<SLOT_W)-1:0] finished_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_q <= '0;
    end else begin
      if (finish) begin
        finished_q[finish_slot] <= 1'b1;
      end
      if (start_valid && start_ready) begin
        finished_q[start_slot] <= 1'b0;
      end
    end
  end

  x_only_before_end :
  assert property (@(posedge clk) disable iff (!rst_n) x_write |-> !finished_q[x_slot])
  else $error("X write to slot %0d after its frame ended", x_slot);

  done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> finished_q[done_slot])
  else $error("decoder done for slot %0d before its frame ended", done_slot);

  // ITERATION LIMIT
  // A frame issues at most limit iterations, the last edge of pass 16 limit - 1 carries the limit
  // flag, and the write-back of that edge ends the frame with its done two cycles later.
  iteration_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      context_active |-> context_iteration < context_limit)
  else $error("iteration %0d issued at a limit of %0d", context_iteration, context_limit);

  limit_pass_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && limit_pass_end |-> ##2 done_valid && done_slot == $past(
      finish_slot, 2
  ))
  else $error("no done two cycles after the limit pass of slot %0d", $past(finish_slot, 2));

  // MATRIX PORT
  matrix_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) matrix_en |-> !context_active)
  else $error("matrix port used while the decoder issues a frame");

endmodule
