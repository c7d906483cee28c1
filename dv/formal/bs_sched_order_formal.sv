// Formal harness of bs_sched_order with its own checker.
module bs_sched_order_formal #(
    parameter int unsigned COUNT = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic [COUNT-1:0] ask,
    input logic [COUNT-1:0] grant
);

  logic [COUNT-1:0] pending;
  logic [COUNT-1:0] oldest;

  bs_sched_order #(
      .COUNT(COUNT)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .ask    (ask),
      .grant  (grant),
      .pending(pending),
      .oldest (oldest)
  );

  // The checker's pending_of_asks and oldest_first are proved as they stand.
  bs_sched_order_checker #(
      .COUNT(COUNT)
  ) u_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .ask    (ask),
      .grant  (grant),
      .pending(pending),
      .oldest (oldest)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // ENVIRONMENT
  // The checker's ask_when_idle and grant_of_pending hold for the scheduler, so they are assumed.
  // Any pending slot may be granted, not only the oldest one.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume ((ask & pending) == '0);
    assume ((grant & ~pending) == '0);
  end

endmodule
