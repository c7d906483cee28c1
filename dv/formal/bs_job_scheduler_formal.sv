// Formal harness of bs_job_scheduler with free units around it.
module bs_job_scheduler_formal
  import bs_pkg::*;
  import bs_defect_pkg::*;
  import bs_sched_pkg::*;
#(
    parameter int unsigned GROUP = 0  // property group, 0 ownership, 1 lookup, 2 order
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input logic job_valid,
    input job_t job_in,
    input logic cpl_ready,

    input logic req_ready,
    input logic flush_ack,

    input logic              rx_done_valid,
    input logic [SLOT_W-1:0] rx_done_slot,
    input status_e           rx_done_status,
    input logic              rx_done_erased,
    input logic [NUM_SLOTS-1:0][(1 << GEN_W)-1:0] owed,

    input logic              start_ready,
    input logic              dec_done_valid,
    input logic [SLOT_W-1:0] dec_done_slot,
    input logic              dec_done_success,
    input logic [ITER_W-1:0] dec_done_iterations,

    input logic              cmd_ready,
    input logic              drain_done_valid,
    input logic [SLOT_W-1:0] drain_done_slot,
    input logic              drain_done_crc_ok,

    input logic          lookup_ready,
    input logic          result_valid,
    input tid_t          result_tid,
    input mask_outcome_e result_outcome,

    input logic              learn_start_ready,
    input logic              learn_done_valid,
    input logic [SLOT_W-1:0] learn_done_slot,
    input logic              learn_done_learned
);

  // DESIGN
  bs_job_if job ();
  bs_sense_req_if sense_req ();
  bs_rx_if rx ();
  bs_dec_if dec ();
  bs_drain_if drain ();
  bs_defect_if defect ();
  bs_learn_job_if learn ();

  logic [NUM_STATS-1:0] stat_event;

  assign job.job_valid         = job_valid;
  assign job.job               = job_in;
  assign job.cpl_ready         = cpl_ready;
  assign sense_req.req_ready   = req_ready;
  assign sense_req.flush_ack   = flush_ack;
  assign rx.done_valid         = rx_done_valid;
  assign rx.done_slot          = rx_done_slot;
  assign rx.done_status        = rx_done_status;
  assign rx.done_erased        = rx_done_erased;
  assign rx.owed               = owed;
  assign dec.start_ready       = start_ready;
  assign dec.done_valid        = dec_done_valid;
  assign dec.done_slot         = dec_done_slot;
  assign dec.done_success      = dec_done_success;
  assign dec.done_iterations   = dec_done_iterations;
  assign drain.cmd_ready       = cmd_ready;
  assign drain.done_valid      = drain_done_valid;
  assign drain.done_slot       = drain_done_slot;
  assign drain.done_crc_ok     = drain_done_crc_ok;
  assign defect.lookup_ready   = lookup_ready;
  assign defect.result_valid   = result_valid;
  assign defect.result_tid     = result_tid;
  assign defect.result_outcome = result_outcome;
  assign learn.start_ready     = learn_start_ready;
  assign learn.done_valid      = learn_done_valid;
  assign learn.done_slot       = learn_done_slot;
  assign learn.done_learned    = learn_done_learned;

  bs_job_scheduler u_scheduler (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .job       (job),
      .sense_req (sense_req),
      .rx        (rx),
      .dec       (dec),
      .drain     (drain),
      .defect    (defect),
      .learn     (learn),
      .stat_event(stat_event)
  );

  // RESET
  logic started_q = 1'b0;
  logic out_of_reset_q;
  logic flush_req_before_q = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    out_of_reset_q <= rst_n;
    flush_req_before_q <= sense_req.flush_req;
  end

  assign checking = rst_n && out_of_reset_q;

  // SLOT VIEW
  slot_t                slot         [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] in_reading;
  logic [NUM_SLOTS-1:0] in_ready;
  logic [NUM_SLOTS-1:0] in_decoding;
  logic [NUM_SLOTS-1:0] in_drain_wait;
  logic [NUM_SLOTS-1:0] in_draining;
  logic [NUM_SLOTS-1:0] in_complete;
  logic [NUM_SLOTS-1:0] in_use;
  logic [NUM_SLOTS-1:0] in_after_packet;  // packet sent, completion entry not yet taken

  always_comb begin
    for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
      slot[index] = u_scheduler.slot_q[index];
      in_reading[index] = (slot[index].state == SLOT_READING);
      in_ready[index] = (slot[index].state == SLOT_READY);
      in_decoding[index] = (slot[index].state == SLOT_DECODING);
      in_drain_wait[index] = (slot[index].state == SLOT_DRAIN_WAIT);
      in_draining[index] = (slot[index].state == SLOT_DRAINING);
      in_complete[index] = (slot[index].state == SLOT_COMPLETE);
      in_use[index] = (slot[index].state != SLOT_FREE);
      in_after_packet[index] = (slot[index].state == SLOT_LEARN_WAIT) ||
          (slot[index].state == SLOT_LEARNING) ||
          (slot[index].state == SLOT_COMPLETE);
    end
  end

  // OUTSTANDING WORK
  // The same trackers as the checker's OWNERSHIP and LEARNER HAND-OFF groups.
  logic [NUM_SLOTS-1:0] armed_q;
  logic [NUM_SLOTS-1:0] decoding_q;
  logic [NUM_SLOTS-1:0] draining_q;
  logic [    GEN_W-1:0] last_gen_q      [NUM_SLOTS];
  drain_op_e            drain_op_q      [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] decode_ok_q;
  logic [NUM_SLOTS-1:0] crc_ok_q;
  logic [NUM_SLOTS-1:0] learn_owed_q;
  logic [NUM_SLOTS-1:0] owed_q;
  logic                 learn_running_q;
  logic [   SLOT_W-1:0] learn_slot_q;
  logic                 dispatch;
  logic                 command;
  logic                 learn_start;
  logic                 packet_end;

  assign dispatch = dec.start_valid && start_ready;
  assign command = drain.cmd_valid && cmd_ready;
  assign learn_start = learn.start_valid && learn_start_ready;
  assign packet_end = drain_done_valid && (drain_op_q[drain_done_slot] != DRAIN_CRC_CHECK);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= '0;
      decoding_q <= '0;
      draining_q <= '0;
      decode_ok_q <= '0;
      crc_ok_q <= '0;
      learn_owed_q <= '0;
      owed_q <= '0;
      learn_running_q <= 1'b0;
      learn_slot_q <= '0;
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        last_gen_q[index] <= '0;
        drain_op_q[index] <= DRAIN_CRC_CHECK;
      end
    end else begin
      if (rx_done_valid) begin
        armed_q[rx_done_slot] <= 1'b0;
      end
      if (rx.arm_valid) begin
        armed_q[rx.arm_slot] <= 1'b1;
        last_gen_q[rx.arm_slot] <= rx.arm_gen;
      end
      if (dec_done_valid) begin
        decoding_q[dec_done_slot] <= 1'b0;
      end
      if (dispatch) begin
        decoding_q[dec.start_slot] <= 1'b1;
      end
      if (drain_done_valid) begin
        draining_q[drain_done_slot] <= 1'b0;
      end
      if (command) begin
        draining_q[drain.cmd_slot] <= 1'b1;
      end

      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        if (!in_use[index]) begin
          crc_ok_q[index] <= 1'b0;
          decode_ok_q[index] <= 1'b0;
        end
      end
      if (dispatch) begin
        decode_ok_q[dec.start_slot] <= 1'b0;
        crc_ok_q[dec.start_slot] <= 1'b0;
      end
      if (dec_done_valid) begin
        decode_ok_q[dec_done_slot] <= dec_done_success;
      end
      if (command) begin
        drain_op_q[drain.cmd_slot] <= drain.cmd_op;
      end
      if (drain_done_valid && (drain_op_q[drain_done_slot] == DRAIN_CRC_CHECK)) begin
        crc_ok_q[drain_done_slot] <= drain_done_crc_ok;
      end
      if (drain_done_valid && (drain_op_q[drain_done_slot] == DRAIN_SEND_DATA) &&
          slot[drain_done_slot].job.learn && (slot[drain_done_slot].reads >= LEARN_MIN_READS)) begin
        learn_owed_q[drain_done_slot] <= 1'b1;
      end
      if (learn_start) begin
        learn_owed_q[learn.start_slot] <= 1'b0;
        learn_running_q <= 1'b1;
        learn_slot_q <= learn.start_slot;
      end else if (learn_done_valid) begin
        learn_running_q <= 1'b0;
      end

      owed_q <= owed_q & defect.slot_live;
      if (result_valid) begin
        owed_q[result_tid.slot] <= 1'b0;
      end
      if (defect.lookup_valid && lookup_ready && !defect.lookup_prefetch) begin
        owed_q[defect.lookup_tid.slot] <= 1'b1;
      end
    end
  end

  // OWED IDENTIFIERS
  // The receiver sets an owed bit only for the generation of a slot's armed read, and clears it at
  // any time.
  localparam int unsigned GEN_COUNT = 1 << GEN_W;

  // Generations strictly after the first and before the second, in the order they are issued.
  function automatic logic [GEN_COUNT-1:0] between(logic [GEN_W-1:0] first, logic [GEN_W-1:0] last);
    logic [GEN_W-1:0] span;
    logic [GEN_W-1:0] distance;
    span = last - first;
    for (int unsigned gen = 0; gen < GEN_COUNT; gen++) begin
      distance = GEN_W'(gen) - first;
      between[gen] = distance != '0 && distance < span;
    end
  endfunction

  logic [NUM_SLOTS-1:0][GEN_COUNT-1:0] owed_before_q;
  logic [NUM_SLOTS-1:0][GEN_COUNT-1:0] owed_allowed_q;
  logic [NUM_SLOTS-1:0][GEN_COUNT-1:0] owed_seen_q;  // since the slot's last arm
  logic [GEN_COUNT-1:0] arm_passed;
  logic [GEN_COUNT-1:0] arm_seen;

  assign arm_passed = between(last_gen_q[rx.arm_slot], rx.arm_gen);
  assign arm_seen = owed_seen_q[rx.arm_slot] | owed[rx.arm_slot];

  always_ff @(posedge clk) begin
    owed_before_q <= owed;
    for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
      owed_allowed_q[index] <= armed_q[index] ? GEN_COUNT'(1) << last_gen_q[index] : '0;
      if (!rst_n || (rx.arm_valid && rx.arm_slot == SLOT_W'(index))) begin
        owed_seen_q[index] <= '0;
      end else begin
        owed_seen_q[index] <= owed_seen_q[index] | owed[index];
      end
    end
  end

  // PACKET ORDER
  // A slot whose packet has ended ranks behind every slot whose packet ended before it and whose
  // completion entry has not been taken yet.
  logic [NUM_SLOTS-1:0] ended_q;
  logic [   SLOT_W-1:0] end_rank_q[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] popped;
  logic [NUM_SLOTS-1:0] staying;

  always_comb begin
    popped = '0;
    if (job.cpl_valid && cpl_ready) begin
      popped[u_scheduler.cpl_head] = 1'b1;
    end
    staying = ended_q & ~popped;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_q <= '0;
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        end_rank_q[index] <= '0;
      end
    end else begin
      ended_q <= staying;
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        for (int unsigned other = 0; other < NUM_SLOTS; other++) begin
          if (staying[index] && popped[other] && (end_rank_q[other] < end_rank_q[index])) begin
            end_rank_q[index] <= end_rank_q[index] - 1'b1;
          end
        end
      end
      if (packet_end) begin
        ended_q[drain_done_slot] <= 1'b1;
        end_rank_q[drain_done_slot] <= SLOT_W'($countones(staying));
      end
    end
  end

  // ENVIRONMENT
  // Slot numbers from the units are in range. The units answer only for work they hold, as the checker's read_end_when_armed,
  // one_done_per_dispatch, drain_done_when_sent, learn_done_of_run and result_of_live_lookup
  // require. The generation of a result is left free, so a result tagged for another read of the
  // slot must be ignored.
  // Keys, tags and iteration counts only pass through, so they are held at zero to keep the
  // proof small.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (job_in.key == '0 && job_in.tag == '0 && dec_done_iterations == '0);
    assume (32'(rx_done_slot) < NUM_SLOTS);
    assume (32'(dec_done_slot) < NUM_SLOTS);
    assume (32'(drain_done_slot) < NUM_SLOTS);
    assume (32'(learn_done_slot) < NUM_SLOTS);
    assume (32'(result_tid.slot) < NUM_SLOTS);
    if (rst_n) begin
      assume (!rx_done_valid || armed_q[rx_done_slot]);
      // The receiver reports a read at the earliest three cycles after it is armed, so never in
      // the cycle after the acceptance, while the table still holds the request.
      assume (!(rx_done_valid && u_scheduler.req_accept_q &&
                rx_done_slot == sense_req.req_tid.slot));
      assume (!dec_done_valid || decoding_q[dec_done_slot]);
      assume (!drain_done_valid || draining_q[drain_done_slot]);
      assume (!learn_done_valid || (learn_running_q && learn_done_slot == learn_slot_q));
      assume (!result_valid || owed_q[result_tid.slot]);
      // The controller lowers the acknowledge in the cycle after it samples the request low. The
      // lookup group keeps it high only with the request, because with the extra cycle pdr took
      // 644 s on that group alone and had not decided it after 50 minutes beside the other proofs,
      // against about 90 s without it.
      assume (!flush_ack || sense_req.flush_req || (GROUP != 1 && flush_req_before_q));
    end
    if (!out_of_reset_q) begin
      assume (owed == '0);
    end else begin
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        assume ((owed[index] & ~owed_before_q[index] & ~owed_allowed_q[index]) == '0);
      end
    end
  end

  // PROPERTIES
  // Each names the concurrent assertion of bs_job_scheduler_checker that it mirrors. The groups
  // are proved apart, so that a counterexample to one leaves the others decided.
  always_comb begin
    if (checking && GROUP == 0) begin
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        assert (32'(slot[index].state) <= 32'(SLOT_LEARNING));  // slot_states_legal
        // learn_before_completion
        assert (!(in_complete[index] || !in_use[index]) ||
                (!learn_owed_q[index] && !(learn_running_q && learn_slot_q == SLOT_W'(index))));
      end
      assert (32'(u_scheduler.ready_level) == $countones(in_ready));  // ready_queue_matches
      assert (32'(u_scheduler.cpl_level) == $countones(
          in_after_packet
      ));  // completion_queue_matches
      assert (u_scheduler.drain_pending == in_drain_wait);  // drain_requests_match

      assert (!rx.arm_valid || !armed_q[rx.arm_slot]);  // arm_only_when_idle
      // generation_steps
      assert (!rx.arm_valid ||
              (rx.arm_gen != last_gen_q[rx.arm_slot] && (arm_passed & ~arm_seen) == '0));
      // request_not_owed
      assert (!sense_req.req_valid || (32'(sense_req.req_tid.slot) < NUM_SLOTS &&
                                       !owed[sense_req.req_tid.slot][sense_req.req_tid.gen]));
      assert (!dispatch || !decoding_q[dec.start_slot]);  // one_decode_per_slot
      assert (!command || !draining_q[drain.cmd_slot]);  // one_drain_per_slot
      // armed_matches_table
      assert (armed_q == (in_reading | (u_scheduler.req_accept_q ?
                                        NUM_SLOTS'(1) << sense_req.req_tid.slot : '0)));
      assert (decoding_q == in_decoding);  // decoding_matches_table
      assert (draining_q == in_draining);  // draining_matches_table
      assert (!dec.start_valid || in_ready[dec.start_slot]);  // dispatch_of_ready_slot
      assert (!drain.cmd_valid || in_drain_wait[drain.cmd_slot]);  // drain_of_waiting_slot
      assert ((defect.slot_live & ~in_use) == '0);  // live_only_in_use

      assert (!learn_start || learn_owed_q[learn.start_slot]);  // learn_start_owed
      // learn_start_after_success
      assert (!learn_start || (decode_ok_q[learn.start_slot] && crc_ok_q[learn.start_slot]));
      assert (!learn.start_valid || !learn_running_q);  // learn_one_run

      assert ((in_ready == '0) || dec.start_valid);  // decoder_never_waits
      assert ((in_drain_wait == '0) || drain.cmd_valid);  // formatter_never_waits
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        // completion_offered
        assert (!(in_complete[index] && ended_q[index] && end_rank_q[index] == '0) || job.cpl_valid);
      end
    end

    if (checking && GROUP == 1) begin
      // one_lookup_per_slot
      assert (!(defect.lookup_valid && lookup_ready && !defect.lookup_prefetch) ||
              !owed_q[defect.lookup_tid.slot]);
      // lookup_of_issued_generation
      assert (!(defect.lookup_valid && !defect.lookup_prefetch &&
                32'(defect.lookup_tid.slot) < NUM_SLOTS &&
                defect.slot_live[defect.lookup_tid.slot]) ||
              defect.lookup_tid.gen == slot[defect.lookup_tid.slot].gen);
    end

    if (checking && GROUP == 2) begin
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        assert (ended_q[index] == in_after_packet[index]);  // completion_of_packet
      end
      // completion_in_packet_order
      assert (!job.cpl_valid || (ended_q[u_scheduler.cpl_head] &&
                                 end_rank_q[u_scheduler.cpl_head] == '0));
    end
  end

  // INDUCTION LEMMAS
  // The ownership group is proved by k-induction. These invariants tie the request register, the
  // queues and the order matrices to the slot table and to the trackers above.
  logic [NUM_SLOTS-1:0] in_sense_held;
  logic [NUM_SLOTS-1:0] in_learn_wait;
  logic [NUM_SLOTS-1:0] in_learning;
  logic                 request_held;
  logic [   SLOT_W-1:0] ready_entry   [NUM_SLOTS];  // by position from the head
  logic [   SLOT_W-1:0] cpl_entry     [NUM_SLOTS];

  assign request_held = u_scheduler.req_valid_q || u_scheduler.req_accept_q;

  always_comb begin
    for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
      in_sense_held[index] = (slot[index].state == SLOT_SENSE_HELD);
      in_learn_wait[index] = (slot[index].state == SLOT_LEARN_WAIT);
      in_learning[index] = (slot[index].state == SLOT_LEARNING);
      ready_entry[index] = u_scheduler.u_ready_order.entries[
          (32'(u_scheduler.u_ready_order.read_ptr_q) + index) % NUM_SLOTS];
      cpl_entry[index] = u_scheduler.u_cpl_order.entries[
          (32'(u_scheduler.u_cpl_order.read_ptr_q) + index) % NUM_SLOTS];
    end
  end

  always_comb begin
    // The first cycle after a reset holds the reset values.
    if (rst_n && !out_of_reset_q && GROUP == 0) begin
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        assert (slot[index].state == SLOT_FREE && slot[index].gen == '0 && last_gen_q[index] == '0);
        assert (u_scheduler.next_gen_q[index] == GEN_W'(1) && !u_scheduler.next_checked_q[index]);
      end
      assert (!request_held && armed_q == '0 && decoding_q == '0 && draining_q == '0);
      assert (learn_owed_q == '0 && !learn_running_q && ended_q == '0);
      assert (u_scheduler.u_ready_order.level_q == '0 && u_scheduler.u_cpl_order.level_q == '0);
      assert (u_scheduler.u_ready_order.read_ptr_q == '0 &&
              u_scheduler.u_ready_order.write_ptr_q == '0);
      assert (u_scheduler.u_cpl_order.read_ptr_q == '0 && u_scheduler.u_cpl_order.write_ptr_q == '0);
      assert (u_scheduler.u_drain_order.pending_q == '0 &&
              u_scheduler.u_learn_order.pending_q == '0);
    end

    if (checking && GROUP == 0) begin
      // request register
      assert (!(u_scheduler.req_valid_q && u_scheduler.req_accept_q));
      assert (!request_held || 32'(u_scheduler.req_slot_q) < NUM_SLOTS);
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        assert (in_sense_held[index] == (request_held && u_scheduler.req_slot_q == SLOT_W'(index)));
        if (u_scheduler.req_valid_q && u_scheduler.req_slot_q == SLOT_W'(index)) begin
          assert (slot[index].gen != last_gen_q[index]);
        end else begin
          assert (slot[index].gen == last_gen_q[index]);
        end
        if (slot[index].state != SLOT_SENSE_WAIT) begin
          assert (u_scheduler.next_gen_q[index] == GEN_W'(slot[index].gen + 1'b1));
        end
        if (u_scheduler.req_valid_q && u_scheduler.req_slot_q == SLOT_W'(index)) begin
          assert ((between(last_gen_q[index], slot[index].gen) & ~owed_seen_q[index]) == '0);
        end else if (!request_held || u_scheduler.req_slot_q != SLOT_W'(index)) begin
          assert ((between(last_gen_q[index], u_scheduler.next_gen_q[index]) & ~owed_seen_q[index])
                  == '0);
        end
        assert (!(request_held && u_scheduler.req_slot_q == SLOT_W'(index)) ||
                u_scheduler.req_gen_q == slot[index].gen);
      end

      // ready queue
      assert (32'(u_scheduler.u_ready_order.read_ptr_q) < NUM_SLOTS);
      assert (32'(u_scheduler.u_ready_order.write_ptr_q) ==
              (32'(u_scheduler.u_ready_order.read_ptr_q) +
               32'(u_scheduler.u_ready_order.level_q)) % NUM_SLOTS);
      for (int unsigned position = 0; position < NUM_SLOTS; position++) begin
        if (position < 32'(u_scheduler.u_ready_order.level_q)) begin
          assert (32'(ready_entry[position]) < NUM_SLOTS && in_ready[ready_entry[position]]);
          for (int unsigned other = 0; other < position; other++) begin
            assert (ready_entry[other] != ready_entry[position]);
          end
        end
      end

      // completion queue, in the order of the packet ranks
      assert (ended_q == in_after_packet);
      assert (32'(u_scheduler.u_cpl_order.read_ptr_q) < NUM_SLOTS);
      assert (32'(u_scheduler.u_cpl_order.write_ptr_q) ==
              (32'(u_scheduler.u_cpl_order.read_ptr_q) +
               32'(u_scheduler.u_cpl_order.level_q)) % NUM_SLOTS);
      for (int unsigned position = 0; position < NUM_SLOTS; position++) begin
        if (position < 32'(u_scheduler.u_cpl_order.level_q)) begin
          assert (32'(cpl_entry[position]) < NUM_SLOTS && in_after_packet[cpl_entry[position]]);
          assert (32'(end_rank_q[cpl_entry[position]]) == position);
          for (int unsigned other = 0; other < position; other++) begin
            assert (cpl_entry[other] != cpl_entry[position]);
          end
        end
      end

      // order matrices of the formatter and the learner
      assert (u_scheduler.u_learn_order.pending_q == in_learn_wait);
      for (int unsigned row = 0; row < NUM_SLOTS; row++) begin
        for (int unsigned column = 0; column < NUM_SLOTS; column++) begin
          if (row != column && in_drain_wait[row] && in_drain_wait[column]) begin
            assert (u_scheduler.u_drain_order.older_q[row][column] !=
                    u_scheduler.u_drain_order.older_q[column][row]);
          end
          if (row != column && in_learn_wait[row] && in_learn_wait[column]) begin
            assert (u_scheduler.u_learn_order.older_q[row][column] !=
                    u_scheduler.u_learn_order.older_q[column][row]);
          end
          for (int unsigned third = 0; third < NUM_SLOTS; third++) begin
            if (row != column && column != third && row != third) begin
              if (in_drain_wait[row] && in_drain_wait[column] && in_drain_wait[third] &&
                  u_scheduler.u_drain_order.older_q[row][column] &&
                  u_scheduler.u_drain_order.older_q[column][third]) begin
                assert (u_scheduler.u_drain_order.older_q[row][third]);
              end
              if (in_learn_wait[row] && in_learn_wait[column] && in_learn_wait[third] &&
                  u_scheduler.u_learn_order.older_q[row][column] &&
                  u_scheduler.u_learn_order.older_q[column][third]) begin
                assert (u_scheduler.u_learn_order.older_q[row][third]);
              end
            end
          end
        end
      end

      // defect requests
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        assert (in_use[index] || !slot[index].defect_due);
      end

      // learner hand-off
      assert (learn_owed_q == in_learn_wait);
      assert (learn_running_q == (in_learning != '0));
      assert ($countones(in_learning) <= 1);
      assert (!learn_running_q || (32'(learn_slot_q) < NUM_SLOTS && in_learning[learn_slot_q]));
      for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
        assert (!in_draining[index] || drain_op_q[index] == slot[index].drain_op);
        if (in_drain_wait[index] || in_draining[index]) begin
          assert (slot[index].drain_op != DRAIN_CRC_CHECK || decode_ok_q[index]);
          assert (slot[index].drain_op != DRAIN_SEND_DATA || (decode_ok_q[index] && crc_ok_q[index]));
        end
        assert (!in_learn_wait[index] || (decode_ok_q[index] && crc_ok_q[index]));
      end
    end
  end

endmodule
