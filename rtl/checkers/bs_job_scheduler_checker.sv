// Handshakes, slot ownership and progress rules of bs_job_scheduler.
module bs_job_scheduler_checker
  import bs_pkg::*;
  import bs_defect_pkg::*;
  import bs_sched_pkg::*;
#(
    parameter int unsigned ORDER_LEVEL_W = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input slot_t                    slot          [NUM_SLOTS],
    input logic [ORDER_LEVEL_W-1:0] ready_level,
    input logic [ORDER_LEVEL_W-1:0] cpl_level,
    input logic [       SLOT_W-1:0] cpl_head,
    input logic [    NUM_SLOTS-1:0] drain_pending,

    input logic       req_valid,
    input logic       req_ready,
    input tid_t       req_tid,
    input key_t       req_key,
    input page_type_e req_page_type,
    input read_mode_e req_mode,
    input logic       req_accepted,  // the scheduler's record of the last cycle's acceptance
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
    input logic [NUM_SLOTS-1:0][(1 << GEN_W)-1:0] owed,

    input logic              start_valid,
    input logic              start_ready,
    input logic [SLOT_W-1:0] start_slot,
    input read_mode_e        start_mode,
    input page_type_e        start_page_type,
    input logic              start_use_mask,
    input logic [ITER_W-1:0] start_iter_limit,
    input logic              dec_done_valid,
    input logic [SLOT_W-1:0] dec_done_slot,
    input logic              dec_done_success,

    input logic              cmd_valid,
    input logic              cmd_ready,
    input drain_op_e         cmd_op,
    input logic [SLOT_W-1:0] cmd_slot,
    input cpl_t              cmd_cpl,
    input key_t              cmd_key,
    input logic              drain_done_valid,
    input logic [SLOT_W-1:0] drain_done_slot,
    input logic              drain_done_crc_ok,

    input logic                            lookup_valid,
    input logic                            lookup_ready,
    input key_t                            lookup_key,
    input logic                            lookup_prefetch,
    input tid_t                            lookup_tid,
    input logic                            result_valid,
    input tid_t                            result_tid,
    input mask_outcome_e                   result_outcome,
    input logic [NUM_SLOTS-1:0]            slot_live,
    input logic [NUM_SLOTS-1:0][GEN_W-1:0] slot_gen,

    input logic              learn_start_valid,
    input logic              learn_start_ready,
    input logic [SLOT_W-1:0] learn_start_slot,
    input key_t              learn_start_key,
    input page_type_e        learn_start_page_type,
    input read_mode_e        learn_start_mode,
    input logic              learn_done_valid,
    input logic [SLOT_W-1:0] learn_done_slot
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
  logic [NUM_SLOTS-1:0] in_held;
  logic [NUM_SLOTS-1:0] in_reading;
  logic [NUM_SLOTS-1:0] in_ready;
  logic [NUM_SLOTS-1:0] in_decoding;
  logic [NUM_SLOTS-1:0] in_drain_wait;
  logic [NUM_SLOTS-1:0] in_draining;
  logic [NUM_SLOTS-1:0] in_complete;
  logic [NUM_SLOTS-1:0] in_sent;  // packet ended, entry not yet pushed
  logic [NUM_SLOTS-1:0] in_use;
  logic [NUM_SLOTS-1:0] state_legal;

  always_comb begin
    for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
      in_held[index] = (slot[index].state == SLOT_SENSE_HELD);
      in_reading[index] = (slot[index].state == SLOT_READING);
      in_ready[index] = (slot[index].state == SLOT_READY);
      in_decoding[index] = (slot[index].state == SLOT_DECODING);
      in_drain_wait[index] = (slot[index].state == SLOT_DRAIN_WAIT);
      in_draining[index] = (slot[index].state == SLOT_DRAINING);
      in_complete[index] = (slot[index].state == SLOT_COMPLETE);
      in_sent[index] = slot[index].state inside {SLOT_LEARN_WAIT, SLOT_LEARNING, SLOT_COMPLETE};
      in_use[index] = (slot[index].state != SLOT_FREE);
      state_legal[index] = (32'(slot[index].state) <= 32'(SLOT_LEARNING));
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
  assert property (32'(cpl_level) == $countones(in_sent))
  else $error("completion order holds %0d, %0d packets sent", cpl_level, $countones(in_sent));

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

  // The receiver is armed in the cycle of acceptance and the table follows a cycle later.
  logic [NUM_SLOTS-1:0] accepted_slot;

  assign accepted_slot = req_accepted ? NUM_SLOTS'(1) << req_tid.slot : '0;

  armed_matches_table :
  assert property (armed_q == (in_reading | accepted_slot))
  else $error("armed slots %b, reading slots %b", armed_q, in_reading);

  // GENERATIONS
  // A slot's request never repeats its last generation, and it passes over only generations that
  // were owed at some time since the last request of the slot was accepted. Its own generation is
  // never owed while it is offered.
  localparam int unsigned GEN_COUNT = 1 << GEN_W;

  logic [NUM_SLOTS-1:0][GEN_COUNT-1:0] owed_seen_q;
  logic [GEN_COUNT-1:0] arm_seen;
  logic [GEN_COUNT-1:0] arm_passed;  // generations after the last one and before the arm's

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
      if (!rst_n || (arm_valid && arm_slot == SLOT_W'(index))) begin
        owed_seen_q[index] <= '0;
      end else begin
        owed_seen_q[index] <= owed_seen_q[index] | owed[index];
      end
    end
  end

  always_comb begin
    logic [GEN_W-1:0] last;
    logic [GEN_W-1:0] distance;
    last = '0;
    arm_seen = '0;
    for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
      if (arm_slot == SLOT_W'(index)) begin
        arm_seen = owed_seen_q[index] | owed[index];
        last = last_gen_q[index];
      end
    end
    for (int unsigned gen = 0; gen < GEN_COUNT; gen++) begin
      distance = GEN_W'(gen) - last;
      arm_passed[gen] = distance != '0 && distance < GEN_W'(arm_gen - last);
    end
  end

  generation_steps :
  assert property (arm_valid |-> arm_gen != last_gen_q[arm_slot] && (arm_passed & ~arm_seen) == '0)
  else $error("slot %0d armed with generation %0d", arm_slot, arm_gen);

  request_not_owed :
  assert property (req_valid |-> 32'(req_tid.slot) < NUM_SLOTS && !owed[req_tid.slot][req_tid.gen])
  else $error("sense request with identifier 0x%02h, whose packet is still owed", req_tid);

  // SENSE REQUEST REGISTER
  // Exactly one slot is held from the load of its request to the cycle after its acceptance, so
  // a request is neither lost nor sent twice.

  // Reset clears the record, so an acceptance in the last cycle of a reset is not recorded.
  accept_recorded :
  assert property (req_accepted == $past(rst_n && req_valid && req_ready))
  else $error("acceptance record disagrees with the sense handshake");

  request_gap_after_accept :
  assert property (req_accepted |-> !req_valid)
  else $error("sense request offered in the cycle after an acceptance");

  accepted_slot_held :
  assert property (req_accepted |-> in_held[req_tid.slot] && armed_q[req_tid.slot])
  else $error("accepted slot %0d is not held and armed", req_tid.slot);

  accepted_slot_reads :
  assert property (req_accepted |=> in_reading[$past(req_tid.slot)])
  else $error("accepted slot %0d did not start reading", $past(req_tid.slot));

  request_of_held_slot :
  assert property (req_valid |-> in_held[req_tid.slot] && !armed_q[req_tid.slot] &&
      req_tid.gen == slot[req_tid.slot].gen)
  else $error("sense request for slot %0d, which is not held", req_tid.slot);

  one_held_slot :
  assert property ($countones(in_held) <= 1 && (in_held != '0) == (req_valid || req_accepted))
  else $error("held slots %b with the request register %b", in_held, {req_valid, req_accepted});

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

  // DEFECT LOOKUPS
  // A mask is used only after a MASK_BUILT result that arrived while the slot's lookup was live
  // with the tagged generation. A new lookup or a new job forgets it.
  logic [$bits({lookup_key, lookup_prefetch, lookup_tid})-1:0] lookup;
  logic [NUM_SLOTS-1:0] live_q;
  logic [NUM_SLOTS-1:0] built_q;
  logic result_live;

  assign lookup = {lookup_key, lookup_prefetch, lookup_tid};
  assign result_live = result_valid && slot_live[result_tid.slot] &&
      (slot_gen[result_tid.slot] == result_tid.gen);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q  <= '0;
      built_q <= '0;
    end else begin
      live_q <= slot_live;
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        if ((slot_live[index] && !live_q[index]) || !in_use[index]) begin
          built_q[index] <= 1'b0;
        end
      end
      if (result_live && (result_outcome == MASK_BUILT)) begin
        built_q[result_tid.slot] <= 1'b1;
      end
    end
  end

  // A lookup is outstanding from its acceptance until its result, or until a cycle after its
  // acceptance in which its slot is not live, when the cache drops it. A lookup left on the port
  // by a job that has ended is taken with its slot not live, and the slot must stay so for the
  // next cycle, or the next job's lookup finds it still outstanding.
  logic [NUM_SLOTS-1:0] owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q & slot_live;
      if (result_valid) begin
        owed_q[result_tid.slot] <= 1'b0;
      end
      if (lookup_valid && lookup_ready && !lookup_prefetch) begin
        owed_q[lookup_tid.slot] <= 1'b1;
      end
    end
  end

  one_lookup_per_slot :
  assert property (lookup_valid && lookup_ready && !lookup_prefetch |-> !owed_q[lookup_tid.slot])
  else $error("second lookup of slot %0d before the result of the first", lookup_tid.slot);

  result_of_live_lookup :
  assert property (result_valid |-> owed_q[result_tid.slot])
  else $error("defect result for slot %0d without a live lookup", result_tid.slot);

  lookup_held :
  assert property (lookup_valid && !lookup_ready |=> lookup_valid && $stable(lookup))
  else $error("defect lookup changed before it was accepted");

  lookup_slot_in_range :
  assert property (lookup_valid |-> 32'(lookup_tid.slot) < NUM_SLOTS)
  else $error("defect lookup for slot %0d", lookup_tid.slot);

  live_only_in_use :
  assert property ((slot_live & ~in_use) == '0)
  else $error("lookup live %b for a free slot", slot_live);

  for (genvar index = 0; index < NUM_SLOTS; index++) begin : g_generation
    generation_matches :
    assert property (slot_gen[index] == slot[index].gen)
    else $error("slot_gen of slot %0d disagrees with the slot table", index);
  end

  // The lookup of a live slot carries the generation of the request it was loaded with.
  lookup_of_issued_generation :
  assert property (lookup_valid && !lookup_prefetch && 32'(lookup_tid.slot) < NUM_SLOTS &&
      slot_live[lookup_tid.slot] |->
      lookup_tid.gen == slot[lookup_tid.slot].gen)
  else $error("lookup of slot %0d with generation %0d", lookup_tid.slot, lookup_tid.gen);

  mask_result_clears_live :
  assert property (result_live |=> !slot_live[$past(result_tid.slot)])
  else $error("slot %0d still live after its result", $past(result_tid.slot));

  mask_dispatch_after_built :
  assert property (start_valid && start_use_mask |-> built_q[start_slot])
  else $error("slot %0d dispatched with the mask but no MASK_BUILT result", start_slot);

  mask_only_at_mask_step :
  assert property (start_valid && start_use_mask |->
      slot[start_slot].step == STEP_MASK && start_mode == READ_SOFT3)
  else $error("slot %0d dispatched with the mask at step %0d", start_slot, slot[start_slot].step);

  // Without a mask the mask step decodes only planes that have not failed unmasked.
  unmasked_mask_step_from_start :
  assert property (start_valid && !start_use_mask && slot[start_slot].step == STEP_MASK |->
      slot[start_slot].job.first_step == STEP_MASK && !built_q[start_slot])
  else $error("slot %0d repeats an unmasked 3-bit decode", start_slot);

  // LEARNER HAND-OFF
  // A job owes one learner run after its data packet when learning is on and two reads ended.
  // The run must follow a successful decode whose CRC check passed.
  logic [READ_COUNT_W-1:0] reads_q [NUM_SLOTS];
  drain_op_e drain_op_q [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] decode_ok_q;
  logic [NUM_SLOTS-1:0] crc_ok_q;
  logic [NUM_SLOTS-1:0] learn_owed_q;
  logic learn_running_q;
  logic [SLOT_W-1:0] learn_slot_q;
  logic learn_start;

  assign learn_start = learn_start_valid && learn_start_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_ok_q <= '0;
      crc_ok_q <= '0;
      learn_owed_q <= '0;
      learn_running_q <= 1'b0;
      learn_slot_q <= '0;
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        reads_q[index] <= '0;
        drain_op_q[index] <= DRAIN_CRC_CHECK;
      end
    end else begin
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        if (!in_use[index]) begin
          reads_q[index] <= '0;
          crc_ok_q[index] <= 1'b0;
          decode_ok_q[index] <= 1'b0;
        end
      end
      if (rx_done_valid && (reads_q[rx_done_slot] != LEARN_MIN_READS)) begin
        reads_q[rx_done_slot] <= reads_q[rx_done_slot] + 1'b1;
      end
      if (start_valid && start_ready) begin
        decode_ok_q[start_slot] <= 1'b0;
        crc_ok_q[start_slot] <= 1'b0;
      end
      if (dec_done_valid) begin
        decode_ok_q[dec_done_slot] <= dec_done_success;
      end
      if (cmd_valid && cmd_ready) begin
        drain_op_q[cmd_slot] <= cmd_op;
      end
      if (drain_done_valid && (drain_op_q[drain_done_slot] == DRAIN_CRC_CHECK)) begin
        crc_ok_q[drain_done_slot] <= drain_done_crc_ok;
      end
      if (drain_done_valid && (drain_op_q[drain_done_slot] == DRAIN_SEND_DATA) &&
          slot[drain_done_slot].job.learn && (reads_q[drain_done_slot] >= LEARN_MIN_READS)) begin
        learn_owed_q[drain_done_slot] <= 1'b1;
      end
      if (learn_start) begin
        learn_owed_q[learn_start_slot] <= 1'b0;
        learn_running_q <= 1'b1;
        learn_slot_q <= learn_start_slot;
      end else if (learn_done_valid) begin
        learn_running_q <= 1'b0;
      end
    end
  end

  logic [$bits(
{learn_start_slot, learn_start_key, learn_start_page_type, learn_start_mode}
)-1:0] learn_request;

  assign learn_request = {
    learn_start_slot, learn_start_key, learn_start_page_type, learn_start_mode
  };

  learn_start_held :
  assert property (learn_start_valid && !learn_start_ready |=> learn_start_valid && $stable(
      learn_request
  ))
  else $error("learner start changed before it was accepted");

  learn_start_owed :
  assert property (learn_start |-> learn_owed_q[learn_start_slot])
  else $error("learner started for slot %0d, which owes no run", learn_start_slot);

  learn_start_after_success :
  assert property (learn_start |-> decode_ok_q[learn_start_slot] && crc_ok_q[learn_start_slot])
  else $error("learner started for slot %0d without a clean decode", learn_start_slot);

  learn_start_of_job :
  assert property (learn_start |->
      learn_start_key == slot[learn_start_slot].job.key &&
      learn_start_page_type == slot[learn_start_slot].job.page_type &&
      learn_start_mode == slot[learn_start_slot].read_mode)
  else $error("learner start for slot %0d carries another job's fields", learn_start_slot);

  learn_one_run :
  assert property (learn_start_valid |-> !learn_running_q)
  else $error("learner start offered while a run is in progress");

  learn_done_of_run :
  assert property (learn_done_valid |-> learn_running_q && learn_done_slot == learn_slot_q)
  else $error("learner done for slot %0d without its run", learn_done_slot);

  // A job that owes a run reaches its completion entry only through the learner.
  for (genvar index = 0; index < NUM_SLOTS; index++) begin : g_learn
    learn_before_completion :
    assert property (in_complete[index] || !in_use[index] |->
        !learn_owed_q[index] && !(learn_running_q && learn_slot_q == SLOT_W'(index)))
    else $error("slot %0d completes before its learner run", index);
  end

  // COMPLETION ORDER
  // Completion entries leave in the order the output packets ended, the learner's run included.
  // A slot whose packet has ended ranks behind every slot whose packet ended earlier and whose
  // entry has not been popped. The two assertions are single expressions, as the formal harness
  // states them.
  logic [NUM_SLOTS-1:0] in_after_packet;
  logic [NUM_SLOTS-1:0] ended_q;
  logic [   SLOT_W-1:0] end_rank_q      [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] popped;
  logic [NUM_SLOTS-1:0] ended_staying;
  logic                 packet_end;
  logic                 checking;

  assign packet_end = drain_done_valid && (drain_op_q[drain_done_slot] != DRAIN_CRC_CHECK);
  assign checking = rst_n && out_of_reset_q;

  always_comb begin
    popped = '0;
    if (cpl_valid && cpl_ready) begin
      popped[cpl_head] = 1'b1;
    end
    ended_staying = ended_q & ~popped;
    for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
      in_after_packet[index] = (slot[index].state == SLOT_LEARN_WAIT) ||
          (slot[index].state == SLOT_LEARNING) ||
          (slot[index].state == SLOT_COMPLETE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_q <= '0;
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        end_rank_q[index] <= '0;
      end
    end else begin
      ended_q <= ended_staying;
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        for (int unsigned other = 0; other < NUM_SLOTS; other++) begin
          if (ended_staying[index] && popped[other] && (end_rank_q[other] < end_rank_q[index]))
          begin
            end_rank_q[index] <= end_rank_q[index] - 1'b1;
          end
        end
      end
      if (packet_end) begin
        ended_q[drain_done_slot] <= 1'b1;
        end_rank_q[drain_done_slot] <= SLOT_W'($countones(ended_staying));
      end
    end
  end

  completion_of_packet :
  assert property (@(posedge clk) disable iff (!checking) ended_q == in_after_packet)
  else $error("slots %b after their packets, %b expected", in_after_packet, ended_q);

  completion_in_packet_order :
  assert property (@(posedge clk) disable iff (!checking)
      !cpl_valid || (ended_q[cpl_head] && end_rank_q[cpl_head] == '0))
  else $error("completion of slot %0d offered out of packet order", cpl_head);

  // PROGRESS
  decoder_never_waits :
  assert property ((in_ready != '0) |-> start_valid)
  else $error("a slot is ready but nothing is offered to the decoder");

  formatter_never_waits :
  assert property ((in_drain_wait != '0) |-> cmd_valid)
  else $error("a slot waits for the formatter but no command is offered");

  // Only the slot of the oldest packet still owed may be waiting with no entry offered.
  for (genvar index = 0; index < NUM_SLOTS; index++) begin : g_completion_offered
    completion_offered :
    assert property (in_complete[index] && ended_q[index] && end_rank_q[index] == '0 |-> cpl_valid)
    else $error("slot %0d waits to complete but no entry is offered", index);
  end

endmodule
