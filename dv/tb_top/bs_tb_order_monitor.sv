module bs_tb_order_monitor
  import bs_pkg::*;
  import bs_ref_model_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // read ends
    input logic              rx_done_valid,
    input logic [SLOT_W-1:0] rx_done_slot,
    input status_e           rx_done_status,
    input logic              rx_done_erased,

    // decoder
    input logic              dec_start_valid,
    input logic              dec_start_ready,
    input logic [SLOT_W-1:0] dec_start_slot,
    input read_mode_e        dec_start_mode,
    input logic              dec_start_use_mask,
    input logic              dec_done_valid,
    input logic [SLOT_W-1:0] dec_done_slot,
    input logic              dec_done_success,

    // output formatter
    input logic              drain_cmd_valid,
    input logic              drain_cmd_ready,
    input drain_op_e         drain_cmd_op,
    input logic [SLOT_W-1:0] drain_cmd_slot,
    input logic              drain_done_valid,
    input logic [SLOT_W-1:0] drain_done_slot,
    input logic              drain_done_crc_ok,

    // defect lookups, tied off while the block answers every lookup itself
    input logic             defect_present,
    input logic             lookup_valid,
    input logic             lookup_ready,
    input logic             lookup_prefetch,
    input logic [TID_W-1:0] lookup_tid,
    input logic             result_valid,
    input logic [TID_W-1:0] result_tid,
    input logic [1:0]       result_outcome,

    // completion pushes and learner write responses
    input logic cpl_push,
    input logic write_response
);

  localparam logic [1:0] OUTCOME_BUILT = 2'd1;  // MASK_BUILT of the defect package

  typedef struct {
    int unsigned slot;
    longint      cycle;
    drain_op_e   op;
  } request_t;

  // STATE
  bs_ref_model     model;
  string           errors_q[$];
  longint          cycle = 0;
  int unsigned     dispatches = 0;
  int unsigned     drains = 0;
  int unsigned     ties = 0;  // slots that asked in the same cycle as another
  int unsigned     drain_ties = 0;  // the same, for the formatter
  int unsigned     dispatches_contested = 0;  // served with another slot waiting
  int unsigned     drains_contested = 0;

  request_t        ready_q[$];
  request_t        drain_q[$];
  step_e           decode_step[NUM_SLOTS];
  bit              mask_pending[NUM_SLOTS];  // failed 3-bit decode waits for its lookup result
  bit              start_pending[NUM_SLOTS];  // read of a mask-start job waits for its result
  bit              lookup_live[NUM_SLOTS];
  logic [GEN_W-1:0] lookup_gen[NUM_SLOTS];
  bit              result_seen[NUM_SLOTS];
  logic [1:0]      result_kind[NUM_SLOTS];
  drain_op_e       drain_last_op[NUM_SLOTS];

  // LEARNER ORDER
  // Completions are pushed in the order the packets ended, and a job whose learner writes its
  // entry is pushed only after the write response. Write-backs come in the same order, which
  // the learner model checks, so each response belongs to the oldest job still waiting for one.
  typedef struct {
    int unsigned serial;
    bit          writes;
    bit          responded;
  } finished_t;

  finished_t       finished_q[$];
  bit              noted[int unsigned];  // jobs whose packet has ended
  int unsigned     first_open = 0;  // every job before it has been noted
  int unsigned     learner_pushes = 0;  // pushes of jobs whose learner wrote
  bit              push_seen = 1'b0;
  bit              response_seen = 1'b0;

  function automatic void note_packets();
    finished_t entry;
    if (model == null) return;
    while (first_open < model.jobs.size() && (noted.exists(
        first_open
    ) || model.jobs[first_open].state == JOB_LOST))
    first_open++;
    for (int unsigned i = first_open; i < model.jobs.size(); i++) begin
      if (noted.exists(i) || model.jobs[i].state != JOB_DONE) continue;
      noted[i] = 1'b1;
      entry.serial = model.jobs[i].serial;
      entry.writes = model.jobs[i].learn_result.write;
      entry.responded = 1'b0;
      // A completion waits behind the learner's run of a job whose packet ended first, so its
      // slot is not free until that run has ended, whenever its own packet ended.
      foreach (finished_q[j]) begin
        bs_ref_job ahead = model.jobs[finished_q[j].serial];
        if (ahead.learn && ahead.status == STATUS_OK && ahead.reads >= 2 &&
            model.jobs[i].slot >= 0 && model.jobs[i].slot < NUM_SLOTS)
          model.slot_free_known[model.jobs[i].slot] = 1'b0;
      end
      finished_q.push_back(entry);
    end
  endfunction

  // A response with no job waiting is a stray one after a reset, which the block drops.
  function automatic void write_responded();
    foreach (finished_q[i]) begin
      if (finished_q[i].writes && !finished_q[i].responded) begin
        finished_q[i].responded = 1'b1;
        return;
      end
    end
  endfunction

  function automatic void completion_pushed();
    if (finished_q.size() == 0) begin
      error("a completion pushed with no packet ended");
      return;
    end
    // After a push out of turn the oldest job that could go is taken as the one pushed.
    if (finished_q[0].writes && !finished_q[0].responded) begin
      error($sformatf(
            "a completion pushed while job %0d, whose packet ended first, waits for its learner write response",
            finished_q[0].serial
            ));
      foreach (finished_q[i]) begin
        if (!finished_q[i].writes || finished_q[i].responded) begin
          finished_q.delete(i);
          return;
        end
      end
    end
    if (finished_q[0].writes) learner_pushes++;
    void'(finished_q.pop_front());
  endfunction

  // DECODER STALLS
  // A frame whose start finds the decoder idle and long past its last frame runs alone, and the
  // model's stall count for it is exact. Other frames are left to a lower bound.
  localparam longint ALONE_AFTER = 200;  // cycles from the last result to a frame alone

  longint unsigned stall_exact = 0;
  int unsigned     stall_unknown = 0;  // frames since the last clear without an exact count
  int unsigned     frames_alone = 0;
  int unsigned     frames_running = 0;
  longint          last_result = -ALONE_AFTER;

  function automatic void frame_started(int unsigned slot);
    bit alone = frames_running == 0 && cycle - last_result >= ALONE_AFTER;
    bit known = model != null && model.frame_stalls[slot].size() > 0;
    longint unsigned stalls = known ? model.frame_stalls[slot].pop_front() : 0;
    if (alone && known) begin
      stall_exact += stalls;
      frames_alone++;
    end else begin
      stall_unknown++;
    end
    frames_running++;
  endfunction

  function automatic void frame_ended();
    if (frames_running > 0) frames_running--;
    last_result = cycle;
  endfunction

  // STAT_CLEAR leaves the frames in flight with part of their stalls counted.
  function automatic void stats_cleared();
    stall_exact = 0;
    stall_unknown = frames_running;
  endfunction

  function automatic void error(string text);
    errors_q.push_back($sformatf("order: %s", text));
  endfunction

  function automatic void clear();
    ready_q.delete();
    drain_q.delete();
    stall_exact = 0;
    stall_unknown = 0;
    frames_running = 0;
    if (model != null) foreach (model.frame_stalls[s]) model.frame_stalls[s].delete();
    foreach (mask_pending[s]) begin
      mask_pending[s] = 1'b0;
      start_pending[s] = 1'b0;
      lookup_live[s] = 1'b0;
      result_seen[s] = 1'b0;
      decode_step[s] = STEP_HARD;
    end
  endfunction

  initial clear();

  function automatic bs_ref_job job_of(int unsigned slot);
    if (model == null) return null;
    return model.slot_job[slot];
  endfunction

  // EXPECTED ORDER
  // Requests of one cycle are kept in slot order, which is the formatter's rule for a tie. For
  // the decoder the order of a tie is left open.
  function automatic void push(ref request_t queue[$], input int unsigned slot,
                               input drain_op_e op = DRAIN_CRC_CHECK);
    request_t request;
    int       index;
    request.slot = slot;
    request.cycle = cycle;
    request.op = op;
    index = queue.size();
    while (index > 0 && queue[index-1].cycle == cycle && queue[index-1].slot > slot) index--;
    if (index > 0 && queue[index-1].cycle == cycle) ties++;
    queue.insert(index, request);
  endfunction

  function automatic void ask_drain(int unsigned slot, drain_op_e op);
    if (drain_q.size() > 0 && drain_q[$].cycle == cycle) drain_ties++;
    push(drain_q, slot, op);
  endfunction

  function automatic void make_ready(int unsigned slot);
    push(ready_q, slot);
  endfunction

  // The lookup result decides what a mask step does next.
  function automatic void mask_step(int unsigned slot);
    if (!result_seen[slot]) begin
      mask_pending[slot] = 1'b1;
    end else if (result_kind[slot] == OUTCOME_BUILT) begin
      make_ready(slot);
    end else begin
      ask_drain(slot, DRAIN_SEND_STATUS);
    end
  endfunction

  // A failed decode, or a passing decode whose CRC-32 failed.
  function automatic void decode_failed(int unsigned slot);
    bs_ref_job job = job_of(slot);
    step_e     step = decode_step[slot];
    if (job == null) begin
      error($sformatf("decode of slot %0d ended with no job in the slot", slot));
      return;
    end
    if (step == STEP_SOFT3 && job.last_step == STEP_MASK) mask_step(slot);
    else if (step >= job.last_step) ask_drain(slot, DRAIN_SEND_STATUS);
  endfunction

  function automatic void take_result(logic [TID_W-1:0] tid, logic [1:0] outcome);
    tid_t tag = tid;
    int unsigned slot = tag.slot;
    if (slot >= NUM_SLOTS || !lookup_live[slot] || lookup_gen[slot] != tag.gen) return;
    lookup_live[slot] = 1'b0;
    result_seen[slot] = 1'b1;
    result_kind[slot] = outcome;
    if (start_pending[slot]) begin
      start_pending[slot] = 1'b0;
      make_ready(slot);
    end else if (mask_pending[slot]) begin
      mask_pending[slot] = 1'b0;
      mask_step(slot);
    end
  endfunction

  function automatic void open_lookup(logic [TID_W-1:0] tid);
    tid_t tag = tid;
    if (tag.slot >= NUM_SLOTS) return;
    lookup_live[tag.slot] = 1'b1;
    lookup_gen[tag.slot] = tag.gen;
    result_seen[tag.slot] = 1'b0;
  endfunction

  // OBSERVED ORDER
  function automatic void check_dispatch(int unsigned slot, read_mode_e mode, logic use_mask);
    int       found = -1;
    bs_ref_job job = job_of(slot);
    dispatches++;
    if (ready_q.size() > 1) dispatches_contested++;
    foreach (ready_q[i]) begin
      if (ready_q[i].cycle != ready_q[0].cycle) break;
      if (ready_q[i].slot == slot) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      if (ready_q.size() == 0) error($sformatf("slot %0d dispatched with no slot ready", slot));
      else
        error($sformatf(
              "slot %0d dispatched while slot %0d has been ready since cycle %0d",
              slot,
              ready_q[0].slot,
              ready_q[0].cycle
              ));
      foreach (ready_q[i]) if (ready_q[i].slot == slot) found = i;
    end
    if (found >= 0) ready_q.delete(found);
    case (mode)
      READ_HARD: decode_step[slot] = STEP_HARD;
      READ_SOFT2: decode_step[slot] = STEP_SOFT2;
      default:
      decode_step[slot] = (use_mask || job != null && job.first_step == STEP_MASK) ? STEP_MASK :
          STEP_SOFT3;
    endcase
  endfunction

  function automatic void check_drain(int unsigned slot, drain_op_e op);
    drains++;
    if (drain_q.size() > 1) drains_contested++;
    if (drain_q.size() == 0) begin
      error($sformatf("formatter serves slot %0d (%s) with no slot waiting", slot, op.name()));
      return;
    end
    if (drain_q[0].slot != slot || drain_q[0].op != op) begin
      error($sformatf(
            "formatter serves slot %0d (%s), expected slot %0d (%s), waiting since cycle %0d",
            slot,
            op.name(),
            drain_q[0].slot,
            drain_q[0].op.name(),
            drain_q[0].cycle
            ));
      foreach (drain_q[i]) begin
        if (drain_q[i].slot == slot) begin
          drain_q.delete(i);
          return;
        end
      end
      return;
    end
    void'(drain_q.pop_front());
  endfunction

  function automatic void read_ended(int unsigned slot, status_e status, logic erased);
    bs_ref_job job = job_of(slot);
    if (status != STATUS_OK) ask_drain(slot, DRAIN_SEND_STATUS);
    else if (erased) ask_drain(slot, DRAIN_SEND_ERASED);
    else if (job != null && job.first_step == STEP_MASK && defect_present && !result_seen[slot])
      start_pending[slot] = 1'b1;
    else make_ready(slot);
  endfunction

  // MONITOR
  // Every link is sampled at the clock edge. The handshakes of a cycle are judged against the
  // requests of earlier cycles, then the events of the cycle add their requests.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) begin
      clear();
      finished_q.delete();
      if (model != null)
        for (int unsigned i = first_open; i < model.jobs.size(); i++) noted[i] = 1'b1;
    end else begin
      // A push or a response is judged a cycle late, once the packet of its cycle is noted.
      note_packets();
      if (response_seen) write_responded();
      if (push_seen) completion_pushed();
      if (dec_start_valid === 1'b1 && dec_start_ready === 1'b1) begin
        check_dispatch(dec_start_slot, dec_start_mode, dec_start_use_mask);
        frame_started(dec_start_slot);
      end
      if (dec_done_valid === 1'b1) frame_ended();
      if (drain_cmd_valid === 1'b1 && drain_cmd_ready === 1'b1)
        check_drain(drain_cmd_slot, drain_cmd_op);

      if (defect_present && lookup_valid === 1'b1 && lookup_ready === 1'b1 && !lookup_prefetch)
        open_lookup(lookup_tid);

      if (rx_done_valid === 1'b1) begin
        if (!defect_present) begin
          // Without a cache every lookup is answered at once with no entry.
          result_seen[rx_done_slot] = 1'b1;
          result_kind[rx_done_slot] = 2'd0;
        end
        read_ended(rx_done_slot, rx_done_status, rx_done_erased);
      end
      if (dec_done_valid === 1'b1) begin
        if (dec_done_success === 1'b1) ask_drain(dec_done_slot, DRAIN_CRC_CHECK);
        else decode_failed(dec_done_slot);
      end
      if (drain_done_valid === 1'b1 && drain_done_crc_ok !== 1'bx) begin
        if (drain_last_op[drain_done_slot] == DRAIN_CRC_CHECK) begin
          if (drain_done_crc_ok) ask_drain(drain_done_slot, DRAIN_SEND_DATA);
          else decode_failed(drain_done_slot);
        end
      end
      if (defect_present && result_valid === 1'b1) take_result(result_tid, result_outcome);
    end
  end

  always @(posedge clk) begin
    push_seen <= rst_n === 1'b1 && cpl_push === 1'b1;
    response_seen <= rst_n === 1'b1 && write_response === 1'b1;
  end

  // The formatter reports the end of every command, and only a CRC check has a result.
  always @(posedge clk) begin
    if (drain_cmd_valid === 1'b1 && drain_cmd_ready === 1'b1)
      drain_last_op[drain_cmd_slot] <= drain_cmd_op;
  end

  // A slot that still waits at the end of a test is reported by the harness.
  function automatic string waiting();
    string text = "";
    foreach (ready_q[i])
    text = {text, $sformatf(" slot %0d ready since %0d", ready_q[i].slot, ready_q[i].cycle)};
    foreach (drain_q[i])
    text = {
      text,
      $sformatf(
          " slot %0d waits for %s since %0d",
          drain_q[i].slot,
          drain_q[i].op.name(),
          drain_q[i].cycle
      )
    };
    return text;
  endfunction

endmodule
