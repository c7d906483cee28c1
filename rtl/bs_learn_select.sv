// Threshold search that keeps the candidates whose key ranks among the best SLOTS.
module bs_learn_select
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned SLOTS      = ENTRY_SLOTS,  // reduced only for formal
    parameter int unsigned CANDIDATES = 2 * SLOTS,
    parameter int unsigned SORT_KEY_W = 1 + HIT_COUNT_W + AGE_W + 1 + POSITION_W
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  start,      // pulse, inputs held until idle
    input  logic [CANDIDATES-1:0]                 candidate_valid,
    input  logic [CANDIDATES-1:0][SORT_KEY_W-1:0] candidate_key,  // unique among valid candidates
    output logic                                  busy,
    output logic [CANDIDATES-1:0]                 keep
);

  // The threshold is built from the top bit down. Each bit takes a count cycle and a decide cycle,
  // and a candidate is tracked as above the threshold prefix or equal to it.
  localparam int unsigned GROUP_W = (CANDIDATES < 16) ? CANDIDATES : 16;
  localparam int unsigned GROUPS = CANDIDATES / GROUP_W;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_W + 1);
  localparam int unsigned TOTAL_W = $clog2(CANDIDATES + 1);
  localparam int unsigned BIT_W = $clog2(SORT_KEY_W);
  localparam int unsigned PADDED_KEY_W = 2 ** BIT_W;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_COUNT,
    ST_DECIDE
  } state_e;

  state_e                                       state_q;
  logic [BIT_W-1:0]                             bit_q;
  logic [CANDIDATES-1:0]                        above_q;
  logic [CANDIDATES-1:0]                        equal_q;
  logic [CANDIDATES-1:0]                        key_bit_q;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0]         group_count_q;
  logic [CANDIDATES-1:0][PADDED_KEY_W-1:0]      padded_key;  // zero above the key
  logic [CANDIDATES-1:0]                        key_bit;
  logic [CANDIDATES-1:0]                        at_least;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0]         group_count;
  logic [TOTAL_W-1:0]                           total;
  logic                                         set_bit;

  // COUNT
  always_comb begin
    for (int index = 0; index < CANDIDATES; index++) begin
      padded_key[index] = PADDED_KEY_W'(candidate_key[index]);
      key_bit[index] = padded_key[index][bit_q];
    end
    at_least = above_q | (equal_q & key_bit);
    for (int group = 0; group < GROUPS; group++) begin
      group_count[group] = '0;
      for (int lane = 0; lane < GROUP_W; lane++) begin
        group_count[group] = group_count[group] + GROUP_COUNT_W'(at_least[GROUP_W*group+lane]);
      end
    end
  end

  // DECIDE
  always_comb begin
    total = '0;
    for (int group = 0; group < GROUPS; group++) begin
      total = total + TOTAL_W'(group_count_q[group]);
    end
  end

  assign set_bit = 32'(total) >= SLOTS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      bit_q   <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_COUNT;
            bit_q   <= BIT_W'(SORT_KEY_W - 1);
          end
        end
        ST_COUNT: begin
          state_q <= ST_DECIDE;
        end
        ST_DECIDE: begin
          if (bit_q == '0) begin
            state_q <= ST_IDLE;
          end else begin
            state_q <= ST_COUNT;
            bit_q   <= bit_q - 1'b1;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE && start) begin
      above_q <= '0;
      equal_q <= candidate_valid;
    end else if (state_q == ST_DECIDE) begin
      if (set_bit) begin
        equal_q <= equal_q & key_bit_q;
      end else begin
        above_q <= above_q | (equal_q & key_bit_q);
        equal_q <= equal_q & ~key_bit_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_COUNT) begin
      key_bit_q     <= key_bit;
      group_count_q <= group_count;
    end
  end

  assign busy = state_q != ST_IDLE;
  assign keep = above_q | equal_q;

endmodule
