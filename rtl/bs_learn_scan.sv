// Learner plane reads: a probe of every old slot's cell and a column scan for new evidence.
module bs_learn_scan
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned SLOTS   = ENTRY_SLOTS,  // reduced only for formal
    parameter int unsigned COUNT_W = $clog2(SLOTS + 1),
    parameter int unsigned INDEX_W = $clog2(SLOTS)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       start,           // pulse, inputs below held until idle
    input  logic [SLOT_W-1:0]                          slot_id,
    input  logic [COL_W-1:0]                           first_column,    // c0
    input  logic [COUNT_W-1:0]                         old_count,
    input  logic [SLOTS-1:0][POSITION_W-1:0]           old_position,
    input  logic [7:0]                                 reliable_index,  // by {H, S1, S2}
    input  read_mode_e                                 read_mode,       // of the latest read
    input  logic                                       halt,            // new list full
    output logic                                       busy,
    bs_slot_if.client                                  slot,
    output logic                                       probe_valid,
    output logic [INDEX_W-1:0]                         probe_index,
    output logic                                       probe_h,
    output logic                                       probe_evidence,
    output logic                                       found_valid,
    output logic [POSITION_W-1:0]                      found_position,
    output logic                                       found_h,
    output logic                                       found_wrapped     // column below c0
);

  localparam int unsigned FIFO_DEPTH = 4;  // covers the issue-to-pop round trip
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned GROUP_W = (Z < 16) ? Z : 16;
  localparam int unsigned GROUPS = Z / GROUP_W;
  localparam int unsigned GROUP_INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned GROUP_LANE_W = $clog2(GROUP_W);
  localparam int unsigned LANE_W = $clog2(Z);
  localparam int unsigned SCAN_COUNT_W = $clog2(NUM_COLS + 1);
  localparam logic [NUM_PLANES-1:0] READ_PLANES =
      NUM_PLANES'((1 << PLANE_H) | (1 << PLANE_S1) | (1 << PLANE_S2) | (1 << PLANE_D) | (1 << PLANE_X));

  typedef struct packed {
    logic [Z-1:0]     evidence;
    logic [Z-1:0]     hard;
    logic [COL_W-1:0] column;
  } column_word_t;

  // CONTROL
  logic                      active_q;
  logic                      probing;
  logic [COUNT_W-1:0]        probe_next_q;
  logic [SCAN_COUNT_W-1:0]   scan_issued_q;
  logic [COL_W-1:0]          scan_column_q;
  logic                      scan_issue;
  logic                      probe_issue;
  logic                      pipe_busy;

  assign probing = probe_next_q < old_count;
  assign probe_issue = active_q && probing;

  // READ PIPELINE
  logic                    read1_valid_q;
  logic                    read1_probe_q;
  logic [LANE_W-1:0]       read1_lane_q;
  logic [INDEX_W-1:0]      read1_index_q;
  logic [COL_W-1:0]        read1_column_q;
  logic                    read2_valid_q;
  logic                    read2_probe_q;
  logic [LANE_W-1:0]       read2_lane_q;
  logic [INDEX_W-1:0]      read2_index_q;
  logic [COL_W-1:0]        read2_column_q;
  logic [POSITION_W-1:0]   probe_position;
  logic [SCAN_COUNT_W-1:0] scan_in_flight;

  assign probe_position = old_position[probe_next_q[INDEX_W-1:0]];

  assign slot.en = probe_issue || scan_issue;
  assign slot.we = 1'b0;
  assign slot.slot = slot_id;
  assign slot.planes = READ_PLANES;
  assign slot.addr = probe_issue ? probe_position[LANE_W+:COL_W] : scan_column_q;
  assign slot.wdata = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read1_valid_q <= 1'b0;
      read2_valid_q <= 1'b0;
    end else begin
      read1_valid_q <= slot.en;
      read2_valid_q <= read1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    read1_probe_q  <= probe_issue;
    read1_lane_q   <= probe_position[LANE_W-1:0];
    read1_index_q  <= probe_next_q[INDEX_W-1:0];
    read1_column_q <= scan_column_q;
    read2_probe_q  <= read1_probe_q;
    read2_lane_q   <= read1_lane_q;
    read2_index_q  <= read1_index_q;
    read2_column_q <= read1_column_q;
  end

  assign scan_in_flight = SCAN_COUNT_W'(read1_valid_q && !read1_probe_q) +
      SCAN_COUNT_W'(read2_valid_q && !read2_probe_q);

  // PROBE RESULT
  logic                    probe3_valid_q;
  logic [INDEX_W-1:0]      probe3_index_q;
  logic                    probe3_h_q;
  logic                    probe3_s1_q;
  logic                    probe3_s2_q;
  logic                    probe3_d_q;
  logic                    probe3_x_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe3_valid_q <= 1'b0;
    end else begin
      probe3_valid_q <= read2_valid_q && read2_probe_q;
    end
  end

  always_ff @(posedge clk) begin
    probe3_index_q <= read2_index_q;
    probe3_h_q     <= slot.rdata[PLANE_H][read2_lane_q];
    probe3_s1_q    <= slot.rdata[PLANE_S1][read2_lane_q];
    probe3_s2_q    <= slot.rdata[PLANE_S2][read2_lane_q];
    probe3_d_q     <= slot.rdata[PLANE_D][read2_lane_q];
    probe3_x_q     <= slot.rdata[PLANE_X][read2_lane_q];
  end

  assign probe_valid = probe3_valid_q;
  assign probe_index = probe3_index_q;
  assign probe_h = probe3_h_q;

  // SOFT PLANES IN USE
  // A soft plane that the latest read did not write holds an older read or nothing at all, so it
  // is forced low before the table index. The table does not depend on it, but an unwritten plane
  // reads unknown in simulation and would spread into the scan's control.
  logic use_s1;
  logic use_s2;

  assign use_s1 = read_mode != READ_HARD;
  assign use_s2 = read_mode == READ_SOFT3;

  assign probe_evidence = !probe3_d_q && (probe3_h_q != probe3_x_q) &&
      reliable_index[{probe3_h_q, probe3_s1_q && use_s1, probe3_s2_q && use_s2}];

  // COLUMN EVIDENCE
  column_word_t arriving;

  always_comb begin
    arriving.hard = slot.rdata[PLANE_H];
    arriving.column = read2_column_q;
    for (int lane = 0; lane < Z; lane++) begin
      arriving.evidence[lane] = !slot.rdata[PLANE_D][lane] &&
          (slot.rdata[PLANE_H][lane] != slot.rdata[PLANE_X][lane]) &&
          reliable_index[{
            slot.rdata[PLANE_H][lane],
            slot.rdata[PLANE_S1][lane] && use_s1,
            slot.rdata[PLANE_S2][lane] && use_s2
          }];
    end
  end

  // COLUMN FIFO
  column_word_t [FIFO_DEPTH-1:0] fifo_q;
  logic         [FIFO_PTR_W-1:0] fifo_write_q;
  logic         [FIFO_PTR_W-1:0] fifo_read_q;
  logic       [FIFO_COUNT_W-1:0] fifo_count_q;
  logic                          fifo_push;
  logic                          fifo_pop;

  assign fifo_push = read2_valid_q && !read2_probe_q && active_q && !halt;

  always_ff @(posedge clk) begin
    if (!rst_n || !active_q || halt) begin
      fifo_write_q <= '0;
      fifo_read_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_write_q <= fifo_write_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read_q <= fifo_read_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + FIFO_COUNT_W'(fifo_push) - FIFO_COUNT_W'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[fifo_write_q] <= arriving;
    end
  end

  // SCAN ISSUE
  // Credits count the words in flight as well as the words held, so a read never finds the FIFO
  // full when its data arrives.
  assign scan_issue = active_q && !probing && !halt && scan_issued_q < SCAN_COUNT_W'(NUM_COLS) &&
      32'(fifo_count_q) + 32'(scan_in_flight) < FIFO_DEPTH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      probe_next_q  <= '0;
      scan_issued_q <= '0;
      scan_column_q <= '0;
    end else if (start) begin
      active_q      <= 1'b1;
      probe_next_q  <= '0;
      scan_issued_q <= '0;
      scan_column_q <= first_column;
    end else if (active_q) begin
      if (probe_issue) begin
        probe_next_q <= probe_next_q + 1'b1;
      end
      if (scan_issue) begin
        scan_issued_q <= scan_issued_q + 1'b1;
        scan_column_q <= (scan_column_q == COL_W'(NUM_COLS - 1)) ? '0 : scan_column_q + 1'b1;
      end
      if (!probing && !pipe_busy && (halt || scan_issued_q == SCAN_COUNT_W'(NUM_COLS))) begin
        active_q <= 1'b0;
      end
    end
  end

  // EXTRACTOR
  // The lowest evidence lane of the held column is taken every cycle. The search is split into
  // groups of 16 lanes so that finding and clearing a lane stays a short path.
  logic                                      extract_valid_q;
  logic [GROUPS-1:0][GROUP_W-1:0]            extract_evidence_q;
  logic [GROUPS-1:0][GROUP_W-1:0]            extract_hard_q;
  logic [COL_W-1:0]                          extract_column_q;
  logic [GROUPS-1:0]                         group_any;
  logic [GROUPS-1:0]                         group_first;
  logic [GROUPS-1:0][GROUP_W-1:0]            group_cleared;
  logic [GROUPS-1:0][GROUP_LANE_W-1:0]       group_low;
  logic [GROUP_INDEX_W-1:0]                  first_index;
  logic                                      extract_last_q;  // at most one lane left
  logic                                      column_finished;
  logic                                      emit;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |extract_evidence_q[group];
      group_cleared[group] = extract_evidence_q[group] & (extract_evidence_q[group] - 1'b1);
      group_low[group] = '0;
      for (int lane = GROUP_W - 1; lane >= 0; lane--) begin
        if (extract_evidence_q[group][lane]) begin
          group_low[group] = GROUP_LANE_W'(lane);
        end
      end
    end
  end

  always_comb begin
    group_first = '0;
    first_index = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        group_first = GROUPS'(1) << group;
        first_index = GROUP_INDEX_W'(group);
      end
    end
  end

  // LAST LANE
  // Whether the held column ends this cycle is kept in a register rather than found from the
  // search, because the pop it decides selects every extractor flop. A column popped with at most
  // one lane ends after it, and a column with at most two lanes ends after the take that follows.
  // The flag has no reset, because every pop that sets extract_valid_q loads it, and it is read
  // only while extract_valid_q is set.
  function automatic logic [1:0] count_to_three(input logic [Z-1:0] bits);
    logic [Z-1:0][1:0] count;
    logic [2:0] sum;
    for (int lane = 0; lane < Z; lane++) begin
      count[lane] = {1'b0, bits[lane]};
    end
    for (int width = Z / 2; width >= 1; width /= 2) begin
      for (int node = 0; node < width; node++) begin
        sum = count[2*node] + count[2*node+1];
        count[node] = (sum > 3'd3) ? 2'd3 : sum[1:0];
      end
    end
    return count[0];
  endfunction

  logic popped_last;
  logic held_last_next;

  assign popped_last = count_to_three(fifo_q[fifo_read_q].evidence) <= 2'd1;
  assign held_last_next = count_to_three(extract_evidence_q) <= 2'd2;

  always_ff @(posedge clk) begin
    extract_last_q <= fifo_pop ? popped_last : held_last_next;
  end

  assign emit = extract_valid_q && (|group_any) && !halt;
  assign column_finished = !extract_valid_q || extract_last_q;
  assign fifo_pop = column_finished && fifo_count_q != '0 && active_q && !halt;

  always_ff @(posedge clk) begin
    if (!rst_n || !active_q || halt) begin
      extract_valid_q <= 1'b0;
    end else if (column_finished) begin
      extract_valid_q <= fifo_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      extract_evidence_q <= fifo_q[fifo_read_q].evidence;
      extract_hard_q     <= fifo_q[fifo_read_q].hard;
      extract_column_q   <= fifo_q[fifo_read_q].column;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        if (group_first[group]) begin
          extract_evidence_q[group] <= group_cleared[group];
        end
      end
    end
  end

  // TAKEN LANE
  logic [LANE_W-1:0]        taken_lane;
  logic                     taken_valid_q;
  logic [POSITION_W-1:0]    taken_position_q;
  logic [GROUP_W-1:0]       taken_hard_group_q;
  logic                     taken_wrapped_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !active_q || halt) begin
      taken_valid_q <= 1'b0;
    end else begin
      taken_valid_q <= emit;
    end
  end

  // Z is a power of two, so position c Z + j is the column above the lane.
  assign taken_lane = LANE_W'(GROUP_W * first_index) | LANE_W'(group_low[first_index]);

  always_ff @(posedge clk) begin
    taken_position_q   <= POSITION_W'({extract_column_q, taken_lane});
    taken_hard_group_q <= extract_hard_q[first_index];
    taken_wrapped_q    <= extract_column_q < first_column;
  end

  // OLD POSITION FILTER
  logic [SLOTS-1:0]       in_entry;
  logic                   filter_new_q;  // in no slot of the entry
  logic                   filter_valid_q;
  logic [POSITION_W-1:0]  filter_position_q;
  logic                   filter_h_q;
  logic                   filter_wrapped_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !active_q || halt) begin
      filter_valid_q <= 1'b0;
    end else begin
      filter_valid_q <= taken_valid_q;
    end
  end

  // The slot matches are reduced before their flop, because the found lane decides the new list's
  // insert, which fans out to every slot of that list.
  always_comb begin
    for (int index = 0; index < SLOTS; index++) begin
      in_entry[index] = index < 32'(old_count) && old_position[index] == taken_position_q;
    end
  end

  always_ff @(posedge clk) begin
    filter_new_q      <= in_entry == '0;
    filter_position_q <= taken_position_q;
    filter_h_q        <= taken_hard_group_q[taken_position_q[GROUP_LANE_W-1:0]];
    filter_wrapped_q  <= taken_wrapped_q;
  end

  assign found_valid = filter_valid_q && filter_new_q && !halt;
  assign found_position = filter_position_q;
  assign found_h = filter_h_q;
  assign found_wrapped = filter_wrapped_q;

  assign pipe_busy = read1_valid_q || read2_valid_q || probe3_valid_q || fifo_count_q != '0 ||
      extract_valid_q || taken_valid_q || filter_valid_q;
  assign busy = active_q;

  // UNUSED
  // Positions of a checked entry are under the code length, so the bits above the column are zero
  // at a reduced Z.
  logic unused_position;

  assign unused_position = ^probe_position;

endmodule
