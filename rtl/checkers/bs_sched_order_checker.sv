// Service order of bs_sched_order against a rank kept for every pending slot.
module bs_sched_order_checker #(
    parameter int unsigned COUNT = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic [COUNT-1:0] ask,
    input logic [COUNT-1:0] grant,
    input logic [COUNT-1:0] pending,
    input logic [COUNT-1:0] oldest
);

  localparam int unsigned RANK_W = (COUNT > 1) ? $clog2(COUNT) : 1;

  // The assertions are single expressions so that the formal harness can prove this module as it
  // stands.
  logic out_of_reset_q;
  logic checking;

  always_ff @(posedge clk) begin
    out_of_reset_q <= rst_n;
  end

  assign checking = rst_n && out_of_reset_q;

  // RANKS
  // A pending slot's rank is the number of pending slots that asked before it. Slots that ask in
  // one cycle rank by slot number.
  logic [ COUNT-1:0] pending_q;
  logic [RANK_W-1:0] rank_q    [COUNT];
  logic [RANK_W-1:0] rank_next [COUNT];
  logic [ COUNT-1:0] staying;
  logic [ COUNT-1:0] first;

  always_comb begin
    staying = pending_q & ~grant;
    for (int unsigned index = 0; index < COUNT; index++) begin
      rank_next[index] = rank_q[index];
      if (ask[index]) begin
        rank_next[index] = RANK_W'($countones(staying));
        for (int unsigned other = 0; other < index; other++) begin
          if (ask[other]) begin
            rank_next[index] = rank_next[index] + 1'b1;
          end
        end
      end else begin
        for (int unsigned other = 0; other < COUNT; other++) begin
          if (grant[other] && pending_q[other] && (rank_q[other] < rank_q[index])) begin
            rank_next[index] = rank_next[index] - 1'b1;
          end
        end
      end
      first[index] = pending_q[index] && (rank_q[index] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      for (int unsigned index = 0; index < COUNT; index++) begin
        rank_q[index] <= '0;
      end
    end else begin
      pending_q <= staying | ask;
      for (int unsigned index = 0; index < COUNT; index++) begin
        rank_q[index] <= rank_next[index];
      end
    end
  end

  // USAGE
  ask_when_idle :
  assert property (@(posedge clk) disable iff (!checking) (ask & pending) == '0)
  else $error("slots %b ask again while pending", ask & pending);

  grant_of_pending :
  assert property (@(posedge clk) disable iff (!checking) (grant & ~pending) == '0)
  else $error("slots %b granted without a request", grant & ~pending);

  // ORDER
  pending_of_asks :
  assert property (@(posedge clk) disable iff (!checking) pending == pending_q)
  else $error("pending slots %b, expected %b", pending, pending_q);

  oldest_first :
  assert property (@(posedge clk) disable iff (!checking) oldest == first)
  else $error("oldest slot %b, expected %b", oldest, first);

endmodule
