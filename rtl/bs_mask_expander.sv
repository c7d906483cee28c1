// Builds the M plane of a slot from the promoted positions of a cached defect entry.
module bs_mask_expander
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned RAM_ADDR_W = 11
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [                   3:0] promote_threshold,
    // start
    input  logic                          start,
    input  logic                          start_bad,          // report MASK_BAD without a read
    input  logic [            LINE_W-1:0] start_line,
    input  key_t                          start_key,
    input  tid_t                          start_tid,
    output logic                          idle,
    output logic                          pin_valid,          // the line is read after this cycle
    output logic [            LINE_W-1:0] pin_line,
    // line RAM reads
    output logic                          read_request,
    output logic [        RAM_ADDR_W-1:0] read_addr,
    input  logic                          read_grant,
    input  logic                          read_valid,
    input  logic [        AXI_DATA_W-1:0] read_data,
    // liveness
    input  logic [         NUM_SLOTS-1:0] slot_live,
    input  logic [NUM_SLOTS-1:0][GEN_W-1:0] slot_gen,
    // M plane
    output logic                          mask_en,
    output logic [            SLOT_W-1:0] mask_slot,
    output logic [             COL_W-1:0] mask_addr,
    output logic [                 Z-1:0] mask_word,
    // result
    output logic                          result_valid,
    output tid_t                          result_tid,
    output mask_outcome_e                 result_outcome
);

  localparam int unsigned LANE_W = $clog2(Z);
  localparam int unsigned SLOT_INDEX_W = ENTRY_SLOT_W + 1;  // 0 to 64
  localparam logic [COL_W-1:0] LAST_COLUMN = COL_W'(NUM_COLS - 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_EXPAND,
    ST_FLUSH,
    ST_REPORT
  } state_e;

  state_e                               state_q;
  logic          [      LINE_W-1:0]     line_q;
  key_t                                 key_q;
  tid_t                                 tid_q;
  mask_outcome_e                        outcome_q;
  logic                                 stale_q;

  // LOAD
  logic          [BEAT_INDEX_W-1:0]     issued_q;  // beats requested
  logic          [BEAT_INDEX_W-1:0]     received_q;  // beats returned
  logic                                 header_match_q;
  logic          [SLOT_COUNT_W-1:0]     count_q;
  logic          [ POSITION_W-1:0]      position_q            [ENTRY_SLOTS];
  logic          [ENTRY_SLOTS-1:0]      promoted_q;
  logic                                 load_last;

  entry_header_t                        header;
  slot_beat_t                           slot_beat;

  assign header = entry_header_t'(read_data);
  assign slot_beat = slot_beat_t'(read_data);
  assign load_last = state_q == ST_LOAD && read_valid && received_q == BEAT_INDEX_W'(ENTRY_BEATS - 1);

  assign read_request = state_q == ST_LOAD && issued_q != BEAT_INDEX_W'(ENTRY_BEATS);
  assign read_addr = RAM_ADDR_W'(line_q) * RAM_ADDR_W'(ENTRY_BEATS) + RAM_ADDR_W'(issued_q);

  assign idle = state_q == ST_IDLE;
  assign pin_valid = state_q == ST_LOAD && !load_last;
  assign pin_line = line_q;

  // EXPANSION
  logic [SLOT_INDEX_W-1:0] pointer_q;
  logic [       COL_W-1:0] column_q;
  logic [           Z-1:0] word_q;
  logic                    any_promoted_q;
  logic                    slot_left;
  logic [  POSITION_W-1:0] slot_position;
  logic                    slot_promoted;
  logic                    absorb;

  assign slot_left = 32'(pointer_q) < 32'(count_q);
  assign slot_position = position_q[pointer_q[ENTRY_SLOT_W-1:0]];
  assign slot_promoted = promoted_q[pointer_q[ENTRY_SLOT_W-1:0]];
  // Unpromoted slots are stepped over, promoted ones join the word of their column.
  assign absorb = slot_left &&
      (!slot_promoted || slot_position[POSITION_W-1:LANE_W] == (POSITION_W - LANE_W)'(column_q));

  // LIVENESS
  logic live;

  always_comb begin
    live = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (tid_q.slot == SLOT_W'(slot)) begin
        live = slot_live[slot] && slot_gen[slot] == tid_q.gen;
      end
    end
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      issued_q <= '0;
      received_q <= '0;
      pointer_q <= '0;
      column_q <= '0;
      any_promoted_q <= 1'b0;
      stale_q <= 1'b0;
      outcome_q <= MASK_NONE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          // Counters are cleared while idle, so the start decision only steers the state.
          outcome_q <= MASK_BAD;
          issued_q <= '0;
          received_q <= '0;
          pointer_q <= '0;
          column_q <= '0;
          any_promoted_q <= 1'b0;
          stale_q <= 1'b0;
          if (start) begin
            state_q <= start_bad ? ST_REPORT : ST_LOAD;
          end
        end

        ST_LOAD: begin
          if (read_request && read_grant) begin
            issued_q <= issued_q + 1'b1;
          end
          if (read_valid) begin
            received_q <= received_q + 1'b1;
          end
          // Reads are never cut short, so a lookup that went stale leaves only after its last beat.
          if (load_last) begin
            state_q <= (stale_q || !live) ? ST_IDLE : header_match_q ? ST_EXPAND : ST_REPORT;
            outcome_q <= MASK_NONE;
          end
        end

        ST_EXPAND: begin
          if (!live) begin
            state_q <= ST_IDLE;
          end else if (absorb) begin
            pointer_q <= pointer_q + 1'b1;
            any_promoted_q <= any_promoted_q || slot_promoted;
          end else begin
            column_q <= column_q + 1'b1;
            if (column_q == LAST_COLUMN) begin
              state_q <= ST_FLUSH;
            end
          end
        end

        ST_FLUSH: begin
          state_q <= live ? ST_REPORT : ST_IDLE;
          outcome_q <= any_promoted_q ? MASK_BUILT : MASK_NONE;
        end

        default: begin  // ST_REPORT
          state_q <= ST_IDLE;
        end
      endcase

      if (state_q != ST_IDLE && !live) begin
        stale_q <= 1'b1;
      end
    end
  end

  // The fields follow the offered start in every idle cycle, which keeps the late start decision
  // off their enables. They are read only after the unit has left idle.
  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      line_q <= start_line;
      key_q  <= start_key;
      tid_q  <= start_tid;
    end
  end

  // SLOT STORE
  logic [ENTRY_SLOT_W-1:0] slot_base;

  assign slot_base = ENTRY_SLOT_W'(received_q - 1'b1) << $clog2(SLOTS_PER_BEAT);

  always_ff @(posedge clk) begin
    if (state_q == ST_LOAD && read_valid) begin
      if (received_q == '0) begin
        header_match_q <= header.valid && header.key == key_q;
        count_q <= header.count;
      end else begin
        for (int index = 0; index < SLOTS_PER_BEAT; index++) begin
          position_q[slot_base+ENTRY_SLOT_W'(index)] <= slot_beat[index].position;
          promoted_q[slot_base+ENTRY_SLOT_W'(index)] <=
              slot_beat[index].count >= promote_threshold;
        end
      end
    end
  end

  // WORD OUTPUT
  logic write_q;
  logic [COL_W-1:0] write_column_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= state_q == ST_EXPAND && !absorb;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_EXPAND && !absorb) begin
      write_column_q <= column_q;
    end
    if (state_q == ST_IDLE) begin
      word_q <= '0;
    end else if (state_q == ST_EXPAND) begin
      if (!absorb) begin
        word_q <= '0;
      end else if (slot_promoted) begin
        word_q <= word_q | (Z'(1) << slot_position[LANE_W-1:0]);
      end
    end
  end

  // The word register is cleared at the column step, so the registered copy below is what goes out.
  logic [Z-1:0] out_word_q;

  always_ff @(posedge clk) begin
    if (state_q == ST_EXPAND && !absorb) begin
      out_word_q <= word_q;
    end
  end

  // Writes stop for good once the lookup is seen stale, and the live test is also applied in the
  // write cycle itself so that a slot freed this cycle is never written.
  assign mask_en = rst_n && write_q && live && !stale_q;
  assign mask_slot = tid_q.slot;
  assign mask_addr = write_column_q;
  assign mask_word = out_word_q;

  // RESULT
  // A stale lookup reports nothing.
  assign result_valid = rst_n && state_q == ST_REPORT && live && !stale_q;
  assign result_tid = tid_q;
  assign result_outcome = outcome_q;

  // UNUSED FIELDS
  logic unused_fields;

  assign unused_fields = ^header;

endmodule
