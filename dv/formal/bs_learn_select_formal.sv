// Formal harness of the learner's overflow selection at a reduced slot count.
module bs_learn_select_formal
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned SLOTS      = 4,
    parameter int unsigned CANDIDATES = 2 * SLOTS,
    parameter int unsigned SORT_KEY_W = 1 + HIT_COUNT_W + AGE_W + 1 + POSITION_W
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  start,
    input logic [CANDIDATES-1:0]                 candidate_valid,
    input logic [CANDIDATES-1:0][SORT_KEY_W-1:0] candidate_key
);

  localparam int unsigned BIT_W = $clog2(SORT_KEY_W);
  localparam int unsigned COUNT_W = $clog2(CANDIDATES + 1);

  // DESIGN
  logic                  busy;
  logic [CANDIDATES-1:0] keep;

  bs_learn_select #(
      .SLOTS     (SLOTS),
      .CANDIDATES(CANDIDATES),
      .SORT_KEY_W(SORT_KEY_W)
  ) u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .candidate_valid(candidate_valid),
      .candidate_key  (candidate_key),
      .busy           (busy),
      .keep           (keep)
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

  // THRESHOLD TRACKING
  // The threshold as decided so far, and the mask of its decided bits.
  logic [SORT_KEY_W-1:0] prefix_q;
  logic [SORT_KEY_W-1:0] decided_q;
  logic                  ended_q;  // first idle cycle after a search
  logic                  held_q;  // inputs still held for the search
  logic                  deciding;
  logic [BIT_W-1:0]      bit_index;

  assign deciding = u_select.state_q == 2'd2;
  assign bit_index = u_select.bit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_q <= 1'b0;
      held_q  <= 1'b0;
    end else begin
      ended_q <= deciding && bit_index == '0;
      held_q  <= busy || (!busy && start);
    end
  end

  always_ff @(posedge clk) begin
    if (!busy && start) begin
      prefix_q  <= '0;
      decided_q <= '0;
    end else if (deciding) begin
      prefix_q[bit_index]  <= u_select.set_bit;
      decided_q[bit_index] <= 1'b1;
    end
  end

  // ENVIRONMENT
  // The lists hold their candidates from the start until the cycle after the search ends. No two
  // valid candidates share a key (candidates_distinct on the learner), which is assumed here only
  // for the threshold prefix, the one key value the proof needs. That is implied by the full
  // rule and keeps the pairwise compare of 128 keys out of the model.
  logic [CANDIDATES-1:0]                 valid_q;
  logic [CANDIDATES-1:0][SORT_KEY_W-1:0] key_q;
  logic [CANDIDATES-1:0]                 at_prefix;

  always_ff @(posedge clk) begin
    valid_q <= candidate_valid;
    key_q   <= candidate_key;
  end

  always_comb begin
    for (int index = 0; index < CANDIDATES; index++) begin
      at_prefix[index] = candidate_valid[index] && candidate_key[index] == prefix_q;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!start || !busy);
      if (held_q) begin
        assume (candidate_valid == valid_q && candidate_key == key_q);
      end
      if (start || held_q) begin
        assume ((at_prefix & (at_prefix - 1'b1)) == '0);
      end
    end
  end

  // PROPERTIES
  // Exactly the lesser of SLOTS and the number of valid candidates is kept, and every dropped
  // candidate ranks below every kept one.
  logic [COUNT_W-1:0] valid_count;
  logic [COUNT_W-1:0] wanted;

  assign valid_count = COUNT_W'($countones(candidate_valid));
  assign wanted = (32'(valid_count) < SLOTS) ? valid_count : COUNT_W'(SLOTS);

  always_comb begin
    if (checking && ended_q) begin
      assert ((keep & ~candidate_valid) == '0);  // kept_within_capacity
      assert ($countones(keep) == 32'(wanted));  // kept_all_that_fit
      for (int first = 0; first < CANDIDATES; first++) begin
        for (int second = 0; second < CANDIDATES; second++) begin
          if (keep[first] && candidate_valid[second] && !keep[second]) begin
            assert (candidate_key[first] > candidate_key[second]);  // kept_by_rank
          end
        end
      end
    end
  end

  // INDUCTION LEMMAS
  // A candidate above the threshold prefix is kept for good, one equal to it is still open, and
  // one below it is out. They have no counterpart in the checker.
  logic [SORT_KEY_W-1:0] open_bits;
  logic [CANDIDATES-1:0] above;
  logic [CANDIDATES-1:0] equal;

  assign above = u_select.above_q;
  assign equal = u_select.equal_q;

  always_comb begin
    for (int index = 0; index < SORT_KEY_W; index++) begin
      open_bits[index] = index <= 32'(bit_index);
    end
  end

  always_comb begin
    // The first cycle after a reset holds the reset values.
    if (rst_n && !out_of_reset_q) begin
      assert (!busy && !held_q && !ended_q);
    end
    if (checking) begin
      assert (u_select.state_q != 2'd3);
      assert (!held_q || busy || ended_q);
      if (busy) begin
        assert (32'(bit_index) < SORT_KEY_W);
        assert (decided_q == ~open_bits);
        assert ((prefix_q & open_bits) == '0);
      end
      if (ended_q) begin
        assert (decided_q == '1);
      end
      if (deciding) begin
        assert (u_select.key_bit_q == u_select.key_bit);
        assert (u_select.group_count_q == u_select.group_count);
      end
      if (busy || ended_q) begin
        assert ((above & equal) == '0);
        assert ($countones(above) < SLOTS);
        assert ($countones(above | equal) >= 32'(wanted));
        for (int index = 0; index < CANDIDATES; index++) begin
          if (equal[index]) begin
            assert (candidate_valid[index] && (candidate_key[index] & decided_q) == prefix_q);
          end
          if (above[index]) begin
            assert (candidate_valid[index] && (candidate_key[index] & decided_q) > prefix_q);
          end
          if (candidate_valid[index] && !above[index] && !equal[index]) begin
            assert ((candidate_key[index] & decided_q) < prefix_q);
          end
        end
      end
    end
  end

endmodule
