// Formal harness of the learner's scan: probe order and the order of the positions it finds.
module bs_learn_scan_formal
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned SLOTS   = 4,
    parameter int unsigned COUNT_W = $clog2(SLOTS + 1),
    parameter int unsigned INDEX_W = $clog2(SLOTS)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                start,
    input logic [SLOT_W-1:0]                   slot_id,
    input logic [COL_W-1:0]                    first_column,
    input logic [COUNT_W-1:0]                  old_count,
    input logic [SLOTS-1:0][POSITION_W-1:0]    old_position,
    input logic [7:0]                          reliable_index,
    input read_mode_e                          read_mode,
    input logic                                halt,
    input logic [NUM_PLANES-1:0][Z-1:0]        slot_rdata
);

  localparam int unsigned LANE_W = $clog2(Z);
  localparam int unsigned RANK_W = COL_W + LANE_W;
  localparam int unsigned FIFO_DEPTH = 4;

  // DESIGN
  bs_slot_if slot ();

  logic                   busy;
  logic                   probe_valid;
  logic [INDEX_W-1:0]     probe_index;
  logic                   probe_h;
  logic                   probe_evidence;
  logic                   found_valid;
  logic [POSITION_W-1:0]  found_position;
  logic                   found_h;
  logic                   found_wrapped;

  assign slot.rdata = slot_rdata;

  bs_learn_scan #(
      .SLOTS(SLOTS)
  ) u_scan (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .slot_id       (slot_id),
      .first_column  (first_column),
      .old_count     (old_count),
      .old_position  (old_position),
      .reliable_index(reliable_index),
      .read_mode     (read_mode),
      .halt          (halt),
      .busy          (busy),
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

  // RESET
  logic started_q = 1'b0;
  logic out_of_reset_q;
  logic checking;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    out_of_reset_q <= rst_n;
  end

  assign checking = rst_n && out_of_reset_q;

  // ENVIRONMENT
  // The learner starts the scan only when it is idle and holds c0, the old count and the old
  // positions until it ends. The entry passed its checks, so c0 is a column and the count fits.
  logic                                held_q;
  logic [COL_W-1:0]                    column_q;
  logic [COUNT_W-1:0]                  count_q;
  logic [SLOTS-1:0][POSITION_W-1:0]    position_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= start || busy;
    end
  end

  always_ff @(posedge clk) begin
    column_q   <= first_column;
    count_q    <= old_count;
    position_q <= old_position;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!start || !busy);
      assume (32'(first_column) < NUM_COLS && 32'(old_count) <= SLOTS);
      if (held_q) begin
        assume (first_column == column_q && old_count == count_q && old_position == position_q);
      end
    end
  end

  // SCAN ORDER
  // A column's rank is its distance from c0 in scan order, and a position's rank puts its lane
  // below that.
  function automatic logic [COL_W-1:0] column_rank(logic [COL_W-1:0] column);
    return (column >= first_column) ? column - first_column :
        COL_W'(column + COL_W'(NUM_COLS) - first_column);
  endfunction

  function automatic logic [RANK_W-1:0] position_rank(logic [POSITION_W-1:0] position);
    return {column_rank(position[LANE_W+:COL_W]), position[LANE_W-1:0]};
  endfunction

  function automatic logic in_code(logic [POSITION_W-1:0] position);
    return 32'(position) < CODE_BITS;
  endfunction

  function automatic logic in_old(logic [POSITION_W-1:0] position);
    for (int index = 0; index < SLOTS; index++) begin
      if (index < 32'(old_count) && old_position[index] == position) return 1'b1;
    end
    return 1'b0;
  endfunction

  // TRACKING
  logic [COUNT_W-1:0]    probes_q;  // probe results since the start
  logic                  any_found_q;
  logic [POSITION_W:0]   last_found_q;  // {wrapped, position}
  logic [POSITION_W-1:0] last_position_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      probes_q    <= '0;
      any_found_q <= 1'b0;
    end else begin
      if (probe_valid) probes_q <= probes_q + 1'b1;
      if (found_valid) any_found_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (found_valid) begin
      last_found_q    <= {found_wrapped, found_position};
      last_position_q <= found_position;
    end
  end

  // PROPERTIES
  // The lists harness assumes each of them. The checker has no counterpart of the probe count at
  // the end, the wrapped flag or the code range.
  logic busy_q;

  always_ff @(posedge clk) begin
    busy_q <= rst_n && busy;
  end

  always_comb begin
    if (checking) begin
      // probe_in_order
      assert (!probe_valid || (busy && 32'(probe_index) == 32'(probes_q) && probes_q < old_count));
      assert (!(busy_q && !busy) || probes_q == old_count);
      if (found_valid) begin
        assert (busy && in_code(found_position) && !in_old(found_position));  // insert_unstored
        assert (found_wrapped == (found_position[LANE_W+:COL_W] < first_column));
        assert (!any_found_q || {found_wrapped, found_position} > last_found_q);  // found_in_order
      end
    end
  end

  // INDUCTION LEMMAS
  // Every item in the pipeline is ahead of the last position found and behind the next column to
  // be read, and the items are in scan order among themselves.
  logic                          read1_scan;
  logic                          read2_scan;
  logic [COUNT_W-1:0]            probes_in_flight;
  logic [FIFO_DEPTH-1:0]         fifo_held;
  logic [FIFO_DEPTH-1:0][COL_W-1:0] fifo_column;
  logic [COL_W:0]                issue_rank;
  logic [Z-1:0]                  extract_lanes;

  assign read1_scan = u_scan.read1_valid_q && !u_scan.read1_probe_q;
  assign read2_scan = u_scan.read2_valid_q && !u_scan.read2_probe_q;
  assign probes_in_flight = COUNT_W'(u_scan.read1_valid_q && u_scan.read1_probe_q) +
      COUNT_W'(u_scan.read2_valid_q && u_scan.read2_probe_q) + COUNT_W'(u_scan.probe3_valid_q);
  assign issue_rank = (COL_W + 1)'(u_scan.scan_issued_q);
  assign extract_lanes = u_scan.extract_evidence_q;

  always_comb begin
    for (int slot_index = 0; slot_index < FIFO_DEPTH; slot_index++) begin
      fifo_held[slot_index] = slot_index < 32'(u_scan.fifo_count_q);
      fifo_column[slot_index] = u_scan.fifo_q[2'(u_scan.fifo_read_q+slot_index)].column;
    end
  end

  always_comb begin
    // The first cycle after a reset holds the reset values.
    if (rst_n && !out_of_reset_q) begin
      assert (!u_scan.active_q && !u_scan.read1_valid_q && !u_scan.read2_valid_q &&
              !u_scan.probe3_valid_q && u_scan.fifo_count_q == '0 && !u_scan.extract_valid_q &&
              !u_scan.taken_valid_q && !u_scan.filter_valid_q && !busy_q);
    end
    if (checking) begin
      if (!u_scan.active_q) begin
        assert (!u_scan.pipe_busy);
      end else begin
        // Probes
        assert (u_scan.probe_next_q <= old_count);
        assert (32'(u_scan.probe_next_q) == 32'(probes_q) + 32'(probes_in_flight));
        assert (!u_scan.probe3_valid_q || 32'(u_scan.probe3_index_q) == 32'(probes_q));
        if (u_scan.read2_valid_q && u_scan.read2_probe_q) begin
          assert (32'(u_scan.read2_index_q) == 32'(probes_q) + 32'(u_scan.probe3_valid_q));
        end
        if (u_scan.read1_valid_q && u_scan.read1_probe_q) begin
          assert (32'(u_scan.read1_index_q) == 32'(probes_q) + 32'(u_scan.probe3_valid_q) +
                  32'(u_scan.read2_valid_q && u_scan.read2_probe_q));
        end

        // Columns
        assert (32'(u_scan.scan_issued_q) <= NUM_COLS);
        assert (32'(u_scan.scan_column_q) < NUM_COLS);
        assert (32'(column_rank(
            u_scan.scan_column_q
        )) == ((32'(u_scan.scan_issued_q) == NUM_COLS) ? 0 : 32'(u_scan.scan_issued_q)));
        assert (32'(u_scan.fifo_count_q) + 32'(u_scan.scan_in_flight) <= FIFO_DEPTH);
        assert (u_scan.fifo_write_q == 2'(u_scan.fifo_read_q + u_scan.fifo_count_q));
        if (u_scan.probe_next_q < old_count) begin
          assert (u_scan.scan_issued_q == '0 && !read1_scan && !read2_scan);
          assert (u_scan.fifo_count_q == '0 && !u_scan.extract_valid_q);
          assert (!u_scan.taken_valid_q && !u_scan.filter_valid_q);
        end
        if (read1_scan) begin
          assert (32'(u_scan.read1_column_q) < NUM_COLS);
          assert ({1'b0, column_rank(u_scan.read1_column_q)} < issue_rank);
          assert ({1'b0, column_rank(u_scan.read1_column_q)} + 1'b1 == issue_rank);
        end
        if (read2_scan) begin
          assert (32'(u_scan.read2_column_q) < NUM_COLS);
          assert ({1'b0, column_rank(u_scan.read2_column_q)} < issue_rank);
          if (read1_scan) begin
            assert (column_rank(u_scan.read2_column_q) < column_rank(u_scan.read1_column_q));
          end
        end
        for (int first = 0; first < FIFO_DEPTH; first++) begin
          if (fifo_held[first]) begin
            assert (32'(fifo_column[first]) < NUM_COLS);
            assert ({1'b0, column_rank(fifo_column[first])} < issue_rank);
            if (read1_scan) begin
              assert (column_rank(fifo_column[first]) < column_rank(u_scan.read1_column_q));
            end
            if (read2_scan) begin
              assert (column_rank(fifo_column[first]) < column_rank(u_scan.read2_column_q));
            end
            for (int second = first + 1; second < FIFO_DEPTH; second++) begin
              if (fifo_held[second]) begin
                assert (column_rank(fifo_column[first]) < column_rank(fifo_column[second]));
              end
            end
          end
        end

        // Extractor
        if (u_scan.extract_valid_q) begin
          assert (32'(u_scan.extract_column_q) < NUM_COLS);
          assert ({1'b0, column_rank(u_scan.extract_column_q)} < issue_rank);
          if (read1_scan) begin
            assert (column_rank(u_scan.extract_column_q) < column_rank(u_scan.read1_column_q));
          end
          if (read2_scan) begin
            assert (column_rank(u_scan.extract_column_q) < column_rank(u_scan.read2_column_q));
          end
          for (int first = 0; first < FIFO_DEPTH; first++) begin
            if (fifo_held[first]) begin
              assert (column_rank(u_scan.extract_column_q) < column_rank(fifo_column[first]));
            end
          end
        end

        // Taken and filtered positions
        if (u_scan.taken_valid_q) begin
          assert (in_code(u_scan.taken_position_q));
          assert (u_scan.taken_wrapped_q ==
                  (u_scan.taken_position_q[LANE_W+:COL_W] < first_column));
          assert ({1'b0, column_rank(u_scan.taken_position_q[LANE_W+:COL_W])} < issue_rank);
          if (u_scan.extract_valid_q) begin
            assert (column_rank(
                u_scan.taken_position_q[LANE_W+:COL_W]
            ) <= column_rank(
                u_scan.extract_column_q
            ));
            for (int lane = 0; lane < Z; lane++) begin
              if (extract_lanes[lane]) begin
                assert (position_rank(u_scan.taken_position_q) <
                        {column_rank(u_scan.extract_column_q), LANE_W'(lane)});
              end
            end
          end
          if (read1_scan) begin
            assert (column_rank(u_scan.taken_position_q[LANE_W+:COL_W]) <
                    column_rank(u_scan.read1_column_q));
          end
          if (read2_scan) begin
            assert (column_rank(u_scan.taken_position_q[LANE_W+:COL_W]) <
                    column_rank(u_scan.read2_column_q));
          end
          for (int first = 0; first < FIFO_DEPTH; first++) begin
            if (fifo_held[first]) begin
              assert (column_rank(u_scan.taken_position_q[LANE_W+:COL_W]) <
                      column_rank(fifo_column[first]));
            end
          end
        end
        if (u_scan.filter_valid_q) begin
          assert (in_code(u_scan.filter_position_q));
          assert (u_scan.filter_new_q == !in_old(u_scan.filter_position_q));
          assert (u_scan.filter_wrapped_q ==
                  (u_scan.filter_position_q[LANE_W+:COL_W] < first_column));
          assert ({1'b0, column_rank(u_scan.filter_position_q[LANE_W+:COL_W])} < issue_rank);
          if (u_scan.taken_valid_q) begin
            assert (position_rank(u_scan.filter_position_q) <
                    position_rank(u_scan.taken_position_q));
          end
          if (u_scan.extract_valid_q) begin
            assert (column_rank(
                u_scan.filter_position_q[LANE_W+:COL_W]
            ) <= column_rank(
                u_scan.extract_column_q
            ));
            for (int lane = 0; lane < Z; lane++) begin
              if (extract_lanes[lane]) begin
                assert (position_rank(u_scan.filter_position_q) <
                        {column_rank(u_scan.extract_column_q), LANE_W'(lane)});
              end
            end
          end
          if (read1_scan) begin
            assert (column_rank(u_scan.filter_position_q[LANE_W+:COL_W]) <
                    column_rank(u_scan.read1_column_q));
          end
          if (read2_scan) begin
            assert (column_rank(u_scan.filter_position_q[LANE_W+:COL_W]) <
                    column_rank(u_scan.read2_column_q));
          end
          for (int first = 0; first < FIFO_DEPTH; first++) begin
            if (fifo_held[first]) begin
              assert (column_rank(u_scan.filter_position_q[LANE_W+:COL_W]) <
                      column_rank(fifo_column[first]));
            end
          end
        end

        // Last position found
        if (any_found_q) begin
          assert (in_code(last_position_q));
          assert (last_found_q == {last_position_q[LANE_W+:COL_W] < first_column, last_position_q});
          assert ({1'b0, column_rank(last_position_q[LANE_W+:COL_W])} < issue_rank);
          if (u_scan.filter_valid_q) begin
            assert (position_rank(last_position_q) < position_rank(u_scan.filter_position_q));
          end
          if (u_scan.taken_valid_q) begin
            assert (position_rank(last_position_q) < position_rank(u_scan.taken_position_q));
          end
          if (u_scan.extract_valid_q) begin
            for (int lane = 0; lane < Z; lane++) begin
              if (extract_lanes[lane]) begin
                assert (position_rank(last_position_q) <
                        {column_rank(u_scan.extract_column_q), LANE_W'(lane)});
              end
            end
          end
          if (read1_scan) begin
            assert (column_rank(last_position_q[LANE_W+:COL_W]) <
                    column_rank(u_scan.read1_column_q));
          end
          if (read2_scan) begin
            assert (column_rank(last_position_q[LANE_W+:COL_W]) <
                    column_rank(u_scan.read2_column_q));
          end
          for (int first = 0; first < FIFO_DEPTH; first++) begin
            if (fifo_held[first]) begin
              assert (column_rank(last_position_q[LANE_W+:COL_W]) <
                      column_rank(fifo_column[first]));
            end
          end
        end
      end
    end
  end

endmodule
