// Formal harness of the sense receiver's timeouts, with a free stream and slot buffer.
module bs_sense_rx_formal
  import bs_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input cfg_t                                 cfg,
    input logic                                 s_tvalid,
    input logic [BEAT_W-1:0]                    s_tdata,
    input logic                                 s_tlast,
    input logic [ TID_W-1:0]                    s_tid,
    input logic                                 arm_valid,
    input logic [SLOT_W-1:0]                    arm_slot,
    input logic [ GEN_W-1:0]                    arm_gen,
    input read_mode_e                           arm_mode,
    input logic                                 arm_first,
    input logic [NUM_PLANES-1:0][Z-1:0]         rdata,
    input tid_t                                 watch
);

  localparam int unsigned STALL_MARGIN = 1;  // one less than the checker allows
  localparam int unsigned TIMEOUT_MAX = 3;  // largest SENSE_TIMEOUT tried
  localparam int unsigned REPORT_LIMIT = 8;  // the checker's watchdog allows 64

  // DESIGN
  bs_rx_if rx ();
  bs_slot_if slot ();

  logic                 s_tready;
  logic [NUM_STATS-1:0] stat_event;

  assign rx.arm_valid = arm_valid;
  assign rx.arm_slot  = arm_slot;
  assign rx.arm_gen   = arm_gen;
  assign rx.arm_mode  = arm_mode;
  assign rx.arm_first = arm_first;
  assign slot.rdata   = rdata;

  bs_sense_rx u_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .s_tvalid  (s_tvalid),
      .s_tready  (s_tready),
      .s_tdata   (s_tdata),
      .s_tlast   (s_tlast),
      .s_tid     (s_tid),
      .rx        (rx),
      .slot      (slot),
      .stat_event(stat_event)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // ENVIRONMENT
  // The configuration is locked while jobs run and SENSE_TIMEOUT is small. The scheduler arms
  // only a slot that owns no read from its arm to its report (arm_free_slot), never with an owed
  // identifier (request_not_owed), and the source holds a stalled beat (source_holds_beat). The channel controller answers a request at the earliest
  // in the cycle after its acceptance, and a packet keeps one TID up to its TLAST.
  cfg_t                  cfg_q;
  logic                  inside_q;
  logic [   TID_W-1:0]   packet_tid_q;
  logic                  stalled_q;
  logic [BEAT_W+TID_W:0] stalled_beat_q;

  logic [NUM_SLOTS-1:0] owned_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      for (int index = 0; index < NUM_SLOTS; index++) begin
        if (arm_valid && arm_slot == SLOT_W'(index)) begin
          owned_q[index] <= 1'b1;
        end else if (rx.done_valid && rx.done_slot == SLOT_W'(index)) begin
          owned_q[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    cfg_q          <= cfg;
    stalled_q      <= rst_n && s_tvalid && !s_tready;
    stalled_beat_q <= {s_tdata, s_tlast, s_tid};
    if (!rst_n) begin
      inside_q <= 1'b0;
    end else if (s_tvalid && s_tready) begin
      inside_q     <= !s_tlast;
      packet_tid_q <= s_tid;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (cfg == cfg_q);
    end
    assume (cfg.sense_timeout != '0 && 32'(cfg.sense_timeout) <= TIMEOUT_MAX);
    assume (32'(arm_slot) < NUM_SLOTS);
    if (rst_n) begin
      assume (!arm_valid ||
              !(owned_q[arm_slot] || u_rx.armed_q[arm_slot] || u_rx.pending_q[arm_slot]));
      assume (!arm_valid || !u_rx.owed_q[arm_slot][arm_gen]);
      assume (!stalled_q || (s_tvalid && {s_tdata, s_tlast, s_tid} == stalled_beat_q));
      assume (!(arm_valid && s_tvalid && s_tid == {arm_slot, arm_gen}));
      assume (!(inside_q && s_tvalid) || s_tid == packet_tid_q);
    end
  end

  // PROPERTIES
  // Mirrors stalled_read_ends, timer_bounded and report_in_time of bs_sense_rx_checker, with the
  // same counters. The limit is taken from SENSE_TIMEOUT rather than from the receiver's limit
  // register, and the margin is one cycle tighter, so that a timer one cycle late fails here. The
  // report watchdog is cut from 64 to REPORT_LIMIT cycles, so that a lost report fails within the
  // bound.
  for (genvar index = 0; index < NUM_SLOTS; index++) begin : g_slot
    logic [GEN_W-1:0] gen_q;
    logic [TIMEOUT_W-1:0] idle_q;
    logic [3:0] waiting_q;
    logic own_beat;

    assign own_beat = s_tvalid && s_tready && s_tid == {SLOT_W'(index), gen_q};

    always_ff @(posedge clk) begin
      if (arm_valid && arm_slot == SLOT_W'(index)) begin
        gen_q <= arm_gen;
      end
      if (!rst_n || (arm_valid && arm_slot == SLOT_W'(index)) || own_beat) begin
        idle_q <= '0;
      end else if (s_tready && idle_q != '1) begin
        idle_q <= idle_q + 1'b1;
      end
      if (!rst_n || !u_rx.pending_q[index]) begin
        waiting_q <= '0;
      end else if (waiting_q != '1) begin
        waiting_q <= waiting_q + 1'b1;
      end
    end

    always_comb begin
      if (rst_n && started_q) begin
        assert (!u_rx.armed_q[index] ||
                32'(idle_q) + 1 <= 32'(cfg.sense_timeout) + STALL_MARGIN);  // stalled_read_ends
        assert (!u_rx.armed_q[index] ||
                u_rx.timer_q[index] <= u_rx.timer_limit_q);  // timer_bounded
        assert (32'(waiting_q) < REPORT_LIMIT);  // report_in_time
      end
    end
  end

  // OWED IDENTIFIERS
  // Mirrors owed_set_by_timeout, owed_cleared_by_first_beat and owed_packet_dropped for one
  // watched identifier, which is free and held for the whole run, so the proof covers every
  // identifier at the cost of one.
  tid_t                            watch_q;
  logic                            watch_owed;
  logic                            watch_owed_q;
  logic                            watch_due_q;  // set by a timeout in the last cycle
  logic                            watch_paid_q;  // cleared by a first beat in the last cycle
  logic [NUM_SLOTS-1:0]            begun_q;  // packet of the armed read has started
  logic [NUM_SLOTS-1:0][GEN_W-1:0] armed_gen_q;
  tid_t                            first_tid;

  assign first_tid  = u_rx.in_tid_q;
  assign watch_owed = u_rx.owed_q[watch.slot][watch.gen];

  always_ff @(posedge clk) begin
    watch_q <= watch;
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (arm_valid && arm_slot == SLOT_W'(index)) begin
        armed_gen_q[index] <= arm_gen;
      end
      if (!rst_n || (arm_valid && arm_slot == SLOT_W'(index))) begin
        begun_q[index] <= 1'b0;
      end else if (u_rx.packet_start && first_tid.slot == SLOT_W'(index)) begin
        begun_q[index] <= 1'b1;
      end
    end
    if (!rst_n) begin
      watch_owed_q <= 1'b0;
      watch_due_q  <= 1'b0;
      watch_paid_q <= 1'b0;
    end else begin
      watch_owed_q <= watch_owed;
      watch_due_q  <= u_rx.timeout[watch.slot] && !begun_q[watch.slot] &&
          armed_gen_q[watch.slot] == watch.gen;
      watch_paid_q <= u_rx.tid_drop && first_tid == watch;
    end
  end

  always_comb begin
    assume (32'(watch.slot) < NUM_SLOTS);
    if (started_q) begin
      assume (watch == watch_q);
    end
    if (rst_n && started_q) begin
      // owed_set_by_timeout, owed_cleared_by_first_beat
      assert (watch_owed == (watch_due_q || (watch_owed_q && !watch_paid_q)));
      // owed_packet_dropped
      assert (!(u_rx.packet_start && first_tid == watch) || !watch_owed);
    end
  end

endmodule
