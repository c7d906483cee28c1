// Answer and entry beats of a learner lookup, read from the cached line.
module bs_defect_answer
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned RAM_ADDR_W = 11
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // start
    input  logic                    start,
    input  logic                    start_bad,
    input  logic                    start_corrupt,   // with start_bad, ENTRY_CORRUPT
    input  logic [      LINE_W-1:0] start_line,
    input  key_t                    start_key,
    output logic                    idle,
    output logic                    pin_valid,       // the line is read after this cycle
    output logic [      LINE_W-1:0] pin_line,
    // line RAM reads
    output logic                    read_request,
    output logic [  RAM_ADDR_W-1:0] read_addr,
    input  logic                    read_grant,
    input  logic                    read_valid,
    input  logic [  AXI_DATA_W-1:0] read_data,
    // learner
    output logic                    answer_valid,
    output entry_outcome_e          answer_outcome,
    output logic                    beat_valid,
    output logic [BEAT_INDEX_W-1:0] beat_index,
    output logic [  AXI_DATA_W-1:0] beat_data
);

  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(ENTRY_BEATS - 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_BAD,
    ST_HEADER,
    ST_BEATS
  } state_e;

  state_e                    state_q;
  logic   [    LINE_W-1:0]   line_q;
  key_t                      key_q;
  logic                      corrupt_q;
  logic   [BEAT_INDEX_W-1:0] issued_q;
  logic   [BEAT_INDEX_W-1:0] received_q;
  logic                      header_present;
  logic                      header_end;
  logic                      beats_end;
  entry_header_t             header;

  assign header = entry_header_t'(read_data);
  assign header_present = header.valid && header.key == key_q;
  assign header_end = state_q == ST_HEADER && read_valid && !header_present;
  assign beats_end = state_q == ST_BEATS && read_valid && received_q == LAST_BEAT;

  // The header is read once for the outcome and again as beat 0 of the stream.
  assign read_request = (state_q == ST_HEADER && issued_q == '0) ||
      (state_q == ST_BEATS && issued_q != BEAT_INDEX_W'(ENTRY_BEATS));
  assign read_addr = RAM_ADDR_W'(line_q) * RAM_ADDR_W'(ENTRY_BEATS) + RAM_ADDR_W'(issued_q);

  assign idle = state_q == ST_IDLE;
  assign pin_valid = (state_q == ST_HEADER && !header_end) || (state_q == ST_BEATS && !beats_end);
  assign pin_line = line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      issued_q <= '0;
      received_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          issued_q <= '0;
          if (start) begin
            state_q <= start_bad ? ST_BAD : ST_HEADER;
          end
        end

        ST_BAD: begin
          state_q <= ST_IDLE;
        end

        ST_HEADER: begin
          if (read_request && read_grant) begin
            issued_q <= issued_q + 1'b1;
          end
          if (read_valid) begin
            state_q <= header_present ? ST_BEATS : ST_IDLE;
            issued_q <= '0;
            received_q <= '0;
          end
        end

        default: begin  // ST_BEATS
          if (read_request && read_grant) begin
            issued_q <= issued_q + 1'b1;
          end
          if (read_valid) begin
            received_q <= received_q + 1'b1;
            if (received_q == LAST_BEAT) begin
              state_q <= ST_IDLE;
            end
          end
        end
      endcase
    end
  end

  // The fields follow the offered start in every idle cycle, which keeps the late start decision
  // off their enables. They are read only after the unit has left idle.
  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      line_q    <= start_line;
      key_q     <= start_key;
      corrupt_q <= start_corrupt;
    end
  end

  // OUTPUTS
  assign answer_valid = rst_n && (state_q == ST_BAD || (state_q == ST_HEADER && read_valid));
  always_comb begin
    if (state_q == ST_BAD) begin
      answer_outcome = corrupt_q ? ENTRY_CORRUPT : ENTRY_BAD;
    end else begin
      answer_outcome = header_present ? ENTRY_PRESENT : ENTRY_ABSENT;
    end
  end
  assign beat_valid = rst_n && state_q == ST_BEATS && read_valid;
  assign beat_index = received_q;
  assign beat_data = read_data;

  // UNUSED FIELDS
  logic unused_fields;

  assign unused_fields = ^header;

endmodule
