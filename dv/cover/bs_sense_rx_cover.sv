// Cover points of the sense receiver: every error and every dropped packet.
module bs_sense_rx_cover
  import bs_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            report_valid,
    input status_e                         report_status,
    input logic                            tid_drop,
    input tid_t                            in_tid,
    input logic [NUM_SLOTS-1:0]            timeout,
    input logic [NUM_SLOTS-1:0][GEN_W-1:0] gen,
    input logic [NUM_SLOTS-1:0][(1 << GEN_W)-1:0] owed
);

  // TIMED-OUT READS
  logic [NUM_SLOTS-1:0]            timed_out_q;
  logic [NUM_SLOTS-1:0][GEN_W-1:0] timed_out_gen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timed_out_q <= '0;
    end else begin
      for (int index = 0; index < NUM_SLOTS; index++) begin
        if (timeout[index]) begin
          timed_out_q[index] <= 1'b1;
          timed_out_gen_q[index] <= gen[index];
        end
      end
    end
  end

  // ERRORS
  rx_truncated :
  cover property (@(posedge clk) disable iff (!rst_n)
      report_valid && report_status == STATUS_TRUNCATED);
  rx_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      report_valid && report_status == STATUS_OVERRUN);
  rx_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      report_valid && report_status == STATUS_TIMEOUT);
  rx_tid_drop :
  cover property (@(posedge clk) disable iff (!rst_n) tid_drop);

  meet_late_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
      tid_drop && timed_out_q[in_tid.slot] && timed_out_gen_q[in_tid.slot] == in_tid.gen);

  // The late packet of a read that timed out before its first beat.
  late_packet_clears_owed :
  cover property (@(posedge clk) disable iff (!rst_n)
      tid_drop && 32'(in_tid.slot) < NUM_SLOTS && owed[in_tid.slot][in_tid.gen]);

endmodule

bind bs_sense_rx bs_sense_rx_cover u_sense_rx_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .report_valid (report_valid),
    .report_status(report_status),
    .tid_drop     (tid_drop),
    .in_tid       (in_tid_q),
    .timeout      (timeout),
    .gen          (gen_q),
    .owed         (owed_q)
);
