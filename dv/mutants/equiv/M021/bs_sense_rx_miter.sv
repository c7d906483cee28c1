// Original and mutated sense receiver side by side on the same inputs.
module bs_sense_rx_miter
  import bs_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input cfg_t                                  cfg,
    input logic                                  s_tvalid,
    input logic                   [ BEAT_W-1:0] s_tdata,
    input logic                                  s_tlast,
    input logic                   [  TID_W-1:0] s_tid,
    input logic                                  arm_valid,
    input logic                   [ SLOT_W-1:0] arm_slot,
    input logic                   [  GEN_W-1:0] arm_gen,
    input read_mode_e                            arm_mode,
    input logic                                  arm_first,
    input logic [NUM_PLANES-1:0][      Z-1:0] rdata
);

  localparam logic [1:0] PKT_ACCEPT = 2'd1;
  localparam logic [1:0] PKT_OVERRUN = 2'd2;

  // DESIGNS
  bs_rx_if rx_gold ();
  bs_rx_if rx_gate ();
  bs_slot_if slot_gold ();
  bs_slot_if slot_gate ();

  logic                 tready_gold;
  logic                 tready_gate;
  logic [NUM_STATS-1:0] stat_gold;
  logic [NUM_STATS-1:0] stat_gate;

  assign rx_gold.arm_valid = arm_valid;
  assign rx_gold.arm_slot  = arm_slot;
  assign rx_gold.arm_gen   = arm_gen;
  assign rx_gold.arm_mode  = arm_mode;
  assign rx_gold.arm_first = arm_first;
  assign rx_gate.arm_valid = arm_valid;
  assign rx_gate.arm_slot  = arm_slot;
  assign rx_gate.arm_gen   = arm_gen;
  assign rx_gate.arm_mode  = arm_mode;
  assign rx_gate.arm_first = arm_first;
  assign slot_gold.rdata   = rdata;
  assign slot_gate.rdata   = rdata;

  bs_sense_rx_gold u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .s_tvalid  (s_tvalid),
      .s_tready  (tready_gold),
      .s_tdata   (s_tdata),
      .s_tlast   (s_tlast),
      .s_tid     (s_tid),
      .rx        (rx_gold),
      .slot      (slot_gold),
      .stat_event(stat_gold)
  );

  bs_sense_rx_gate u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .s_tvalid  (s_tvalid),
      .s_tready  (tready_gate),
      .s_tdata   (s_tdata),
      .s_tlast   (s_tlast),
      .s_tid     (s_tid),
      .rx        (rx_gate),
      .slot      (slot_gate),
      .stat_event(stat_gate)
  );

  // STATE
  // Every register but the zero counts agrees. A slot's zero counts may differ only while the
  // slot has not been armed since reset, so it is not armed, has no read end pending and owns no
  // packet, which makes the claim inductive.
  logic same_state;
  logic same_counts;
  logic counts_unused;

  always_comb begin
    same_state = (u_gold.armed_q == u_gate.armed_q) &&
        (u_gold.first_q == u_gate.first_q) &&
        (u_gold.gen_q == u_gate.gen_q) &&
        (u_gold.mode_q == u_gate.mode_q) &&
        (u_gold.timer_q == u_gate.timer_q) &&
        (u_gold.pending_q == u_gate.pending_q) &&
        (u_gold.owed_q == u_gate.owed_q) &&
        (u_gold.end_status_q == u_gate.end_status_q) &&
        (u_gold.timer_limit_q == u_gate.timer_limit_q) &&
        (u_gold.in_valid_q == u_gate.in_valid_q) &&
        (u_gold.in_data_q == u_gate.in_data_q) &&
        (u_gold.in_last_q == u_gate.in_last_q) &&
        (u_gold.in_tid_q == u_gate.in_tid_q) &&
        (u_gold.packet_q == u_gate.packet_q) &&
        (u_gold.packet_slot_q == u_gate.packet_slot_q) &&
        (u_gold.packet_mode_q == u_gate.packet_mode_q) &&
        (u_gold.packet_first_q == u_gate.packet_first_q) &&
        (u_gold.plane_q == u_gate.plane_q) &&
        (u_gold.column_q == u_gate.column_q) &&
        (u_gold.half_q == u_gate.half_q) &&
        (u_gold.low_half_q == u_gate.low_half_q) &&
        (u_gold.word_q == u_gate.word_q) &&
        (u_gold.word_valid_q == u_gate.word_valid_q) &&
        (u_gold.word_write_q == u_gate.word_write_q) &&
        (u_gold.word_read_q == u_gate.word_read_q) &&
        (u_gold.prefetch_q == u_gate.prefetch_q) &&
        (u_gold.prefetch_slot_q == u_gate.prefetch_slot_q) &&
        (u_gold.prefetch_column_q == u_gate.prefetch_column_q) &&
        (u_gold.update_words_q == u_gate.update_words_q) &&
        (u_gold.returning_q == u_gate.returning_q) &&
        (u_gold.old_q == u_gate.old_q) &&
        (u_gold.old_write_q == u_gate.old_write_q) &&
        (u_gold.old_read_q == u_gate.old_read_q) &&
        (u_gold.old_filled_q == u_gate.old_filled_q) &&
        (u_gold.old_reserved_q == u_gate.old_reserved_q) &&
        (u_gold.done_valid_q == u_gate.done_valid_q) &&
        (u_gold.done_slot_q == u_gate.done_slot_q) &&
        (u_gold.done_status_q == u_gate.done_status_q) &&
        (u_gold.done_erased_q == u_gate.done_erased_q) &&
        (u_gold.stat_event == u_gate.stat_event) &&
        (u_gold.u_zero_count.group_count_q == u_gate.u_zero_count.group_count_q) &&
        (u_gold.u_zero_count.mid_valid == u_gate.u_zero_count.mid_valid) &&
        (u_gold.u_zero_count.mid_tag == u_gate.u_zero_count.mid_tag) &&
        (u_gold.u_zero_count.out_valid == u_gate.u_zero_count.out_valid) &&
        (u_gold.u_zero_count.out_tag == u_gate.u_zero_count.out_tag) &&
        (u_gold.u_zero_count.out_count == u_gate.u_zero_count.out_count);
    same_counts = u_gold.zero_count_q == u_gate.zero_count_q;
    counts_unused = 1'b1;
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (u_gold.zero_count_q[index] != u_gate.zero_count_q[index]) begin
        if (u_gold.armed_q[index] || u_gold.pending_q[index] ||
            ((u_gold.packet_q == PKT_ACCEPT || u_gold.packet_q == PKT_OVERRUN) &&
             u_gold.packet_slot_q == SLOT_W'(index))) begin
          counts_unused = 1'b0;
        end
      end
    end
  end

  // START
  // Both copies power up in the same unknown state and see a first reset cycle.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
      assume (same_state && same_counts);
    end
  end

  // PROOF
  always_comb begin
    if (started_q) begin
      assert (same_state);
      assert (counts_unused);
      assert (tready_gold == tready_gate);
      assert (stat_gold == stat_gate);
      assert (rx_gold.done_valid == rx_gate.done_valid);
      assert (rx_gold.done_slot == rx_gate.done_slot);
      assert (rx_gold.done_status == rx_gate.done_status);
      assert (rx_gold.done_erased == rx_gate.done_erased);
      assert (rx_gold.owed == rx_gate.owed);
      assert (slot_gold.en == slot_gate.en);
      assert (slot_gold.we == slot_gate.we);
      assert (slot_gold.slot == slot_gate.slot);
      assert (slot_gold.planes == slot_gate.planes);
      assert (slot_gold.addr == slot_gate.addr);
      assert (slot_gold.wdata == slot_gate.wdata);
    end
  end

endmodule
