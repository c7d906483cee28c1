// Formal harness of the mask expander's time from start to result.
module bs_mask_expander_formal
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned RAM_ADDR_W = 7
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [                     3:0] promote_threshold,
    input logic                            start,
    input logic                            start_bad,
    input logic [            LINE_W-1:0]   start_line,
    input key_t                            start_key,
    input tid_t                            start_tid,
    input logic                            grant_offer,
    input logic [        AXI_DATA_W-1:0]   read_data,
    input logic [         NUM_SLOTS-1:0]   slot_live,
    input logic [NUM_SLOTS-1:0][GEN_W-1:0] slot_gen
);

  // Every start costs at most this many cycles up to its report, plus one cycle for each read
  // request the port refuses: 20 cycles of load, 144 columns and 64 slots of expansion, the flush
  // and the report.
  localparam int unsigned EXPAND_CYCLES = 230;
  localparam int unsigned ELAPSED_W = 9;

  // DESIGN
  logic                  idle;
  logic                  pin_valid;
  logic [    LINE_W-1:0] pin_line;
  logic                  read_request;
  logic [RAM_ADDR_W-1:0] read_addr;
  logic                  read_grant;
  logic                  read_valid;
  logic                  mask_en;
  logic [    SLOT_W-1:0] mask_slot;
  logic [     COL_W-1:0] mask_addr;
  logic [         Z-1:0] mask_word;
  logic                  result_valid;
  tid_t                  result_tid;
  mask_outcome_e         result_outcome;

  bs_mask_expander #(
      .RAM_ADDR_W(RAM_ADDR_W)
  ) u_expander (
      .clk              (clk),
      .rst_n            (rst_n),
      .promote_threshold(promote_threshold),
      .start            (start && idle),
      .start_bad        (start_bad),
      .start_line       (start_line),
      .start_key        (start_key),
      .start_tid        (start_tid),
      .idle             (idle),
      .pin_valid        (pin_valid),
      .pin_line         (pin_line),
      .read_request     (read_request),
      .read_addr        (read_addr),
      .read_grant       (read_grant),
      .read_valid       (read_valid),
      .read_data        (read_data),
      .slot_live        (slot_live),
      .slot_gen         (slot_gen),
      .mask_en          (mask_en),
      .mask_slot        (mask_slot),
      .mask_addr        (mask_addr),
      .mask_word        (mask_word),
      .result_valid     (result_valid),
      .result_tid       (result_tid),
      .result_outcome   (result_outcome)
  );

  // READ PORT
  // The cache's port returns the data three cycles after the grant. Grants are free.
  logic [2:0] granted_q;

  assign read_grant = read_request && grant_offer;
  assign read_valid = granted_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      granted_q <= {granted_q[1:0], read_grant};
    end
  end

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // ENVIRONMENT
  // The line holds a checked entry, so its header counts at most 64 slots.
  entry_header_t header;

  assign header = entry_header_t'(read_data);

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (read_valid && u_expander.received_q == '0) begin
      assume (32'(header.count) <= ENTRY_SLOTS);
    end
  end

  // PROPERTIES
  // Cycles since the start, a refused read request not counted.
  logic [ELAPSED_W-1:0] elapsed_q;

  always_ff @(posedge clk) begin
    if (!rst_n || idle) begin
      elapsed_q <= ELAPSED_W'(1);
    end else if (!(read_request && !read_grant) && elapsed_q != '1) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  // The load issues one read each counted cycle until all 17 are granted, and the last one
  // returns three counted cycles later. Each expansion cycle steps a column or a slot.
  localparam logic [BEAT_INDEX_W-1:0] ALL_BEATS = BEAT_INDEX_W'(ENTRY_BEATS);
  localparam int unsigned LOAD_CYCLES = ENTRY_BEATS + 3;
  localparam logic [2:0] STATE_LOAD = 3'd1;  // state encoding of the expander
  localparam logic [2:0] STATE_EXPAND = 3'd2;
  localparam logic [2:0] STATE_FLUSH = 3'd3;

  // The last cycle's state, for the report rule.
  logic busy_q;
  logic out_of_reset_q;
  logic live_q;
  logic stale_q;
  logic result_q;

  always_ff @(posedge clk) begin
    busy_q <= !idle;
    out_of_reset_q <= rst_n;
    live_q <= u_expander.live;
    stale_q <= u_expander.stale_q;
    result_q <= result_valid;
  end

  logic [1:0] in_flight;
  logic       loading;
  logic       expanding;

  logic [31:0] last_grant_age;

  assign last_grant_age = 32'(elapsed_q) - ENTRY_BEATS - 1;
  assign in_flight = 2'(granted_q[0]) + 2'(granted_q[1]) + 2'(granted_q[2]);
  assign loading = 3'(u_expander.state_q) == STATE_LOAD;
  assign expanding = 3'(u_expander.state_q) == STATE_EXPAND;

  always_comb begin
    if (rst_n && started_q) begin
      // expand_bound
      assert (idle || 32'(elapsed_q) <= EXPAND_CYCLES);

      // load_progress
      assert (loading || granted_q == '0);
      assert (!loading || 32'(u_expander.received_q) + 32'(in_flight) == 32'(u_expander.issued_q));
      assert (!loading || u_expander.issued_q <= ALL_BEATS);
      assert (!loading || u_expander.issued_q == ALL_BEATS ||
              32'(elapsed_q) == 32'(u_expander.issued_q) + 1);
      assert (!loading || u_expander.issued_q != ALL_BEATS ||
              (32'(elapsed_q) >= ENTRY_BEATS + 1 && 32'(elapsed_q) <= LOAD_CYCLES &&
               (32'(granted_q) & ((32'(2) << last_grant_age) - 1)) == 32'(1) << last_grant_age));
      assert (!loading || (u_expander.pointer_q == '0 && u_expander.column_q == '0));
      assert (!loading || u_expander.received_q == '0 || 32'(u_expander.count_q) <= ENTRY_SLOTS);

      // expand_progress
      assert (!expanding || 32'(u_expander.count_q) <= ENTRY_SLOTS);
      assert (!expanding || u_expander.pointer_q <= u_expander.count_q);
      assert (!expanding || 32'(u_expander.column_q) < NUM_COLS);
      assert (!expanding || 32'(elapsed_q) <=
              LOAD_CYCLES + 1 + 32'(u_expander.column_q) + 32'(u_expander.pointer_q));
      assert (3'(u_expander.state_q) != STATE_FLUSH || 32'(elapsed_q) < EXPAND_CYCLES);

      // Contract of the defect_serve proof: a dropped lookup keeps the expander only while it
      // loads, and a run reports in its last cycle exactly when its lookup stayed live.
      assert (idle || loading || !u_expander.stale_q);
      assert (!loading || 32'(elapsed_q) <= LOAD_CYCLES);
      if (busy_q && out_of_reset_q) begin
        assert (result_q == (idle && live_q && !stale_q));
      end
      if (result_q && out_of_reset_q) begin
        assert (idle);
      end
    end
  end

endmodule
