// Stream, arming and slot port rules of the sense receiver.
module bs_sense_rx_checker
  import bs_pkg::*;
#(
    parameter int unsigned OLD_COUNT_W = 2
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  s_tvalid,
    input logic                                  s_tready,
    input logic [     BEAT_W-1:0]                s_tdata,
    input logic                                  s_tlast,
    input logic [      TID_W-1:0]                s_tid,
    input logic                                  arm_valid,
    input logic [     SLOT_W-1:0]                arm_slot,
    input logic [      GEN_W-1:0]                arm_gen,
    input logic [            1:0]                arm_mode,
    input logic                                  done_valid,
    input logic [     SLOT_W-1:0]                done_slot,
    input logic [            3:0]                done_status,
    input logic                                  done_erased,
    input logic                                  slot_en,
    input logic                                  slot_we,
    input logic [     SLOT_W-1:0]                slot_slot,
    input logic [ NUM_PLANES-1:0]                slot_planes,
    input logic [  NUM_SLOTS-1:0]                armed,
    input logic [  NUM_SLOTS-1:0]                pending,
    input logic [  NUM_SLOTS-1:0][TIMEOUT_W-1:0] timer,
    input logic [  TIMEOUT_W-1:0]                timer_limit,
    input logic [  NUM_SLOTS-1:0]                timeout,
    input logic [  NUM_SLOTS-1:0][(1 << GEN_W)-1:0] owed,
    input logic                                  packet_start,  // first beat of an accepted packet
    input logic                                  first_drop,  // first beat of a dropped packet
    input tid_t                                  first_tid,
    input logic                                  dropping,     // packet state drops every beat
    input logic                                  in_advance,
    input logic                                  word_push,
    input logic                                  word_full,
    input logic                                  write_fire,
    input logic                                  read_fire,
    input logic [OLD_COUNT_W-1:0]                old_filled,
    input logic [OLD_COUNT_W-1:0]                old_reserved,
    input logic                                  old_pop
);

  localparam int unsigned REPORT_WATCHDOG = 64;
  localparam logic [NUM_PLANES-1:0] RECEIVER_PLANES = NUM_PLANES'(
      (1 << PLANE_H) | (1 << PLANE_S1) | (1 << PLANE_S2) | (1 << PLANE_D));

  // RESET
  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tready)
  else $error("sense stream ready while reset is low");

  // SOURCE HOLDS A STALLED BEAT
  logic                  stalled_q;
  logic [BEAT_W+TID_W:0] stalled_beat_q;

  always_ff @(posedge clk) begin
    stalled_q      <= rst_n && s_tvalid && !s_tready;
    stalled_beat_q <= {s_tdata, s_tlast, s_tid};
  end

  // Reset low in the sampled cycle excuses the change, because disable iff sees the current reset,
  // which a testbench may release in the same time step.
  source_holds_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      stalled_q |-> !rst_n || (s_tvalid && {s_tdata, s_tlast, s_tid} == stalled_beat_q))
  else $error("sense source changed a stalled beat");

  // DROPPED BEATS NEVER STALL
  drop_without_stall :
  assert property (@(posedge clk) disable iff (!rst_n) dropping |-> in_advance)
  else $error("sense stream stalled while dropping");

  // ARMING
  // The checker keeps its own view of which slots own a read, from arm to report.
  logic [NUM_SLOTS-1:0] owned_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      for (int index = 0; index < NUM_SLOTS; index++) begin
        if (arm_valid && arm_slot == SLOT_W'(index)) begin
          owned_q[index] <= 1'b1;
        end else if (done_valid && done_slot == SLOT_W'(index)) begin
          owned_q[index] <= 1'b0;
        end
      end
    end
  end

  arm_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_valid |-> 32'(arm_slot) < NUM_SLOTS && !owned_q[arm_slot] && !armed[arm_slot] &&
      !pending[arm_slot])
  else $error("slot %0d armed while it still owns a read", arm_slot);

  arm_mode_known :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid |-> arm_mode <= 2'(READ_SOFT3))
  else $error("arm with read mode %0d", arm_mode);

  // READ END
  report_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> 32'(done_slot) < NUM_SLOTS && owned_q[done_slot] && !armed[done_slot])
  else $error("read end reported for slot %0d, which owns no read", done_slot);

  report_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> done_status inside {4'(STATUS_OK), 4'(STATUS_TRUNCATED),
                                         4'(STATUS_OVERRUN), 4'(STATUS_TIMEOUT)})
  else $error("read end with status %0d", done_status);

  erased_only_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_erased |-> done_valid && done_status == 4'(STATUS_OK))
  else $error("erased flag on a read that did not end OK");

  // Every plane write of a read comes before its report, so the slot port never touches a slot
  // that has reported or was never armed.
  port_within_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_en |-> 32'(slot_slot) < NUM_SLOTS && owned_q[slot_slot] &&
      !(done_valid && done_slot == slot_slot))
  else $error("slot port access to slot %0d outside its read", slot_slot);

  port_planes :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_en |-> slot_planes != '0 && (slot_planes & ~RECEIVER_PLANES) == '0 &&
      (slot_we || slot_planes == NUM_PLANES'((1 << PLANE_H) | (1 << PLANE_D))))
  else $error("slot port planes %b", slot_planes);

  one_access_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_fire && read_fire))
  else $error("read and write of the slot port in one cycle");

  // TIMERS
  for (genvar index = 0; index < NUM_SLOTS; index++) begin : g_timer
    timer_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        armed[index] |-> timer[index] <= timer_limit)
    else $error("timer of slot %0d ran past its limit", index);
  end

  // No read times out before SENSE_TIMEOUT cycles have passed since its arm, whatever the stream.
  for (genvar index = 0; index < NUM_SLOTS; index++) begin : g_arm_wait
    logic [TIMEOUT_W-1:0] since_arm_q;  // cycles after the arm cycle, saturating

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since_arm_q <= '1;
      end else if (arm_valid && arm_slot == SLOT_W'(index)) begin
        since_arm_q <= '0;
      end else if (since_arm_q != '1) begin
        since_arm_q <= since_arm_q + 1'b1;
      end
    end

    no_early_timeout :
    assert property (@(posedge clk) disable iff (!rst_n)
        timeout[index] |-> since_arm_q > timer_limit)
    else $error("slot %0d timed out %0d cycles after its arm", index, $sampled(since_arm_q));
  end

  // A read whose stream stalls ends within its timeout. The count starts again at the arm and at
  // every handshake of a beat that carries the read's identifier, and it is kept apart from the
  // receiver's own timer. Cycles in which the receiver holds a beat back are not counted, because
  // the timer restarts only when a beat is taken from the input register. The taken beat and the
  // timer's last count give the margin.
  localparam int unsigned STALL_MARGIN = 2;

  for (genvar index = 0; index < NUM_SLOTS; index++) begin : g_stall
    logic [    GEN_W-1:0] gen_q;
    logic [TIMEOUT_W-1:0] idle_q;  // saturating
    logic                 own_beat;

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
    end

    stalled_read_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        !armed[index] || 32'(idle_q) <= 32'(timer_limit) + STALL_MARGIN)
    else $error("read of slot %0d still armed %0d cycles after its last beat", index, idle_q);
  end

  // OWED IDENTIFIERS
  // The identifier of a read that times out before its packet has started is owed until the first
  // beat of that packet, which is dropped. Nothing else sets or clears an owed bit.
  localparam int unsigned GEN_COUNT = 1 << GEN_W;

  logic [NUM_SLOTS-1:0]                started_q;  // packet of the armed read has started
  logic [NUM_SLOTS-1:0][    GEN_W-1:0] armed_gen_q;
  logic [NUM_SLOTS-1:0][GEN_COUNT-1:0] owed_before_q;
  logic [NUM_SLOTS-1:0][GEN_COUNT-1:0] owed_due_q;  // bit set by a timeout in the last cycle
  logic [NUM_SLOTS-1:0][GEN_COUNT-1:0] paid_q;  // bit cleared by a first beat in the last cycle

  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (arm_valid && arm_slot == SLOT_W'(index)) begin
        armed_gen_q[index] <= arm_gen;
      end
      if (!rst_n) begin
        started_q[index]     <= 1'b0;
        owed_before_q[index] <= '0;
        owed_due_q[index]    <= '0;
        paid_q[index]        <= '0;
      end else begin
        if (arm_valid && arm_slot == SLOT_W'(index)) begin
          started_q[index] <= 1'b0;
        end else if (packet_start && first_tid.slot == SLOT_W'(index)) begin
          started_q[index] <= 1'b1;
        end
        owed_before_q[index] <= owed[index];
        owed_due_q[index] <= (timeout[index] && !started_q[index]) ?
            GEN_COUNT'(1) << armed_gen_q[index] : '0;
        paid_q[index] <= (first_drop && first_tid.slot == SLOT_W'(index)) ?
            GEN_COUNT'(1) << first_tid.gen : '0;
      end
    end
  end

  for (genvar index = 0; index < NUM_SLOTS; index++) begin : g_owed
    owed_set_by_timeout :
    assert property (@(posedge clk) disable iff (!rst_n)
        (owed[index] & ~owed_before_q[index]) == (owed_due_q[index] & ~owed_before_q[index]))
    else $error("owed bits of slot %0d set to %h", index, owed[index]);

    owed_cleared_by_first_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        (owed_before_q[index] & ~owed[index]) == (paid_q[index] & owed_before_q[index]))
    else $error("owed bits of slot %0d cleared to %h", index, owed[index]);
  end

  owed_packet_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_start |-> 32'(first_tid.slot) < NUM_SLOTS && !owed[first_tid.slot][first_tid.gen])
  else $error("packet 0x%02h accepted while its identifier is owed", first_tid);

  // QUEUES
  word_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) word_push && word_full |-> write_fire)
  else $error("word pushed into a full queue");

  old_words_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) old_filled <= old_reserved)
  else $error("prefetch buffer counts %0d filled of %0d reserved", old_filled, old_reserved);

  old_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) old_pop |-> old_filled != '0)
  else $error("old word used before it arrived");

  // PROGRESS
  // A read that has ended is reported within a few cycles, whatever the stream does.
  for (genvar index = 0; index < NUM_SLOTS; index++) begin : g_progress
    logic [$clog2(REPORT_WATCHDOG+1)-1:0] waiting_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !pending[index]) begin
        waiting_q <= '0;
      end else if (32'(waiting_q) < REPORT_WATCHDOG) begin
        waiting_q <= waiting_q + 1'b1;
      end
    end

    report_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(waiting_q) < REPORT_WATCHDOG)
    else $error("end of the read of slot %0d not reported", index);
  end

endmodule
