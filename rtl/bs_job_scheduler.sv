// Slot table of the engine: job take, requests, escalation and dispatch to the shared units.
module bs_job_scheduler (
    input  logic                         clk,
    input  logic                         rst_n,
    input  bs_pkg::cfg_t                 cfg,
    bs_job_if.scheduler           job,
    bs_sense_req_if.scheduler     sense_req,
    bs_rx_if.scheduler            rx,
    bs_dec_if.scheduler           dec,
    bs_drain_if.scheduler         drain,
    bs_defect_if.scheduler        defect,
    bs_learn_job_if.scheduler     learn,
    output logic [bs_pkg::NUM_STATS-1:0] stat_event  // JOBS_DONE, ERASED
);
  import bs_pkg::*;
  import bs_defect_pkg::*;
  import bs_sched_pkg::*;

  localparam int unsigned ORDER_LEVEL_W = $clog2(NUM_SLOTS + 1);
  localparam logic [GEN_W-1:0] FIRST_GEN = GEN_W'(1);

  // The case functions assign a result and return it at the end, because coverage counts no arm
  // that returns directly.
  function automatic read_mode_e read_mode(step_e step);
    read_mode_e mode;
    case (step)
      STEP_HARD: mode = READ_HARD;
      STEP_SOFT2: mode = READ_SOFT2;
      default: mode = READ_SOFT3;
    endcase
    return mode;
  endfunction

  function automatic drain_op_e send_op(status_e status);
    drain_op_e op;
    case (status)
      STATUS_OK: op = DRAIN_SEND_DATA;
      STATUS_ERASED: op = DRAIN_SEND_ERASED;
      default: op = DRAIN_SEND_STATUS;
    endcase
    return op;
  endfunction

  function automatic slot_t finish(slot_t slot, status_e status);
    slot_t result;
    result = slot;
    result.status = status;
    result.drain_op = send_op(status);
    result.state = SLOT_DRAIN_WAIT;
    return result;
  endfunction

  // A failed decode moves to the next step. The mask step after a failed 3-bit decode reuses the
  // 3-bit planes, so it waits for the defect result instead of a read.
  function automatic slot_t escalate(slot_t slot);
    slot_t result;
    result = slot;
    if (slot.step == slot.job.last_step) begin
      result = finish(slot, STATUS_UNCORRECTABLE);
    end else if (slot.step == STEP_SOFT3) begin
      result.step  = STEP_MASK;
      result.state = SLOT_MASK_WAIT;
    end else begin
      result.step = step_e'(slot.step + 1'b1);
      result.state = SLOT_SENSE_WAIT;
    end
    return result;
  endfunction

  // The 3-bit read of a job whose last step is the mask step is the job's last read.
  function automatic logic lookup_read(step_e step, step_e last_step);
    return last_step == STEP_MASK && (step == STEP_SOFT3 || step == STEP_MASK);
  endfunction

  function automatic logic learn_due(logic enable, drain_op_e op, logic [READ_COUNT_W-1:0] reads);
    return enable && op == DRAIN_SEND_DATA && reads >= LEARN_MIN_READS;
  endfunction

  function automatic logic flags_fixed(slot_state_e state, drain_op_e op);
    logic fixed;
    case (state)
      SLOT_DRAIN_WAIT, SLOT_LEARN_WAIT, SLOT_LEARNING, SLOT_COMPLETE, SLOT_FREE: fixed = 1'b1;
      SLOT_DRAINING: fixed = op != DRAIN_CRC_CHECK;
      default: fixed = 1'b0;
    endcase
    return fixed;
  endfunction

  function automatic logic [SLOT_W-1:0] lowest(logic [NUM_SLOTS-1:0] slots);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (slots[slot]) begin
        index = SLOT_W'(slot);
      end
    end
    return index;
  endfunction

  slot_t slot_q [NUM_SLOTS];
  slot_t slot_next [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] slot_free;
  logic [NUM_SLOTS-1:0] slot_sense_wait;
  logic [NUM_SLOTS-1:0] slot_request_due;
  logic [NUM_SLOTS-1:0] slot_lookup_due;
  logic [NUM_SLOTS-1:0] slot_prefetch_due;
  logic [NUM_SLOTS-1:0] slot_learning;
  cpl_t slot_cpl [NUM_SLOTS];  // completion entry as it stands

  // SELECTED SLOTS
  logic [GEN_W-1:0] load_gen;
  key_t load_key;
  page_type_e load_page_type;
  step_e load_step;
  logic load_first;
  step_e head_step;
  logic head_use_mask;
  page_type_e head_page_type;
  drain_op_e drain_op;
  cpl_t drain_cpl;
  key_t drain_key;
  cpl_t cpl_entry;
  logic cpl_head_complete;
  key_t defect_load_key;
  logic [GEN_W-1:0] defect_load_gen;
  logic defect_load_prefetch;
  key_t learn_key;
  page_type_e learn_page_type;
  read_mode_e learn_mode;

  // GENERATION CHOICE
  logic [NUM_SLOTS-1:0][GEN_W-1:0] next_gen_q;  // generation of the slot's next request
  logic [NUM_SLOTS-1:0] next_checked_q;  // next_blocked_q belongs to next_gen_q
  logic [NUM_SLOTS-1:0] next_blocked_q;
  logic [NUM_SLOTS-1:0] next_blocked;
  logic [NUM_SLOTS-1:0] next_free;
  logic [NUM_SLOTS-1:0] gen_skip;
  logic [NUM_SLOTS-1:0] gen_step;

  // SENSE PORT
  logic flushing_q;
  logic req_valid_q;
  logic [SLOT_W-1:0] req_slot_q;
  logic [GEN_W-1:0] req_gen_q;
  key_t req_key_q;
  page_type_e req_page_type_q;
  read_mode_e req_mode_q;
  logic req_first_q;
  logic req_load;
  logic [SLOT_W-1:0] req_load_slot;
  logic req_accept;
  logic req_accept_q;  // accepted in the last cycle

  // DEFECT PORT
  logic defect_valid_q;
  logic [SLOT_W-1:0] defect_slot_q;
  logic [GEN_W-1:0] defect_gen_q;
  key_t defect_key_q;
  logic defect_prefetch_q;
  logic [NUM_SLOTS-1:0] defect_port_slot;
  logic [NUM_SLOTS-1:0] lookup_waiting;
  logic [NUM_SLOTS-1:0] prefetch_waiting;
  logic defect_load;
  logic [SLOT_W-1:0] defect_load_slot;
  logic defect_accept;

  // EVENTS
  logic take;
  logic [SLOT_W-1:0] take_slot;
  logic dispatch;
  logic [SLOT_W-1:0] ready_head;
  logic ready_empty;
  logic ready_full;
  logic [ORDER_LEVEL_W-1:0] ready_level;
  logic ready_push;
  logic [SLOT_W-1:0] ready_push_slot;
  logic [NUM_SLOTS-1:0] drain_ask;
  logic [NUM_SLOTS-1:0] drain_grant;
  logic [NUM_SLOTS-1:0] drain_pending;
  logic [NUM_SLOTS-1:0] drain_oldest;
  logic [SLOT_W-1:0] drain_slot;
  logic cpl_push;
  logic [SLOT_W-1:0] cpl_push_slot;
  logic cpl_pop;
  logic [SLOT_W-1:0] cpl_head;
  logic cpl_empty;
  logic cpl_full;
  logic [ORDER_LEVEL_W-1:0] cpl_level;
  logic [NUM_SLOTS-1:0] learn_ask;
  logic [NUM_SLOTS-1:0] learn_grant;
  logic [NUM_SLOTS-1:0] learn_pending;
  logic [NUM_SLOTS-1:0] learn_oldest;
  logic [SLOT_W-1:0] learn_slot;
  logic [NUM_SLOTS-1:0] mask_ready;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_view
    assign slot_free[slot] = (slot_q[slot].state == SLOT_FREE);
    assign slot_sense_wait[slot] = (slot_q[slot].state == SLOT_SENSE_WAIT);
    assign slot_lookup_due[slot] = slot_q[slot].defect_due && !slot_q[slot].defect_prefetch;
    assign slot_prefetch_due[slot] = slot_q[slot].defect_due && slot_q[slot].defect_prefetch;
    assign slot_learning[slot] = (slot_q[slot].state == SLOT_LEARNING);
    assign defect.slot_live[slot] = slot_q[slot].live;
    assign defect.slot_gen[slot] = slot_q[slot].gen;

    always_comb begin
      slot_cpl[slot] = '0;
      slot_cpl[slot].tag = slot_q[slot].job.tag;
      slot_cpl[slot].status = slot_q[slot].status;
      slot_cpl[slot].step = slot_q[slot].step;
      slot_cpl[slot].iterations = slot_q[slot].iterations;
      slot_cpl[slot].flags.crc_failed = slot_q[slot].crc_failed;
      slot_cpl[slot].flags.mask_applied = slot_q[slot].use_mask;
      slot_cpl[slot].flags.defect_bad = slot_q[slot].defect_bad;
      slot_cpl[slot].flags.learned = slot_q[slot].learned;
    end
  end

  // Selections use compares against every slot, so a slot number past the last slot reads as
  // zero rather than past the end of the table.
  always_comb begin
    load_gen = '0;
    load_key = '0;
    load_page_type = PAGE_LOWER;
    load_step = STEP_HARD;
    load_first = 1'b0;
    head_step = STEP_HARD;
    head_use_mask = 1'b0;
    head_page_type = PAGE_LOWER;
    drain_op = DRAIN_CRC_CHECK;
    drain_cpl = '0;
    drain_key = '0;
    cpl_entry = '0;
    cpl_head_complete = 1'b0;
    defect_load_key = '0;
    defect_load_gen = '0;
    defect_load_prefetch = 1'b0;
    learn_key = '0;
    learn_page_type = PAGE_LOWER;
    learn_mode = READ_HARD;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (req_load_slot == SLOT_W'(slot)) begin
        load_gen = next_gen_q[slot];
        load_key = slot_q[slot].job.key;
        load_page_type = slot_q[slot].job.page_type;
        load_step = slot_q[slot].step;
        load_first = slot_q[slot].first_read;
      end
      if (ready_head == SLOT_W'(slot)) begin
        head_step = slot_q[slot].step;
        head_use_mask = slot_q[slot].use_mask;
        head_page_type = slot_q[slot].job.page_type;
      end
      if (drain_slot == SLOT_W'(slot)) begin
        drain_op  = slot_q[slot].drain_op;
        drain_cpl = slot_cpl[slot];
        drain_key = slot_q[slot].job.key;
      end
      if (cpl_head == SLOT_W'(slot)) begin
        cpl_entry = slot_cpl[slot];
        cpl_head_complete = (slot_q[slot].state == SLOT_COMPLETE);
      end
      if (defect_load_slot == SLOT_W'(slot)) begin
        defect_load_key = slot_q[slot].job.key;
        defect_load_gen = slot_q[slot].gen;
        defect_load_prefetch = slot_q[slot].defect_prefetch;
      end
      if (learn_slot == SLOT_W'(slot)) begin
        learn_key = slot_q[slot].job.key;
        learn_page_type = slot_q[slot].job.page_type;
        learn_mode = slot_q[slot].read_mode;
      end
    end
  end

  // RESET FLUSH
  // Request identifiers restart after reset, so no job is taken until the channel controller has
  // retired every request of the old generation.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing_q <= 1'b1;
    end else if (sense_req.flush_ack) begin
      flushing_q <= 1'b0;
    end
  end

  assign sense_req.flush_req = rst_n && flushing_q;
  assign job.sense_flushed = !flushing_q;

  // JOB TAKE
  assign job.job_ready = !flushing_q && (slot_free != '0);
  assign take = job.job_valid && job.job_ready;
  assign take_slot = lowest(slot_free);

  // GENERATION CHOICE
  // A waiting slot steps its next generation past every value whose packet is still owed after a
  // timeout, and past its last generation. The owed bit is looked up a cycle ahead and registered,
  // so a skip takes two cycles and the request load sees only a flag. A skip also needs the bit
  // still set, so a late packet that starts in between is not passed over.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_next_gen
    assign next_blocked[slot] = rx.owed[slot][next_gen_q[slot]] ||
        (next_gen_q[slot] == slot_q[slot].gen);
    assign next_free[slot] = next_checked_q[slot] && !next_blocked_q[slot];
    assign gen_skip[slot] = slot_sense_wait[slot] && next_checked_q[slot] &&
        next_blocked_q[slot] && next_blocked[slot];
    assign gen_step[slot] = gen_skip[slot] || (req_load && (req_load_slot == SLOT_W'(slot)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_gen_q[slot]     <= FIRST_GEN;
        next_checked_q[slot] <= 1'b0;
        next_blocked_q[slot] <= 1'b0;
      end else begin
        next_checked_q[slot] <= !gen_step[slot];
        next_blocked_q[slot] <= next_blocked[slot];
        if (gen_step[slot]) begin
          next_gen_q[slot] <= next_gen_q[slot] + 1'b1;
        end
      end
    end
  end

  // SENSE REQUEST
  // The request sits in its own register so that the port holds it stable until accepted. The
  // receiver is armed in the cycle of acceptance, before any beat of the packet can arrive. The
  // slot table takes the acceptance a cycle later to keep the late ready input off its
  // transitions, so the register loads only while empty and req_slot_q still names the accepted
  // slot in that cycle.
  assign req_accept = sense_req.req_valid && sense_req.req_ready;
  assign slot_request_due = slot_sense_wait & next_free;
  assign req_load = !req_valid_q && (slot_request_due != '0);
  assign req_load_slot = lowest(slot_request_due);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q  <= 1'b0;
      req_accept_q <= 1'b0;
    end else begin
      req_valid_q  <= req_load || (req_valid_q && !req_accept);
      req_accept_q <= req_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_slot_q      <= req_load_slot;
      req_gen_q       <= load_gen;
      req_key_q       <= load_key;
      req_page_type_q <= load_page_type;
      req_mode_q      <= read_mode(load_step);
      req_first_q     <= load_first;
    end
  end

  assign sense_req.req_valid = rst_n && req_valid_q;
  assign sense_req.req_tid = '{slot: req_slot_q, gen: req_gen_q};
  assign sense_req.req_key = req_key_q;
  assign sense_req.req_page_type = req_page_type_q;
  assign sense_req.req_mode = req_mode_q;

  assign rx.arm_valid = req_accept;
  assign rx.arm_slot = req_slot_q;
  assign rx.arm_gen = req_gen_q;
  assign rx.arm_mode = req_mode_q;
  assign rx.arm_first = req_first_q;

  // DEFECT LOOKUP
  // Prefetches and lookups wait per slot and go out through one register, lookups first and then
  // lowest slot first, so a busy cache never holds up sense requests. A request whose job has
  // left stays on the port until accepted, and the cache drops it because the slot is not live.
  // The slot on the port is passed over until the cycle after its acceptance, so its live bit
  // stays low for that cycle and the cache drops such a request before the slot's next job can
  // send a lookup.
  assign defect_accept = defect.lookup_valid && defect.lookup_ready;
  assign defect_port_slot = defect_valid_q ? NUM_SLOTS'(1) << defect_slot_q : '0;
  assign lookup_waiting = slot_lookup_due & ~defect_port_slot;
  assign prefetch_waiting = slot_prefetch_due & ~defect_port_slot;
  assign defect_load = (!defect_valid_q || defect_accept) &&
      ((lookup_waiting | prefetch_waiting) != '0);
  assign defect_load_slot = (lookup_waiting != '0) ? lowest(lookup_waiting) :
      lowest(prefetch_waiting);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      defect_valid_q <= 1'b0;
    end else if (defect_load) begin
      defect_valid_q <= 1'b1;
    end else if (defect_accept) begin
      defect_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (defect_load) begin
      defect_slot_q     <= defect_load_slot;
      defect_gen_q      <= defect_load_gen;
      defect_key_q      <= defect_load_key;
      defect_prefetch_q <= defect_load_prefetch;
    end
  end

  assign defect.lookup_valid = rst_n && defect_valid_q;
  assign defect.lookup_key = defect_key_q;
  assign defect.lookup_prefetch = defect_prefetch_q;
  assign defect.lookup_tid = '{slot: defect_slot_q, gen: defect_gen_q};

  // DECODER DISPATCH
  // Slots enter the ready queue in the order their reads end and leave it at the decoder's pace.
  bs_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS)
  ) u_ready_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ready_push),
      .push_data(ready_push_slot),
      .pop      (dispatch),
      .head     (ready_head),
      .empty    (ready_empty),
      .full     (ready_full),
      .level    (ready_level)
  );

  assign dec.start_valid = !ready_empty;
  assign dec.start_slot = ready_head;
  assign dec.start_mode = read_mode(head_step);
  assign dec.start_page_type = head_page_type;
  assign dec.start_use_mask = head_use_mask;
  assign dec.start_iter_limit = cfg.iter_limit[head_step];
  assign dispatch = dec.start_valid && dec.start_ready;

  // DRAIN DISPATCH
  bs_sched_order #(
      .COUNT(NUM_SLOTS)
  ) u_drain_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .ask    (drain_ask),
      .grant  (drain_grant),
      .pending(drain_pending),
      .oldest (drain_oldest)
  );

  assign drain_slot = lowest(drain_oldest);
  assign drain.cmd_valid = (drain_oldest != '0);
  assign drain.cmd_slot = drain_slot;
  assign drain.cmd_op = drain_op;
  assign drain.cmd_cpl = drain_cpl;
  assign drain.cmd_key = drain_key;
  assign drain_grant = (drain.cmd_valid && drain.cmd_ready) ? drain_oldest : '0;

  // LEARNER DISPATCH
  // One run at a time, in the order the data packets ended.
  bs_sched_order #(
      .COUNT(NUM_SLOTS)
  ) u_learn_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .ask    (learn_ask),
      .grant  (learn_grant),
      .pending(learn_pending),
      .oldest (learn_oldest)
  );

  assign learn_slot = lowest(learn_oldest);
  assign learn.start_valid = (learn_oldest != '0) && (slot_learning == '0);
  assign learn.start_slot = learn_slot;
  assign learn.start_key = learn_key;
  assign learn.start_page_type = learn_page_type;
  assign learn.start_mode = learn_mode;
  assign learn_grant = (learn.start_valid && learn.start_ready) ? learn_oldest : '0;

  // COMPLETION PUSH
  // A slot takes its place in the order when its packet ends, also while its learner is still to
  // run, and the head entry is offered only once its slot is complete. A learner run therefore
  // holds back the entries of every packet that ended after its own, so firmware can pair
  // entries with packets by order.
  bs_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS)
  ) u_cpl_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cpl_push),
      .push_data(cpl_push_slot),
      .pop      (cpl_pop),
      .head     (cpl_head),
      .empty    (cpl_empty),
      .full     (cpl_full),
      .level    (cpl_level)
  );

  assign job.cpl_valid = !cpl_empty && cpl_head_complete;
  assign job.cpl = cpl_entry;
  assign cpl_pop = job.cpl_valid && job.cpl_ready;

  // SLOT TRANSITIONS
  // Every event belongs to the one state its slot is in, so at most one applies per slot. Defect
  // port loads and defect results update their own fields in any state.
  always_comb begin
    ready_push = 1'b0;
    ready_push_slot = '0;
    cpl_push = 1'b0;
    cpl_push_slot = '0;

    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_next[slot] = slot_q[slot];

      // DEFECT REQUEST AND RESULT
      if (defect_load && (defect_load_slot == SLOT_W'(slot))) begin
        slot_next[slot].defect_due = 1'b0;
        if (!defect_load_prefetch) begin
          slot_next[slot].live = 1'b1;
        end
      end
      if (defect.result_valid && (defect.result_tid.slot == SLOT_W'(slot)) && slot_q[slot].live &&
          (defect.result_tid.gen == slot_q[slot].gen)) begin
        slot_next[slot].live = 1'b0;
        slot_next[slot].mask_known = 1'b1;
        slot_next[slot].mask_built = (defect.result_outcome == MASK_BUILT);
        if (defect.result_outcome == MASK_BAD) begin
          slot_next[slot].defect_bad_seen = 1'b1;
        end
      end

      // A late MASK_BAD reaches the completion only while no packet command of the slot is
      // offered or sent, so the status beat and the completion entry agree and the command
      // holds still.
      if (slot_next[slot].defect_bad_seen && !flags_fixed(
              slot_q[slot].state, slot_q[slot].drain_op
          )) begin
        slot_next[slot].defect_bad = 1'b1;
      end

      case (slot_q[slot].state)
        SLOT_FREE: begin
          if (take && (take_slot == SLOT_W'(slot))) begin
            slot_next[slot].state = SLOT_SENSE_WAIT;
            slot_next[slot].job = job.job;
            slot_next[slot].step = job.job.first_step;
            slot_next[slot].first_read = 1'b1;
            slot_next[slot].status = STATUS_OK;
            slot_next[slot].iterations = '0;
            slot_next[slot].crc_failed = 1'b0;
            slot_next[slot].read_mode = READ_HARD;
            slot_next[slot].reads = '0;
            slot_next[slot].defect_due = (job.job.last_step == STEP_MASK) || job.job.learn;
            slot_next[slot].defect_prefetch = 1'b1;
            slot_next[slot].live = 1'b0;
            slot_next[slot].mask_known = 1'b0;
            slot_next[slot].mask_built = 1'b0;
            slot_next[slot].use_mask = 1'b0;
            slot_next[slot].defect_bad = 1'b0;
            slot_next[slot].defect_bad_seen = 1'b0;
            slot_next[slot].learned = 1'b0;
          end
        end

        SLOT_SENSE_WAIT: begin
          if (req_load && (req_load_slot == SLOT_W'(slot))) begin
            slot_next[slot].state = SLOT_SENSE_HELD;
            slot_next[slot].gen = next_gen_q[slot];
            slot_next[slot].read_mode = read_mode(slot_q[slot].step);
            // The lookup replaces a prefetch that has not gone out yet.
            if (lookup_read(slot_q[slot].step, slot_q[slot].job.last_step)) begin
              slot_next[slot].defect_due = 1'b1;
              slot_next[slot].defect_prefetch = 1'b0;
            end
          end
        end

        SLOT_SENSE_HELD: begin
          if (req_accept_q && (req_slot_q == SLOT_W'(slot))) begin
            slot_next[slot].state = SLOT_READING;
          end
        end

        SLOT_READING: begin
          if (rx.done_valid && (rx.done_slot == SLOT_W'(slot))) begin
            slot_next[slot].first_read = 1'b0;
            if (slot_q[slot].reads != LEARN_MIN_READS) begin
              slot_next[slot].reads = slot_q[slot].reads + 1'b1;
            end
            if (rx.done_status != STATUS_OK) begin
              slot_next[slot] = finish(slot_next[slot], rx.done_status);
            end else if (slot_q[slot].first_read && rx.done_erased) begin
              slot_next[slot] = finish(slot_next[slot], STATUS_ERASED);
            end else if (slot_q[slot].step == STEP_MASK) begin
              slot_next[slot].state = SLOT_MASK_WAIT;
            end else begin
              slot_next[slot].state = SLOT_READY;
              ready_push = 1'b1;
              ready_push_slot = SLOT_W'(slot);
            end
          end
        end

        SLOT_READY: begin
          if (dispatch && (ready_head == SLOT_W'(slot))) begin
            slot_next[slot].state = SLOT_DECODING;
          end
        end

        SLOT_DECODING: begin
          if (dec.done_valid && (dec.done_slot == SLOT_W'(slot))) begin
            slot_next[slot].iterations = dec.done_iterations;
            if (dec.done_success) begin
              slot_next[slot].drain_op = DRAIN_CRC_CHECK;
              slot_next[slot].state = SLOT_DRAIN_WAIT;
            end else begin
              slot_next[slot] = escalate(slot_next[slot]);
            end
          end
        end

        SLOT_DRAIN_WAIT: begin
          if (drain_grant[slot]) begin
            slot_next[slot].state = SLOT_DRAINING;
          end
        end

        SLOT_DRAINING: begin
          if (drain.done_valid && (drain.done_slot == SLOT_W'(slot))) begin
            if (slot_q[slot].drain_op != DRAIN_CRC_CHECK) begin
              cpl_push = 1'b1;
              cpl_push_slot = SLOT_W'(slot);
              if (learn_due(
                      slot_q[slot].job.learn, slot_q[slot].drain_op, slot_q[slot].reads
                  )) begin
                slot_next[slot].state = SLOT_LEARN_WAIT;
              end else begin
                slot_next[slot].state = SLOT_COMPLETE;
              end
            end else if (drain.done_crc_ok) begin
              slot_next[slot] = finish(slot_next[slot], STATUS_OK);
            end else begin
              slot_next[slot].crc_failed = 1'b1;
              slot_next[slot] = escalate(slot_next[slot]);
            end
          end
        end

        SLOT_LEARN_WAIT: begin
          if (learn_grant[slot]) begin
            slot_next[slot].state = SLOT_LEARNING;
          end
        end

        SLOT_LEARNING: begin
          if (learn.done_valid && (learn.done_slot == SLOT_W'(slot))) begin
            slot_next[slot].learned = learn.done_learned;
            slot_next[slot].state = SLOT_COMPLETE;
          end
        end

        SLOT_COMPLETE: begin
          if (cpl_pop && (cpl_head == SLOT_W'(slot))) begin
            slot_next[slot].state = SLOT_FREE;
            slot_next[slot].live = 1'b0;
            slot_next[slot].defect_due = 1'b0;
          end
        end

        default: ;
      endcase

      // MASK STEP OUTCOME
      // Planes that already failed unmasked end the job when no mask was built. A job that started
      // at the mask step has not decoded its planes yet, so it decodes them with the mask off.
      mask_ready[slot] = 1'b0;
      if ((slot_next[slot].state == SLOT_MASK_WAIT) && slot_next[slot].mask_known) begin
        if (slot_next[slot].mask_built || (slot_next[slot].job.first_step == STEP_MASK)) begin
          mask_ready[slot] = 1'b1;
        end else begin
          slot_next[slot] = finish(slot_next[slot], STATUS_UNCORRECTABLE);
        end
      end

      drain_ask[slot] = (slot_next[slot].state == SLOT_DRAIN_WAIT) &&
          (slot_q[slot].state != SLOT_DRAIN_WAIT);
      learn_ask[slot] = (slot_next[slot].state == SLOT_LEARN_WAIT) &&
          (slot_q[slot].state != SLOT_LEARN_WAIT);
    end

    // MASK STEP PUSH
    // The ready queue takes one slot a cycle. A read end goes first, and a mask step that meets
    // one enters a cycle later.
    for (int unsigned index = 0; index < NUM_SLOTS; index++) begin
      if (mask_ready[index] && !ready_push) begin
        slot_next[index].state = SLOT_READY;
        slot_next[index].use_mask = slot_next[index].mask_built;
        ready_push = 1'b1;
        ready_push_slot = SLOT_W'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!rst_n) begin
        slot_q[slot] <= '0;
      end else begin
        slot_q[slot] <= slot_next[slot];
      end
    end
  end

  assign job.slots_busy = (slot_free != '1);

  // STATISTICS
  always_comb begin
    stat_event = '0;
    stat_event[STAT_JOBS_DONE] = cpl_pop;
    stat_event[STAT_ERASED] = cpl_pop && (cpl_entry.status == STATUS_ERASED);
  end

  // UNUSED
  logic unused_signals;
  assign unused_signals = ^{cfg, ready_full, ready_level, cpl_full, cpl_level, drain_pending,
                           learn_pending};

endmodule
