// Checker of every bs_sched_order instance.
bind bs_sched_order bs_sched_order_checker #(
    .COUNT(COUNT)
) u_sched_order_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .ask    (ask),
    .grant  (grant),
    .pending(pending),
    .oldest (oldest)
);
