// Frame contexts, hazard scoreboard and issue of one edge a cycle.
module bs_dec_issue
  import bs_pkg::*;
  import bs_dec_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // DISPATCH
    input  logic                      start_valid,
    output logic                      start_ready,
    input  logic        [ SLOT_W-1:0] start_slot,
    input  read_mode_e                start_mode,
    input  page_type_e                start_page_type,
    input  logic                      start_use_mask,
    input  logic        [ ITER_W-1:0] start_iter_limit,
    // EDGE STREAM
    input  logic                      head_valid,
    input  matrix_entry_t             head,
    input  logic        [ EDGE_W-1:0] head_number,
    output logic                      head_pop,
    output logic                      fetch_enable,
    output logic                      fetch_restart,
    input  logic        [  COL_W-1:0] pop_column,
    input  logic        [  COL_W-1:0] hold_column,
    // HAZARD SOURCES
    input  logic                      record_full,
    input  logic        [LAYER_W-1:0] record_layer,
    input  logic                      clear_valid,
    input  logic        [  COL_W-1:0] clear_column,
    input  logic                      end_valid,
    input  logic                      end_tag,
    // ISSUED EDGE
    output logic                      s1_valid,
    output edge_front_t               s1,
    output logic        [  COL_W-1:0] s1_app_column,    // copies of s1.meta.column
    output logic        [  COL_W-1:0] s1_plane_column,
    output logic                      stall             // one pulse a cycle held for a hazard
);

  // FRAME CONTEXT
  logic                     active_q;
  logic                     tag_q;
  logic                     stop_q;
  logic    [    SLOT_W-1:0] slot_q;
  read_mode_e               mode_q;
  page_type_e               page_type_q;
  logic                     use_mask_q;
  logic    [    ITER_W-1:0] limit_q;
  logic    [    PASS_W-1:0] pass_q;
  logic    [EDGE_POS_W-1:0] position_q;
  logic    [  NUM_COLS-1:0] touched_q;
  logic    [  NUM_COLS-1:0] marks_q;
  logic    [EDGE_POS_W-1:0] record_hold_q;

  // NEXT FRAME
  logic                     next_valid_q;
  logic    [    SLOT_W-1:0] next_slot_q;
  read_mode_e               next_mode_q;
  page_type_e               next_page_type_q;
  logic                     next_use_mask_q;
  logic    [    ITER_W-1:0] next_limit_q;

  logic    [    ITER_W-1:0] iteration;
  logic    [   LAYER_W-1:0] layer;
  logic [(1<<COL_W)-1:0]    marks_padded;
  logic [(1<<COL_W)-1:0]    touched_padded;
  logic                     pass_start;
  logic                     end_hit;
  logic                     stopping;
  logic                     limit_pass;
  logic                     hazard;
  logic                     hazard_q;
  logic                     pop_marked;
  logic                     hold_marked;
  logic                     record_wait;
  logic                     candidate;
  logic                     issue;
  logic                     frame_done;
  logic                     load;
  edge_front_t              issued;

  assign iteration = pass_q[PASS_W-1:LAYER_W];
  assign layer = pass_q[LAYER_W-1:0];
  assign pass_start = position_q == '0;
  assign limit_pass = iteration == limit_q - 1'b1 && layer == '1;
  assign end_hit = end_valid && end_tag == tag_q;

  // ISSUE DECISION
  // An early end stops the frame only at a pass boundary, so every issued pass drains whole.
  assign stopping = active_q && pass_start && (stop_q || end_hit);

  // A column past the last one cannot pass the matrix check. It reads as unmarked and untouched
  // so that the flags stay defined.
  assign marks_padded = (1 << COL_W)'(marks_q);
  assign touched_padded = (1 << COL_W)'(touched_q);
  assign hazard = hazard_q;

  // HAZARD LOOKAHEAD
  // The mark of the next head is looked up from the marks as they will be after this cycle's
  // clear and issue, for both outcomes of the issue decision, which then only picks one.
  assign pop_marked = (marks_padded[pop_column] && !(clear_valid && clear_column == pop_column)) ||
      pop_column == head.column;
  assign hold_marked = marks_padded[hold_column] && !(clear_valid && clear_column == hold_column);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hazard_q <= 1'b0;
    end else begin
      hazard_q <= issue ? pop_marked : hold_marked;
    end
  end

  // The back end holds one pass record at a time, so the last edge of a pass waits until the
  // previous pass has had one cycle per edge in the back end. A pass of iteration 1 or later
  // also waits for its record to be loaded.
  assign record_wait = (pass_start && iteration != '0 && !(record_full && record_layer == layer)) ||
      (head.last && record_hold_q != '0);

  assign candidate = active_q && head_valid && !stopping;
  assign issue = candidate && !hazard && !record_wait;
  assign frame_done = (issue && head.last && limit_pass) || stopping;
  assign load = next_valid_q && (!active_q || frame_done);

  assign head_pop = issue;
  assign fetch_enable = active_q;

  // The stream runs on into the next pass, so a frame that stops early needs edge 0 refetched.
  assign fetch_restart = stopping && next_valid_q && layer != '0;
  assign start_ready = !next_valid_q;

  // CONTEXT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      tag_q         <= 1'b0;
      stop_q        <= 1'b0;
      slot_q        <= '0;
      mode_q        <= READ_HARD;
      page_type_q   <= PAGE_LOWER;
      use_mask_q    <= 1'b0;
      limit_q       <= '0;
      pass_q        <= '0;
      position_q    <= '0;
      touched_q     <= '0;
      record_hold_q <= '0;
    end else begin
      if (issue) begin
        position_q <= head.last ? '0 : position_q + 1'b1;
        if (head.last) begin
          pass_q <= pass_q + 1'b1;
        end
        if (iteration == '0) begin
          touched_q[head.column] <= 1'b1;
        end
      end

      if (issue && head.last) begin
        record_hold_q <= position_q;
      end else if (record_hold_q != '0) begin
        record_hold_q <= record_hold_q - 1'b1;
      end

      if (active_q && end_hit) begin
        stop_q <= 1'b1;
      end
      if (frame_done) begin
        active_q <= 1'b0;
      end

      if (load) begin
        active_q    <= 1'b1;
        tag_q       <= !tag_q;
        stop_q      <= 1'b0;
        slot_q      <= next_slot_q;
        mode_q      <= next_mode_q;
        page_type_q <= next_page_type_q;
        use_mask_q  <= next_use_mask_q;
        limit_q     <= next_limit_q;
        pass_q      <= '0;
        position_q  <= '0;
        touched_q   <= '0;
      end
    end
  end

  // NEXT FRAME REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid_q     <= 1'b0;
      next_slot_q      <= '0;
      next_mode_q      <= READ_HARD;
      next_page_type_q <= PAGE_LOWER;
      next_use_mask_q  <= 1'b0;
      next_limit_q     <= '0;
    end else if (start_valid && start_ready) begin
      next_valid_q     <= 1'b1;
      next_slot_q      <= start_slot;
      next_mode_q      <= start_mode;
      next_page_type_q <= start_page_type;
      next_use_mask_q  <= start_use_mask;
      next_limit_q     <= start_iter_limit;
    end else if (load) begin
      next_valid_q <= 1'b0;
    end
  end

  // SCOREBOARD
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marks_q <= '0;
    end else begin
      if (clear_valid) begin
        marks_q[clear_column] <= 1'b0;
      end
      if (issue) begin
        marks_q[head.column] <= 1'b1;
      end
    end
  end

  // ISSUED EDGE
  always_comb begin
    issued.meta.column          = head.column;
    issued.meta.shift           = head.shift;
    issued.meta.number          = head_number;
    issued.meta.position        = position_q;
    issued.meta.last            = head.last;
    issued.meta.pass.slot            = slot_q;
    issued.meta.pass.tag             = tag_q;
    issued.meta.pass.first           = pass_q == '0;
    issued.meta.pass.iteration_start = layer == '0;
    issued.meta.pass.limit           = limit_pass;
    issued.meta.pass.iterations      = iteration + 1'b1;
    issued.layer                = layer;
    issued.first_touch          = iteration == '0 && !touched_padded[head.column];
    issued.old_iteration        = iteration != '0;
    issued.record_ahead         = pass_q >= PASS_W'(NUM_LAYERS - 1);
    issued.mode                 = mode_q;
    issued.page_type            = page_type_q;
    issued.use_mask             = use_mask_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      stall    <= 1'b0;
    end else begin
      s1_valid <= issue;
      stall    <= candidate && (hazard || record_wait);
    end
  end

  // The column is registered three times, for the pipeline, the APP RAM and the slot buffer, to
  // split its fan-out. The copies are kept so that synthesis does not merge them again.
  (* keep *) logic [COL_W-1:0] app_column_q;
  (* keep *) logic [COL_W-1:0] plane_column_q;

  always_ff @(posedge clk) begin
    s1             <= issued;
    app_column_q   <= head.column;
    plane_column_q <= head.column;
  end

  assign s1_app_column   = app_column_q;
  assign s1_plane_column = plane_column_q;

endmodule
