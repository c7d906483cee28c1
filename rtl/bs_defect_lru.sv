// LRU order of the defect-map cache and the victim choice of the tag stage.
module bs_defect_lru
  import bs_defect_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [CACHE_SETS-1:0] set_hot,      // the stage's set, one-hot
    input  logic [     SET_W-1:0] set,
    input  logic [CACHE_WAYS-1:0] way_invalid,
    input  logic [CACHE_WAYS-1:0] way_pinned,
    input  logic                  touch,
    input  logic [     WAY_W-1:0] touch_way,
    output logic                  victim_found,
    output logic [     WAY_W-1:0] victim_way
);

  typedef logic [WAY_W-1:0] rank_t;  // 0 most recently used

  // ORDER
  // A use is applied to the order a cycle late, and the order of the stage's set is read through
  // that pending use, so the victim choice sees every earlier use.
  rank_t [CACHE_SETS-1:0][CACHE_WAYS-1:0] rank_q;
  logic                                   touch_q;
  logic  [     SET_W-1:0]                 touch_set_q;
  logic  [     WAY_W-1:0]                 touch_way_q;
  rank_t [CACHE_WAYS-1:0]                 rank_set;
  rank_t [CACHE_WAYS-1:0]                 rank_view;

  function automatic rank_t [CACHE_WAYS-1:0] used(rank_t [CACHE_WAYS-1:0] order,
                                                  logic [WAY_W-1:0] way_used);
    rank_t [CACHE_WAYS-1:0] result;
    for (int way = 0; way < CACHE_WAYS; way++) begin
      result[way] = order[way] < order[way_used] ? order[way] + 1'b1 : order[way];
    end
    result[way_used] = '0;
    return result;
  endfunction

  always_comb begin
    rank_set = '0;
    for (int index = 0; index < CACHE_SETS; index++) begin
      rank_set = rank_set | ({(CACHE_WAYS * WAY_W) {set_hot[index]}} & rank_q[index]);
    end
  end

  assign rank_view = (touch_q && touch_set_q == set) ? used(rank_set, touch_way_q) : rank_set;

  // VICTIM
  // An invalid way goes first, else the least recently used way that is not pinned.
  always_comb begin
    logic invalid_found;
    rank_t oldest;
    invalid_found = 1'b0;
    victim_found = 1'b0;
    victim_way = '0;
    oldest = '0;
    for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
      if (way_invalid[way] && !way_pinned[way]) begin
        invalid_found = 1'b1;
        victim_way = WAY_W'(way);
      end
    end
    if (invalid_found) begin
      victim_found = 1'b1;
    end else begin
      for (int way = 0; way < CACHE_WAYS; way++) begin
        if (!way_pinned[way] && (!victim_found || rank_view[way] > oldest)) begin
          victim_found = 1'b1;
          victim_way = WAY_W'(way);
          oldest = rank_view[way];
        end
      end
    end
  end

  // UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touch_q <= 1'b0;
      for (int index = 0; index < CACHE_SETS; index++) begin
        for (int way = 0; way < CACHE_WAYS; way++) begin
          rank_q[index][way] <= WAY_W'(way);
        end
      end
    end else begin
      touch_q <= touch;
      if (touch_q) begin
        rank_q[touch_set_q] <= used(rank_q[touch_set_q], touch_way_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (touch) begin
      touch_set_q <= set;
      touch_way_q <= touch_way;
    end
  end

endmodule
