// Slot table of the engine: job take, sense requests, escalation, decoder and drain dispatch.
module bs_job_scheduler (
    input  logic                         clk,
    input  logic                         rst_n,
    input  bs_pkg::cfg_t                 cfg,
    bs_job_if.scheduler           job,
    bs_sense_req_if.scheduler     sense_req,
    bs_rx_if.scheduler            rx,
    bs_dec_if.scheduler           dec,
    bs_drain_if.scheduler         drain,
    output logic [bs_pkg::NUM_STATS-1:0] stat_event  // JOBS_DONE, ERASED
);
  import bs_pkg::*;
  import bs_sched_pkg::*;

  localparam int unsigned ORDER_LEVEL_W = $clog2(NUM_SLOTS + 1);

  function automatic read_mode_e read_mode(step_e step);
    case (step)
      STEP_HARD: return READ_HARD;
      STEP_SOFT2: return READ_SOFT2;
      default: return READ_SOFT3;
    endcase
  endfunction

  function automatic drain_op_e send_op(status_e status);
    case (status)
      STATUS_OK: return DRAIN_SEND_DATA;
      STATUS_ERASED: return DRAIN_SEND_ERASED;
      default: return DRAIN_SEND_STATUS;
    endcase
  endfunction

  function automatic slot_t finish(slot_t slot, status_e status);
    slot_t result;
    result = slot;
    result.status = status;
    result.drain_op = send_op(status);
    result.state = SLOT_DRAIN_WAIT;
    return result;
  endfunction

  // A failed decode moves to the next step. The defect cache is not built, so every lookup is
  // absent and the mask step after a failed 3-bit decode is skipped, which ends the job.
  function automatic slot_t escalate(slot_t slot);
    slot_t result;
    result = slot;
    if (slot.step == slot.job.last_step) begin
      result = finish(slot, STATUS_UNCORRECTABLE);
    end else if (slot.step == STEP_SOFT3) begin
      result.step = STEP_MASK;
      result = finish(result, STATUS_UNCORRECTABLE);
    end else begin
      result.step = step_e'(slot.step + 1'b1);
      result.state = SLOT_SENSE_WAIT;
    end
    return result;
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
  cpl_t slot_cpl [NUM_SLOTS];  // completion entry as it stands

  // SELECTED SLOTS
  logic [GEN_W-1:0] load_gen;
  key_t load_key;
  page_type_e load_page_type;
  step_e load_step;
  logic load_first;
  step_e head_step;
  page_type_e head_page_type;
  drain_op_e drain_op;
  cpl_t drain_cpl;
  key_t drain_key;
  cpl_t cpl_entry;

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

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_view
    assign slot_free[slot] = (slot_q[slot].state == SLOT_FREE);
    assign slot_sense_wait[slot] = (slot_q[slot].state == SLOT_SENSE_WAIT);

    always_comb begin
      slot_cpl[slot] = '0;
      slot_cpl[slot].tag = slot_q[slot].job.tag;
      slot_cpl[slot].status = slot_q[slot].status;
      slot_cpl[slot].step = slot_q[slot].step;
      slot_cpl[slot].iterations = slot_q[slot].iterations;
      slot_cpl[slot].flags.crc_failed = slot_q[slot].crc_failed;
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
    head_page_type = PAGE_LOWER;
    drain_op = DRAIN_CRC_CHECK;
    drain_cpl = '0;
    drain_key = '0;
    cpl_entry = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (req_load_slot == SLOT_W'(slot)) begin
        load_gen = slot_q[slot].gen;
        load_key = slot_q[slot].job.key;
        load_page_type = slot_q[slot].job.page_type;
        load_step = slot_q[slot].step;
        load_first = slot_q[slot].first_read;
      end
      if (ready_head == SLOT_W'(slot)) begin
        head_step = slot_q[slot].step;
        head_page_type = slot_q[slot].job.page_type;
      end
      if (drain_slot == SLOT_W'(slot)) begin
        drain_op  = slot_q[slot].drain_op;
        drain_cpl = slot_cpl[slot];
        drain_key = slot_q[slot].job.key;
      end
      if (cpl_head == SLOT_W'(slot)) begin
        cpl_entry = slot_cpl[slot];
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

  // SENSE REQUEST
  // The request sits in its own register so that the port holds it stable until accepted. The
  // receiver is armed in the cycle of acceptance, before any beat of the packet can arrive.
  assign req_accept = sense_req.req_valid && sense_req.req_ready;
  assign req_load = (!req_valid_q || req_accept) && (slot_sense_wait != '0);
  assign req_load_slot = lowest(slot_sense_wait);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (req_accept) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_slot_q      <= req_load_slot;
      req_gen_q       <= load_gen + 1'b1;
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
  assign dec.start_use_mask = 1'b0;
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

  // COMPLETION PUSH
  // Entries are pushed in the order the packets were sent, so firmware can pair them by order.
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

  assign job.cpl_valid = !cpl_empty;
  assign job.cpl = cpl_entry;
  assign cpl_pop = job.cpl_valid && job.cpl_ready;

  // SLOT TRANSITIONS
  // Every event belongs to the one state its slot is in, so at most one applies per slot.
  always_comb begin
    ready_push = 1'b0;
    ready_push_slot = '0;
    cpl_push = 1'b0;
    cpl_push_slot = '0;

    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_next[slot] = slot_q[slot];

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
          end
        end

        SLOT_SENSE_WAIT: begin
          if (req_load && (req_load_slot == SLOT_W'(slot))) begin
            slot_next[slot].state = SLOT_SENSE_HELD;
            slot_next[slot].gen = slot_q[slot].gen + 1'b1;
          end
        end

        SLOT_SENSE_HELD: begin
          if (req_accept && (req_slot_q == SLOT_W'(slot))) begin
            slot_next[slot].state = SLOT_READING;
          end
        end

        SLOT_READING: begin
          if (rx.done_valid && (rx.done_slot == SLOT_W'(slot))) begin
            slot_next[slot].first_read = 1'b0;
            if (rx.done_status != STATUS_OK) begin
              slot_next[slot] = finish(slot_next[slot], rx.done_status);
            end else if (slot_q[slot].first_read && rx.done_erased) begin
              slot_next[slot] = finish(slot_next[slot], STATUS_ERASED);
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
              slot_next[slot].state = SLOT_COMPLETE;
              cpl_push = 1'b1;
              cpl_push_slot = SLOT_W'(slot);
            end else if (drain.done_crc_ok) begin
              slot_next[slot] = finish(slot_next[slot], STATUS_OK);
            end else begin
              slot_next[slot].crc_failed = 1'b1;
              slot_next[slot] = escalate(slot_next[slot]);
            end
          end
        end

        SLOT_COMPLETE: begin
          if (cpl_pop && (cpl_head == SLOT_W'(slot))) begin
            slot_next[slot].state = SLOT_FREE;
          end
        end

        default: ;
      endcase

      drain_ask[slot] = (slot_next[slot].state == SLOT_DRAIN_WAIT) &&
          (slot_q[slot].state != SLOT_DRAIN_WAIT);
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
  assign unused_signals = ^{cfg, ready_full, ready_level, cpl_full, cpl_level, drain_pending};

endmodule
