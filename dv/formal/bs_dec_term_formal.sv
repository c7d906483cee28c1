// Formal harness of the decoder's iteration count and frame end, with the pipeline between them modelled.
module bs_dec_term_formal
  import bs_pkg::*;
  import bs_dec_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      early_term,
    input logic                      start_valid,
    input logic         [SLOT_W-1:0] start_slot,
    input read_mode_e                start_mode,
    input page_type_e                start_page_type,
    input logic                      start_use_mask,
    input logic         [ITER_W-1:0] start_iter_limit,
    input logic                      head_valid,
    input matrix_entry_t             head,
    input logic         [EDGE_W-1:0] head_number,
    input logic          [COL_W-1:0] pop_column,
    input logic          [COL_W-1:0] hold_column,
    input logic                      record_full,
    input logic        [LAYER_W-1:0] record_layer,
    input logic                      clear_valid,
    input logic          [COL_W-1:0] clear_column,
    input logic                      write_back,
    input logic                      flip_edge,
    input logic                      parity_nonzero
);

  localparam int unsigned DEPTH = 4;  // edges between issue and write-back

  // DESIGN
  logic                     start_ready;
  logic                     head_pop;
  logic                     fetch_enable;
  logic                     fetch_restart;
  logic                     s1_valid;
  edge_front_t              s1;
  logic         [COL_W-1:0] s1_app_column;
  logic         [COL_W-1:0] s1_plane_column;
  logic                     stall;
  logic                     end_valid;
  logic                     end_tag;
  logic                     x_allowed;
  logic                     b4_valid;
  logic                     b4_last;
  pass_info_t               b4_pass;
  logic                     done_valid;
  logic        [SLOT_W-1:0] done_slot;
  logic                     done_success;
  logic        [ITER_W-1:0] done_iterations;
  logic     [NUM_STATS-1:0] stat_event;

  bs_dec_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (start_valid),
      .start_ready     (start_ready),
      .start_slot      (start_slot),
      .start_mode      (start_mode),
      .start_page_type (start_page_type),
      .start_use_mask  (start_use_mask),
      .start_iter_limit(start_iter_limit),
      .head_valid      (head_valid),
      .head            (head),
      .head_number     (head_number),
      .head_pop        (head_pop),
      .fetch_enable    (fetch_enable),
      .fetch_restart   (fetch_restart),
      .pop_column      (pop_column),
      .hold_column     (hold_column),
      .record_full     (record_full),
      .record_layer    (record_layer),
      .clear_valid     (clear_valid),
      .clear_column    (clear_column),
      .end_valid       (end_valid),
      .end_tag         (end_tag),
      .s1_valid        (s1_valid),
      .s1              (s1),
      .s1_app_column   (s1_app_column),
      .s1_plane_column (s1_plane_column),
      .stall           (stall)
  );

  bs_dec_term u_term (
      .clk            (clk),
      .rst_n          (rst_n),
      .early_term     (early_term),
      .b4_valid       (b4_valid),
      .b4_last        (b4_last),
      .b4_pass        (b4_pass),
      .flip_edge      (flip_edge),
      .parity_nonzero (parity_nonzero),
      .x_allowed      (x_allowed),
      .end_valid      (end_valid),
      .end_tag        (end_tag),
      .done_valid     (done_valid),
      .done_slot      (done_slot),
      .done_success   (done_success),
      .done_iterations(done_iterations),
      .stat_event     (stat_event)
  );

  // PIPELINE
  // Issued edges reach the write-back in issue order after a free delay, at most DEPTH at a time.
  // Hazards, records and the matrix stream are free inputs.
  logic       [$clog2(DEPTH+1)-1:0] level_q;
  logic       [        DEPTH-1:0]   edge_last_q;
  pass_info_t [        DEPTH-1:0]   edge_pass_q;
  logic                             push;
  logic                             pop;

  assign push = s1_valid;
  assign pop = write_back && level_q != '0;
  assign b4_valid = pop;
  assign b4_last = edge_last_q[0];
  assign b4_pass = edge_pass_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + push - pop;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < DEPTH; index++) begin
      if (pop) begin
        edge_last_q[index] <= index + 1 < DEPTH ? edge_last_q[index+1] : 1'b0;
        edge_pass_q[index] <= index + 1 < DEPTH ? edge_pass_q[index+1] : '0;
      end
      if (push && index == 32'(level_q) - 32'(pop)) begin
        edge_last_q[index] <= s1.meta.last;
        edge_pass_q[index] <= s1.meta.pass;
      end
    end
  end

  // RESET
  logic started_q = 1'b0;
  logic checking_q;

  always_ff @(posedge clk) begin
    started_q  <= 1'b1;
    checking_q <= rst_n;
  end

  // ENVIRONMENT
  // The scheduler dispatches with a limit of at least one (start_limit_set) and holds a dispatch
  // (start_held). Early termination is a locked setting.
  logic                 start_wait_q;
  logic [SLOT_W+ITER_W+4:0] start_q;
  logic                 early_term_q;

  always_ff @(posedge clk) begin
    start_wait_q <= rst_n && start_valid && !start_ready;
    start_q <= {start_slot, start_mode, start_page_type, start_use_mask, start_iter_limit};
    early_term_q <= early_term;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (early_term == early_term_q);
    end
    if (rst_n) begin
      assume (!start_valid || start_iter_limit != '0);
      assume (!start_wait_q || (start_valid &&
              {start_slot, start_mode, start_page_type, start_use_mask, start_iter_limit} == start_q));
      assume (!(push && !pop && 32'(level_q) == DEPTH));
    end
  end

  // PROPERTIES
  // Mirrors iteration_in_limit and limit_pass_done of bs_ldpc_decoder_checker. A limit pass whose
  // frame has not ended is followed two cycles later by the frame's done.
  logic              limit_end_q;
  logic              limit_end_2q;
  logic [SLOT_W-1:0] limit_slot_q;
  logic [SLOT_W-1:0] limit_slot_2q;
  logic              limit_end;

  assign limit_end = b4_valid && b4_last && b4_pass.limit && (b4_pass.first || !u_term.ended_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_end_q  <= 1'b0;
      limit_end_2q <= 1'b0;
    end else begin
      limit_end_q  <= limit_end;
      limit_end_2q <= limit_end_q;
    end
    limit_slot_q  <= b4_pass.slot;
    limit_slot_2q <= limit_slot_q;
  end

  always_comb begin
    if (rst_n && checking_q) begin
      // iteration_in_limit
      assert (!u_issue.active_q || u_issue.iteration < u_issue.limit_q);
      // limit_pass_done
      assert (!limit_end_2q || (done_valid && done_slot == limit_slot_2q));
    end
  end

endmodule
