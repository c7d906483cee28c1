// Handshakes, slot ownership and progress rules of bs_job_scheduler.
module bs_job_scheduler_checker
  import bs_pkg::*;
  import bs_sched_pkg::*;
#(
    parameter int unsigned ORDER_LEVEL_W = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input slot_t                    slot          [NUM_SLOTS],
    input logic [ORDER_LEVEL_W-1:0] ready_level,
    input logic [ORDER_LEVEL_W-1:0] cpl_level,
    input logic [    NUM_SLOTS-1:0] drain_pending,

    input logic       req_valid,
    input logic       req_ready,
    input tid_t       req_tid,
    input key_t       req_key,
    input page_type_e req_page_type,
    input read_mode_e req_mode,
    input logic       flush_req,
    input logic       flush_ack,

    input logic job_valid,
    input logic job_ready,
    input logic cpl_valid,
    input logic cpl_ready,
    input cpl_t cpl,
    input logic slots_busy,
    input logic sense_flushed,

    input logic              arm_valid,
    input logic [SLOT_W-1:0] arm_slot,
    input logic [ GEN_W-1:0] arm_gen,
    input logic              rx_done_valid,
    input logic [SLOT_W-1:0] rx_done_slot,

    input logic              start_valid,
    input logic              start_ready,
    input logic [SLOT_W-1:0] start_slot,
    input read_mode_e        start_mode,
    input page_type_e        start_page_type,
    input logic              start_use_mask,
    input logic [ITER_W-1:0] start_iter_limit,
    input logic              dec_done_valid,
    input logic [SLOT_W-1:0] dec_done_slot,

    input logic              cmd_valid,
    input logic              cmd_ready,
    input drain_op_e         cmd_op,
    input logic [SLOT_W-1:0] cmd_slot,
    input cpl_t              cmd_cpl,
    input key_t              cmd_key,
    input logic              drain_done_valid,
    input logic [SLOT_W-1:0] drain_done_slot
);

  // A testbench may move the reset on the clock edge, so checks also wait for the first edge on
  // which the reset was already high.
  logic out_of_reset_q;

  always_ff @(posedge clk) begin
    out_of_reset_q <= rst_n;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || !out_of_reset_q);

  // SLOT VIEW
  logic [NUM_SLOTS-1:0] in_reading;
  logic [NUM_SLOTS-1:0] in_ready;
  logic [NUM_SLOTS-1:0] in_decoding;
  logic [NUM_SLOTS-1:0] in_drain_wait;
  logic [NUM_SLOTS-1:0] in_draining;
  logic [NUM_SLOTS-1:0] in_complete;
  logic [NUM_SLOTS-1:0] in_use;
  logic [NUM_SLOTS-1:0] state_legal;

  always_comb begin
    for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
      in_reading[index] = (slot[index].state == SLOT_READING);
      in_ready[index] = (slot[index].state == SLOT_READY);
      in_decoding[index] = (slot[index].state == SLOT_DECODING);
      in_drain_wait[index] = (slot[index].state == SLOT_DRAIN_WAIT);
      in_draining[index] = (slot[index].state == SLOT_DRAINING);
      in_complete[index] = (slot[index].state == SLOT_COMPLETE);
      in_use[index] = (slot[index].state != SLOT_FREE);
      state_legal[index] = (32'(slot[index].state) <= 32'(SLOT_COMPLETE));
    end
  end

  slot_states_legal :
  assert property (state_legal == '1)
  else $error("slot in an undefined state");

  slots_busy_matches :
  assert property (slots_busy == (in_use != '0))
  else $error("slots_busy disagrees with the slot table");

  ready_queue_matches :
  assert property (32'(ready_level) == $countones(in_ready))
  else $error("ready queue holds %0d, %0d slots ready", ready_level, $countones(in_ready));

  completion_queue_matches :
  assert property (32'(cpl_level) == $countones(in_complete))
  else $error("completion order holds %0d, %0d slots complete", cpl_level, $countones(in_complete));

  drain_requests_match :
  assert property (drain_pending == in_drain_wait)
  else $error("drain requests %b, slots waiting %b", drain_pending, in_drain_wait);

  // RESET FLUSH
  no_request_before_flush :
  assert property (req_valid |-> sense_flushed)
  else $error("sense request before the reset flush ended");

  no_take_before_flush :
  assert property (job_valid && job_ready |-> sense_flushed)
  else $error("job taken before the reset flush ended");

  flush_held_until_ack :
  assert property (flush_req && !flush_ack |=> flush_req)
  else $error("flush request dropped without acknowledge");

  flush_ends_after_ack :
  assert property (flush_req && flush_ack |=> !flush_req)
  else $error("flush request held after acknowledge");

  flush_never_returns :
  assert property (!flush_req |=> !flush_req)
  else $error("flush request raised again without reset");

  flushed_matches_request :
  assert property (sense_flushed == !flush_req)
  else $error("sense_flushed disagrees with the flush request");

  // HANDSHAKES
  logic [$bits({req_tid, req_key, req_page_type, req_mode})-1:0] request;
  logic [$bits({start_slot, start_mode, start_page_type, start_use_mask, start_iter_limit})-1:0]
      dispatch;
  logic [$bits({cmd_op, cmd_slot, cmd_cpl, cmd_key})-1:0] command;

  assign request  = {req_tid, req_key, req_page_type, req_mode};
  assign dispatch = {start_slot, start_mode, start_page_type, start_use_mask, start_iter_limit};
  assign command  = {cmd_op, cmd_slot, cmd_cpl, cmd_key};

  sense_request_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(request))
  else $error("sense request changed before it was accepted");

  dispatch_held :
  assert property (start_valid && !start_ready |=> start_valid && $stable(dispatch))
  else $error("decoder dispatch changed before it was accepted");

  drain_command_held :
  assert property (cmd_valid && !cmd_ready |=> cmd_valid && $stable(command))
  else $error("drain command changed before it was accepted");

  completion_held :
  assert property (cpl_valid && !cpl_ready |=> cpl_valid && $stable(cpl))
  else $error("completion entry changed before it was pushed");

  // OWNERSHIP
  // Each slot has at most one read, one decode and one drain command outstanding, and the slot
  // table is in the matching state for exactly as long.
  logic [NUM_SLOTS-1:0] armed_q;
  logic [NUM_SLOTS-1:0] decoding_q;
  logic [NUM_SLOTS-1:0] draining_q;
  logic [GEN_W-1:0] last_gen_q [NUM_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q    <= '0;
      decoding_q <= '0;
      draining_q <= '0;
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        last_gen_q[index] <= '0;
      end
    end else begin
      if (rx_done_valid) begin
        armed_q[rx_done_slot] <= 1'b0;
      end
      if (arm_valid) begin
        armed_q[arm_slot] <= 1'b1;
        last_gen_q[arm_slot] <= arm_gen;
      end
      if (dec_done_valid) begin
        decoding_q[dec_done_slot] <= 1'b0;
      end
      if (start_valid && start_ready) begin
        decoding_q[start_slot] <= 1'b1;
      end
      if (drain_done_valid) begin
        draining_q[drain_done_slot] <= 1'b0;
      end
      if (cmd_valid && cmd_ready) begin
        draining_q[cmd_slot] <= 1'b1;
      end
    end
  end

  arm_slot_in_range :
  assert property (arm_valid |-> 32'(arm_slot) < NUM_SLOTS)
  else $error("receiver armed for slot %0d", arm_slot);

  arm_only_when_idle :
  assert property (arm_valid |-> !armed_q[arm_slot])
  else $error("slot %0d armed twice", arm_slot);

  generation_steps :
  assert property (arm_valid |-> arm_gen == GEN_W'(last_gen_q[arm_slot] + 1'b1))
  else $error("slot %0d armed with generation %0d", arm_slot, arm_gen);

  read_end_when_armed :
  assert property (rx_done_valid |-> armed_q[rx_done_slot])
  else $error("read end for slot %0d, which is not armed", rx_done_slot);

  one_decode_per_slot :
  assert property (start_valid && start_ready |-> !decoding_q[start_slot])
  else $error("slot %0d dispatched while its decode runs", start_slot);

  one_done_per_dispatch :
  assert property (dec_done_valid |-> decoding_q[dec_done_slot])
  else $error("decoder done for slot %0d without a dispatch", dec_done_slot);

  one_drain_per_slot :
  assert property (cmd_valid && cmd_ready |-> !draining_q[cmd_slot])
  else $error("slot %0d sent to the formatter twice", cmd_slot);

  drain_done_when_sent :
  assert property (drain_done_valid |-> draining_q[drain_done_slot])
  else $error("formatter done for slot %0d without a command", drain_done_slot);

  armed_matches_table :
  assert property (armed_q == in_reading)
  else $error("armed slots %b, reading slots %b", armed_q, in_reading);

  decoding_matches_table :
  assert property (decoding_q == in_decoding)
  else $error("decoding slots %b, table shows %b", decoding_q, in_decoding);

  draining_matches_table :
  assert property (draining_q == in_draining)
  else $error("draining slots %b, table shows %b", draining_q, in_draining);

  dispatch_of_ready_slot :
  assert property (start_valid |-> in_ready[start_slot])
  else $error("slot %0d offered to the decoder but not ready", start_slot);

  drain_of_waiting_slot :
  assert property (cmd_valid |-> in_drain_wait[cmd_slot])
  else $error("slot %0d offered to the formatter but not waiting", cmd_slot);

  // PROGRESS
  decoder_never_waits :
  assert property ((in_ready != '0) |-> start_valid)
  else $error("a slot is ready but nothing is offered to the decoder");

  formatter_never_waits :
  assert property ((in_drain_wait != '0) |-> cmd_valid)
  else $error("a slot waits for the formatter but no command is offered");

  completion_offered :
  assert property ((in_complete != '0) |-> cpl_valid)
  else $error("a slot waits to complete but no entry is offered");

endmodule
