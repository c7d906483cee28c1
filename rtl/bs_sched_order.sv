// Oldest-first pick among slots that ask for a shared unit, by an age matrix.
module bs_sched_order #(
    parameter int unsigned COUNT = 3
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [COUNT-1:0] ask,      // starts asking this cycle
    input  logic [COUNT-1:0] grant,    // served this cycle, stops asking
    output logic [COUNT-1:0] pending,
    output logic [COUNT-1:0] oldest    // one-hot, zero when none is pending
);

  logic [COUNT-1:0] pending_q;
  logic [COUNT-1:0] older_q [COUNT];  // older_q[i][j]: i asked before j
  logic [COUNT-1:0] older_next [COUNT];

  // AGE UPDATE
  // Slots that start asking in the same cycle are ordered by slot number.
  always_comb begin
    for (int unsigned row = 0; row < COUNT; row++) begin
      older_next[row] = older_q[row];
      for (int unsigned column = 0; column < COUNT; column++) begin
        if (row != column) begin
          if (ask[column]) begin
            older_next[row][column] = pending_q[row] || (ask[row] && (row < column));
          end else if (ask[row]) begin
            older_next[row][column] = !pending_q[column];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      for (int unsigned row = 0; row < COUNT; row++) begin
        older_q[row] <= '0;
      end
    end else begin
      pending_q <= (pending_q & ~grant) | ask;
      for (int unsigned row = 0; row < COUNT; row++) begin
        older_q[row] <= older_next[row];
      end
    end
  end

  // PICK
  always_comb begin
    for (int unsigned row = 0; row < COUNT; row++) begin
      oldest[row] = pending_q[row];
      for (int unsigned column = 0; column < COUNT; column++) begin
        if ((row != column) && pending_q[column] && !older_q[row][column]) begin
          oldest[row] = 1'b0;
        end
      end
    end
  end

  assign pending = pending_q;

endmodule
