// PORT EVENTS
// Each meeting is placed by what the ports show: the handshake of a status beat on the output
// stream, and the judging and last cycles of the APB transfers (meet_apb_judged, meet_apb_end).
// The cycle of an event behind the ports is found by a sweep of reads against one of these.
longint meet_beats[$];

always @(posedge clk) begin
  if (rst_n === 1'b1 && m_out_tvalid === 1'b1 && m_out_tready === 1'b1 && m_out_tlast === 1'b1)
    meet_beats.push_back(cycle);
end

typedef enum int {
  MEET_IDLE,   // the last job leaves its slot
  MEET_TAKE,   // a queued job enters the slot the first job left
  MEET_PUSH,   // the completion of a held status beat is pushed
  MEET_CHECK   // the matrix check ends
} meet_event_e;

// A register of the sweep, the two values it is toggled between and the job that shows which
// one is in force.
typedef struct {
  logic [15:0] addr;
  logic [31:0] first;
  logic [31:0] second;
  step_e       step;
  page_type_e  page;
} meet_target_t;

localparam logic [31:0] MEET_LLR_ONES[3] = '{32'h0000_0011, 32'h0000_1111, 32'h1111_1111};

logic [31:0] meet_image[$];
int unsigned meet_entry;  // matrix entry that the sweeps write

function automatic meet_target_t meet_target(logic [15:0] addr, logic [31:0] first,
                                             logic [31:0] second, step_e step = STEP_HARD,
                                             page_type_e page = PAGE_LOWER);
  meet_target_t target;
  target.addr   = addr;
  target.first  = first;
  target.second = second;
  target.step   = step;
  target.page   = page;
  return target;
endfunction

// Every locked register. The second value of each changes the outcome of its job where the
// ports can show it: no early termination, one hard iteration, an erased page, a lookup at
// another table address, or a channel value of +1 for every cell, which decodes to the zero
// word and fails the CRC. The values of SENSE_TIMEOUT and LEARN_CFG leave the job unchanged.
function automatic void meet_locked_targets(output meet_target_t list[$]);
  logic [31:0] reset_table[3];
  reset_table = '{RESET_LLR_HARD, RESET_LLR_SOFT2, RESET_LLR_SOFT3};
  list.delete();
  list.push_back(meet_target(ADDR_DEC_CFG, 32'h0000_0101, 32'h0000_0001));
  list.push_back(meet_target(ADDR_ITER_LIMITS, 32'h1414_1414, 32'h1414_1401));
  list.push_back(meet_target(ADDR_ERASED_THRESHOLD, 32'd64, 32'h0000_FFFF));
  list.push_back(meet_target(ADDR_SENSE_TIMEOUT, 32'h0010_0000, 32'h000F_FFFF));
  list.push_back(meet_target(ADDR_LEARN_CFG, 32'h0008_0304, 32'h0007_0205));
  list.push_back(meet_target(ADDR_DEFECT_BASE_LO, 32'h0, 32'h0040_0000, STEP_MASK));
  list.push_back(meet_target(ADDR_DEFECT_BASE_HI, 32'h0, 32'h0000_0002, STEP_MASK));
  list.push_back(meet_target(ADDR_DEFECT_SIZE, 32'd10, 32'd8, STEP_MASK));
  for (int page = 0; page < 4; page++) begin
    for (int mode = 0; mode < 3; mode++)
    list.push_back(meet_target(
                   ADDR_LLR_TABLE + 16'(16 * page + 4 * mode),
                   reset_table[mode],
                   MEET_LLR_ONES[mode],
                   step_e'(mode),
                   page_type_e'(page)
                   ));
  end
endfunction

// The matrix entry of the sweeps with its shift changed, which keeps the matrix valid.
function automatic logic [31:0] meet_other_entry();
  return meet_image[meet_entry] ^ 32'h0000_0100;
endfunction

class meet_trial;
  // A page for the next job, whose key is written to JOB_KEY.
  static task automatic new_job(output logic [29:0] key, output logic [7:0] tag);
    key = flow_new_key();
    tag = flow_new_tag();
    flash.set_page(key, $urandom_range(pool_size - 1), RBER_HARD);
    reg_write_ok(ADDR_JOB_KEY, 32'(key));
  endtask

  static task automatic submit_word(input meet_target_t target, input logic [7:0] tag,
                                    output logic [31:0] word);
    word = {15'h0, 1'b0, target.step, target.step, 2'b00, target.page, tag};
  endtask

  // Waits for every job and empties the completion queue, so that the block is idle.
  static task automatic settle();
    wait_idle();
    pop_all();
  endtask

  // Runs one transfer with the bus already locked.
  static task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                                 output logic [31:0] rdata, output logic err);
    if (write) apb.write(addr, data, 4'hF, err);
    else apb.read(addr, rdata, err);
  endtask

  // Holds the status beat of the next packet and releases it while a transfer runs. The
  // transfer starts offset cycles after the release, or before it when offset is negative.
  // Returns the judging cycle of the transfer relative to the handshake of the beat.
  static task automatic at_beat(input int offset, input bit write, input logic [15:0] addr,
                                input logic [31:0] data, output longint relative,
                                output logic [31:0] rdata, output logic err);
    int unsigned release_wait = (offset < 0) ? -offset : 0;
    int unsigned start_wait = (offset > 0) ? offset : 0;
    longint      beat;
    meet_hold_status_beat();
    meet_clear_probes();
    meet_beats.delete();
    lock_apb();
    fork
      begin
        wait_cycles(release_wait);
        meet_release_status_beat();
      end
      begin
        wait_cycles(start_wait);
        transfer(write, addr, data, rdata, err);
      end
    join
    apb_lock = 1'b0;
    meet_wait_event(meet_beats, 200, beat);
    if (beat < 0) tb_error("the held status beat was never taken");
    relative = meet_apb_judged[addr] - beat;
  endtask

  // The last job of the block is a status-only job whose beat is held.
  static task automatic at_idle(input int offset, input bit write, input logic [15:0] addr,
                                input logic [31:0] data, output longint relative,
                                output logic [31:0] rdata, output logic err);
    logic [29:0] key;
    meet_truncated_job(key);
    at_beat(offset, write, addr, data, relative, rdata, err);
  endtask

  // Three status-only jobs fill the slots and a fourth job waits in the queue. The first status
  // beat is held, and its slot takes the queued job once it is released.
  static task automatic at_take(input int offset, input bit write, input logic [15:0] addr,
                                input logic [31:0] data, input meet_target_t target,
                                output longint relative, output logic [31:0] rdata,
                                output logic err);
    logic [29:0] key;
    logic [7:0]  tag;
    logic [31:0] word;
    sink.hold = 1'b1;
    repeat (NUM_SLOTS) meet_truncated_job(key);
    new_job(key, tag);
    submit_word(target, tag, word);
    reg_write_ok(ADDR_JOB_SUBMIT, word);
    at_beat(offset, write, addr, data, relative, rdata, err);
  endtask

  // The transfer starts offset cycles after the commit of a matrix that passes. Returns its
  // judging cycle relative to the last cycle of the commit.
  static task automatic at_check(
      input int unsigned offset, input bit write, input logic [15:0] addr, input logic [31:0] data,
      output longint relative, output logic [31:0] rdata, output logic err);
    logic   commit_err;
    longint commit_end;
    meet_clear_probes();
    lock_apb();
    apb.write(ADDR_MATRIX_COMMIT, 32'h1, 4'hF, commit_err);
    commit_end = meet_apb_end[ADDR_MATRIX_COMMIT];
    wait_cycles(offset);
    transfer(write, addr, data, rdata, err);
    apb_lock = 1'b0;
    if (commit_err !== 1'b0) tb_error("MATRIX_COMMIT refused while idle");
    relative = meet_apb_judged[addr] - commit_end;
  endtask

  // The transfer runs gap idle cycles before or after a JOB_SUBMIT. Returns its judging cycle
  // relative to the last cycle of the submit.
  static task automatic at_submit(
      input int unsigned gap, input bit ahead, input bit write, input logic [15:0] addr,
      input logic [31:0] data, input logic [31:0] word, output longint relative,
      output logic [31:0] rdata, output logic err, output logic submit_err);
    meet_clear_probes();
    lock_apb();
    if (ahead) begin
      transfer(write, addr, data, rdata, err);
      wait_cycles(gap);
      apb.write(ADDR_JOB_SUBMIT, word, 4'hF, submit_err);
    end else begin
      apb.write(ADDR_JOB_SUBMIT, word, 4'hF, submit_err);
      wait_cycles(gap);
      transfer(write, addr, data, rdata, err);
    end
    apb_lock = 1'b0;
    relative = meet_apb_judged[addr] - meet_apb_end[ADDR_JOB_SUBMIT];
  endtask

  // Waits for the matrix check to end. Returns MATRIX_STATUS.
  static task automatic check_end(output logic [31:0] status);
    int unsigned polls = 0;
    do begin
      reg_read_ok(ADDR_MATRIX_STATUS, status);
      polls++;
    end while (status[1] && polls < POLL_LIMIT);
    if (status[1]) tb_error("MATRIX_STATUS.CHECKING does not clear");
  endtask

  // Puts the sweep's matrix entry back when a write of it was taken, and commits the matrix.
  static task automatic restore_matrix();
    logic [31:0] status;
    reg_write_ok(ADDR_MATRIX + 16'(4 * meet_entry), meet_image[meet_entry]);
    reg_write_ok(ADDR_MATRIX_COMMIT, 32'h1);
    check_end(status);
    if (status[1:0] != 2'b01) tb_error($sformatf("matrix not valid again (0x%08h)", status));
  endtask

  // The state of the matrix after a transfer on the window or MATRIX_COMMIT, with the block idle
  // and no check running. A write taken must show its value and clear VALID.
  static task automatic check_matrix(input logic [15:0] addr, input logic err, input string what);
    logic [31:0] status;
    logic [31:0] value;
    check_end(status);
    if (addr == ADDR_MATRIX_COMMIT) begin
      if (status[1:0] != 2'b01)
        tb_error($sformatf("%s: MATRIX_STATUS 0x%08h after the check", what, status));
      return;
    end
    reg_read_ok(ADDR_MATRIX + 16'(4 * meet_entry), value);
    if (value[MATRIX_ENTRY_W-1:0] != (err ? meet_image[meet_entry] : meet_other_entry()) ||
        status[0] !== err)
      tb_error($sformatf(
               "%s: pslverr %b, then entry %0d reads 0x%08h and MATRIX_STATUS 0x%08h",
               what,
               err,
               meet_entry,
               value,
               status
               ));
  endtask

  // A job submitted right after a transfer on the matrix. It is refused while VALID is clear,
  // and otherwise decodes on the unchanged matrix. The matrix is then made valid again, and a
  // job refused is submitted again to show it.
  static task automatic submit_after_matrix(input bit refused, input bit restore,
                                            input string what);
    logic [29:0] key;
    logic [7:0]  tag;
    logic [31:0] word;
    logic [31:0] status;
    logic        submit_err;
    new_job(key, tag);
    submit_word(meet_target(ADDR_MATRIX, 0, 0), tag, word);
    reg_write(ADDR_JOB_SUBMIT, word, submit_err);
    if (submit_err !== refused)
      tb_error($sformatf("%s: JOB_SUBMIT after it pslverr %b", what, submit_err));
    settle();
    if (restore) restore_matrix();
    else check_end(status);
    if (!submit_err) return;
    reg_write_ok(ADDR_JOB_SUBMIT, word);
    settle();
  endtask

  // The register after a write with the block idle, and the job that shows it.
  static task automatic check_locked(input meet_target_t target, input logic [31:0] old,
                                     input logic [31:0] data, input logic err, input string what,
                                     input bit run_job);
    logic [31:0] value;
    logic [29:0] key;
    logic [7:0]  tag;
    logic [31:0] word;
    settle();
    reg_read_ok(target.addr, value);
    if (value != (err ? old : data))
      tb_error($sformatf(
               "%s: 0x%04h reads 0x%08h after a write of 0x%08h with pslverr %b, was 0x%08h",
               what,
               target.addr,
               value,
               data,
               err,
               old
               ));
    if (!run_job) return;
    new_job(key, tag);
    submit_word(target, tag, word);
    reg_write_ok(ADDR_JOB_SUBMIT, word);
    settle();
  endtask

  // Offsets of a sweep judged from lead cycles before the event to after cycles after it, given
  // the judging cycle of offset zero.
  static function automatic void window(input longint at, input longint zero, input int lead,
                                        input int after, output int offsets[$]);
    offsets.delete();
    for (longint target = at - lead; target <= at + after; target++)
    offsets.push_back(int'(target - zero));
  endfunction
endclass

// Every trial of a sweep must keep the distance between its start and its judging cycle that the
// first trial set.
function automatic void meet_note_offset(ref longint zero, input int offset, input longint relative,
                                         input string what);
  if (zero == longint'(32'h7FFF_FFFF)) zero = relative - offset;
  else if (relative - offset != zero)
    tb_error($sformatf(
             "%s: a start at %0d was judged at %0d, earlier starts at offset plus %0d",
             what,
             offset,
             relative,
             zero
             ));
endfunction

// Counts the trials judged in the event's cycle and one cycle either side.
function automatic void meet_count_hits(ref int unsigned hits[3], input longint relative,
                                        input longint at);
  if (relative >= at - 1 && relative <= at + 1) hits[relative-at+1]++;
endfunction

function automatic void meet_expect_hits(input string what, input int unsigned hits[3]);
  if (hits[0] == 0 || hits[1] == 0 || hits[2] == 0)
    tb_error($sformatf(
             "%s: judged %0d, %0d and %0d times one cycle before, at and one cycle after the event",
             what,
             hits[0],
             hits[1],
             hits[2]
             ));
  else
    $display(
        "%s: judged %0d, %0d and %0d times before, at and after the event",
        what,
        hits[0],
        hits[1],
        hits[2]
    );
endfunction

task automatic meet_start();
  meet_begin();
  if (read_matrix_file(matrix_path, meet_image) <= 0) tb_error({"cannot read ", matrix_path});
  meet_entry = $urandom_range(meet_image.size() - 1);
endtask

// Leaves the block idle and compares the statistics and interrupt status with the model.
task automatic meet_finish();
  sink.hold = 1'b0;
  meet_trial::settle();
  check_stats();
  $display("meet: jobs OK %0d, erased %0d, uncorrectable %0d, truncated %0d", model.count_status(
           STATUS_OK), model.count_status(STATUS_ERASED), model.count_status(STATUS_UNCORRECTABLE),
           model.count_status(STATUS_TRUNCATED));
endtask

// CALIBRATION
// Reads of STATUS or MATRIX_STATUS are swept across the event. The last read that shows the old
// state is judged in the event's cycle, and the sweeps of writes and commands are judged
// against it.
task automatic meet_calibrate(input meet_event_e kind, input int first, input int last,
                              output longint at, output longint zero);
  meet_calibration_t calibration = '{default: 0};
  meet_target_t      target = meet_target(ADDR_MATRIX, 0, 0);
  logic [31:0]       value;
  logic              err;
  longint            relative;
  bit                is_new;
  string             what;
  what = kind.name();
  zero = longint'(32'h7FFF_FFFF);
  for (int offset = first; offset <= last; offset++) begin
    case (kind)
      MEET_IDLE: begin
        meet_trial::at_idle(offset, 1'b0, ADDR_STATUS, 0, relative, value, err);
        is_new = !value[2];
      end
      MEET_TAKE: begin
        meet_trial::at_take(offset, 1'b0, ADDR_STATUS, 0, target, relative, value, err);
        is_new = value[12:8] == 0;
        if (value[2] !== 1'b1) tb_error("STATUS.BUSY clear with a job queued");
      end
      MEET_PUSH: begin
        logic [29:0] key;
        meet_truncated_job(key);
        meet_trial::at_beat(offset, 1'b0, ADDR_STATUS, 0, relative, value, err);
        is_new = value[20:16] != 0;
      end
      default: begin
        meet_trial::at_check(offset, 1'b0, ADDR_MATRIX_STATUS, 0, relative, value, err);
        is_new = !value[1];
        if (value[1:0] != (is_new ? 2'b01 : 2'b10))
          tb_error($sformatf("MATRIX_STATUS reads 0x%08h during its check", value));
      end
    endcase
    if (err !== 1'b0) tb_error($sformatf("%s: calibration read ended with pslverr", what));
    meet_note_offset(zero, offset, relative, what);
    meet_note_read(calibration, relative, is_new);
    meet_trial::settle();
    if (kind == MEET_CHECK) meet_trial::check_end(value);
  end
  at = meet_event_offset(calibration, what);
endtask

// MATRIX WRITE AND MATRIX_COMMIT MEET THE END OF BUSY
// The matrix entry and MATRIX_COMMIT are refused when judged in or before the cycle in which the
// last job leaves its slot, and taken from the next cycle on.
task automatic test_meet_idle_matrix();
  logic [15:0]  list[2];
  longint       at;
  longint       zero;
  int           offsets[$];
  meet_start();
  meet_calibrate(MEET_IDLE, -4, 8, at, zero);
  list = '{ADDR_MATRIX + 16'(4 * meet_entry), ADDR_MATRIX_COMMIT};
  foreach (list[index]) begin
    int unsigned hits[3] = '{default: 0};
    string       what;
    what = (index == 0) ? "matrix write at idle" : "MATRIX_COMMIT at idle";
    meet_trial::window(at, zero, 3, 2, offsets);
    offsets.shuffle();
    foreach (offsets[n]) begin
      longint      relative;
      logic [31:0] value;
      logic        err;
      meet_trial::at_idle(offsets[n], 1'b1, list[index], meet_other_entry(), relative, value, err);
      meet_count_hits(hits, relative, at);
      if (err !== (relative <= at))
        tb_error($sformatf("%s: judged at %0d, idle after %0d, pslverr %b", what, relative, at, err
                 ));
      if (list[index] == ADDR_MATRIX_COMMIT) begin
        reg_read_ok(ADDR_MATRIX_STATUS, value);
        if (value[1:0] != (err ? 2'b01 : 2'b10))
          tb_error($sformatf("%s: pslverr %b, then MATRIX_STATUS 0x%08h", what, err, value));
        meet_trial::submit_after_matrix(!err, 1'b0, what);
      end else begin
        meet_trial::settle();
        meet_trial::check_matrix(list[index], err, what);
        meet_trial::submit_after_matrix(!err, !err, what);
      end
    end
    meet_expect_hits(what, hits);
  end
  meet_finish();
endtask

// LOCKED WRITES MEET THE END OF BUSY
// Each locked register is toggled by a write swept across the cycle in which the last job leaves
// its slot. A job after it runs on whichever value the register holds.
task automatic test_meet_idle_locked();
  meet_target_t targets[$];
  longint       at;
  longint       zero;
  int           offsets[$];
  meet_start();
  meet_calibrate(MEET_IDLE, -4, 8, at, zero);
  meet_locked_targets(targets);
  foreach (targets[index]) begin
    int unsigned hits[3] = '{default: 0};
    string       what;
    what = $sformatf("write of 0x%04h at idle", targets[index].addr);
    meet_trial::window(at, zero, 2, 2, offsets);
    offsets.shuffle();
    foreach (offsets[n]) begin
      longint      relative;
      logic [31:0] value;
      logic [31:0] old;
      logic [31:0] data;
      logic        err;
      reg_read_ok(targets[index].addr, old);
      data = (old == targets[index].first) ? targets[index].second : targets[index].first;
      meet_trial::at_idle(offsets[n], 1'b1, targets[index].addr, data, relative, value, err);
      meet_count_hits(hits, relative, at);
      if (err !== (relative <= at))
        tb_error($sformatf("%s: judged at %0d, idle after %0d, pslverr %b", what, relative, at, err
                 ));
      meet_trial::check_locked(targets[index], old, data, err, what, 1'b1);
    end
    meet_expect_hits(what, hits);
    reg_write_ok(targets[index].addr, targets[index].first);
  end
  meet_finish();
endtask

// LOCKED WRITES, MATRIX WRITES AND MATRIX_COMMIT MEET A JOB START
// Back to back with a JOB_SUBMIT, a transfer that ends before the submit is taken and one after
// it is refused, and the submitted job runs on the configuration as the transfer left it. One
// APB port cannot judge another transfer within one cycle of the submit's last cycle, so the
// nearest are the transfer ending right before the submit's setup phase and the one starting
// right after its last cycle. Across the cycle in which a queued job enters a slot every such
// transfer is refused, since the block is busy on both sides.
function automatic void meet_start_targets(output meet_target_t targets[$]);
  meet_locked_targets(targets);
  targets.push_back(meet_target(ADDR_MATRIX + 16'(4 * meet_entry), 0, 0));
  targets.push_back(meet_target(ADDR_MATRIX_COMMIT, 0, 0));
endfunction

task automatic test_meet_submit();
  meet_target_t targets[$];
  longint       nearest[2];
  meet_start();
  meet_start_targets(targets);
  nearest = '{-1000, 1000};

  // back to back with the submit
  foreach (targets[index]) begin
    for (int side = 0; side < 2; side++) begin
      for (int unsigned gap = 0; gap < 2; gap++) begin
        meet_target_t target = targets[index];
        bit           matrix = target.addr >= ADDR_MATRIX || target.addr == ADDR_MATRIX_COMMIT;
        string        what;
        longint       relative;
        logic [31:0]  value;
        logic [31:0]  old;
        logic [31:0]  data;
        logic [31:0]  word;
        logic [29:0]  key;
        logic [7:0]   tag;
        logic         err;
        logic         submit_err;
        what =
            $sformatf("0x%04h %0s a submit, gap %0d", target.addr, side ? "after" : "before", gap);
        if (matrix) begin
          old  = meet_image[meet_entry];
          data = meet_other_entry();
          target = meet_target(ADDR_MATRIX, 0, 0);
        end else begin
          reg_read_ok(target.addr, old);
          data = (old == target.first) ? target.second : target.first;
        end
        meet_trial::new_job(key, tag);
        meet_trial::submit_word(target, tag, word);
        meet_trial::at_submit(gap, side == 0, 1'b1, targets[index].addr, data, word, relative,
                              value, err, submit_err);
        if (side == 0 && relative > nearest[0]) nearest[0] = relative;
        if (side == 1 && relative < nearest[1]) nearest[1] = relative;
        if (err !== 1'(side))
          tb_error($sformatf("%s: judged at %0d, pslverr %b", what, relative, err));
        if (submit_err !== 1'(matrix && side == 0))
          tb_error($sformatf("%s: JOB_SUBMIT pslverr %b", what, submit_err));
        if (!matrix) begin
          meet_trial::check_locked(target, old, data, err, what, 1'b0);
        end else begin
          meet_trial::settle();
          meet_trial::check_matrix(targets[index].addr, err, what);
          if (!err) meet_trial::restore_matrix();
        end
      end
    end
    if (!(targets[index].addr >= ADDR_MATRIX || targets[index].addr == ADDR_MATRIX_COMMIT))
      reg_write_ok(targets[index].addr, targets[index].first);
  end
  $display("meet: transfers judged %0d and %0d cycles from the submit's last cycle", nearest[0],
           nearest[1]);
  if (nearest[0] != -4 || nearest[1] != 2)
    tb_error($sformatf(
             "back to back with a submit, transfers judged at %0d and %0d, not -4 and 2",
             nearest[0],
             nearest[1]
             ));
  meet_finish();
endtask

task automatic test_meet_take();
  meet_target_t targets[$];
  longint       at;
  longint       zero;
  int           offsets[$];
  meet_start();
  meet_start_targets(targets);
  meet_calibrate(MEET_TAKE, -4, 8, at, zero);
  foreach (targets[index]) begin
    int unsigned  hits[3] = '{default: 0};
    bit           matrix = targets[index].addr >= ADDR_MATRIX ||
                           targets[index].addr == ADDR_MATRIX_COMMIT;
    meet_target_t target = matrix ? meet_target(ADDR_MATRIX, 0, 0) : targets[index];
    string        what;
    what = $sformatf("0x%04h at a take", targets[index].addr);
    meet_trial::window(at, zero, 1, 1, offsets);
    foreach (offsets[n]) begin
      longint      relative;
      logic [31:0] value;
      logic [31:0] old;
      logic [31:0] data;
      logic        err;
      if (matrix) begin
        data = meet_other_entry();
      end else begin
        reg_read_ok(target.addr, old);
        data = (old == target.first) ? target.second : target.first;
      end
      meet_trial::at_take(offsets[n], 1'b1, targets[index].addr, data, target, relative, value,
                          err);
      meet_count_hits(hits, relative, at);
      if (err !== 1'b1)
        tb_error($sformatf("%s: judged at %0d, take after %0d, not refused", what, relative, at));
      sink.hold = 1'b0;
      if (matrix) begin
        meet_trial::settle();
        meet_trial::check_matrix(targets[index].addr, err, what);
        if (!err) meet_trial::restore_matrix();
      end else begin
        meet_trial::check_locked(target, old, data, err, what, 1'b0);
      end
    end
    meet_expect_hits(what, hits);
  end
  meet_finish();
endtask

// JOB_SUBMIT, MATRIX WRITES AND MATRIX_COMMIT MEET THE END OF A CHECK
// After a matrix write VALID is clear, so a submit is refused until a commit's check passes. A
// submit judged in or before the cycle in which the check ends is refused and one judged after it
// is queued. The matrix window and MATRIX_COMMIT are refused while the check runs.
task automatic test_meet_check();
  logic [15:0] list[3];
  longint      at;
  longint      zero;
  int          offsets[$];
  logic [31:0] value;
  logic        err;
  meet_start();

  // the write clears VALID, and the check must pass before a submit is taken
  reg_write_ok(ADDR_MATRIX + 16'(4 * meet_entry), meet_image[meet_entry]);
  reg_write_ok(ADDR_JOB_KEY, 32'(flow_new_key()));
  reg_write(ADDR_JOB_SUBMIT, 32'h0000_0000, err);
  if (err !== 1'b1) tb_error("JOB_SUBMIT taken between a matrix write and its commit");
  reg_read_ok(ADDR_MATRIX_STATUS, value);
  if (value[1:0] != 2'b00) tb_error($sformatf("MATRIX_STATUS 0x%08h after a matrix write", value));

  // a first commit and its polls place the end of the check
  meet_trial::at_check(0, 1'b0, ADDR_MATRIX_STATUS, 0, zero, value, err);
  meet_trial::check_end(value);
  begin
    longint end_cycle = meet_apb_judged[ADDR_MATRIX_STATUS] - meet_apb_end[ADDR_MATRIX_COMMIT];
    meet_calibrate(MEET_CHECK, int'(end_cycle - zero) - 8, int'(end_cycle - zero) + 2, at, zero);
  end

  list = '{ADDR_JOB_SUBMIT, ADDR_MATRIX + 16'(4 * meet_entry), ADDR_MATRIX_COMMIT};
  foreach (list[index]) begin
    int unsigned hits[3] = '{default: 0};
    string       what;
    what = $sformatf("0x%04h at the end of a check", list[index]);
    meet_trial::window(at, zero, 2, 2, offsets);
    offsets.shuffle();
    foreach (offsets[n]) begin
      longint      relative;
      logic [29:0] key;
      logic [7:0]  tag;
      logic [31:0] data;
      meet_target_t target = meet_target(ADDR_MATRIX, 0, 0);
      meet_trial::new_job(key, tag);
      meet_trial::submit_word(target, tag, data);
      if (list[index] != ADDR_JOB_SUBMIT) data = meet_other_entry();
      reg_write_ok(ADDR_MATRIX + 16'(4 * meet_entry), meet_image[meet_entry]);
      meet_trial::at_check(offsets[n], 1'b1, list[index], data, relative, value, err);
      meet_count_hits(hits, relative, at);
      if (err !== (relative <= at))
        tb_error($sformatf(
                 "%s: judged at %0d, check ends at %0d, pslverr %b", what, relative, at, err));
      if (list[index] == ADDR_JOB_SUBMIT) begin
        // a job taken runs on the committed matrix
        meet_trial::settle();
        meet_trial::check_end(value);
        if (!err && model.jobs[model.jobs.size()-1].tag != tag)
          tb_error($sformatf("%s: the job taken is not the last one submitted", what));
      end else if (list[index] == ADDR_MATRIX_COMMIT) begin
        reg_read_ok(ADDR_MATRIX_STATUS, value);
        if (value[1:0] != (err ? 2'b01 : 2'b10))
          tb_error($sformatf("%s: pslverr %b, then MATRIX_STATUS 0x%08h", what, err, value));
        meet_trial::submit_after_matrix(!err, 1'b0, what);
      end else begin
        meet_trial::check_matrix(list[index], err, what);
        meet_trial::submit_after_matrix(!err, !err, what);
      end
    end
    meet_expect_hits(what, hits);
  end
  meet_finish();
endtask

// A COMPLETION PUSHED IN THE LAST CYCLE OF CPL_POP
// A CPL_POP is swept across the push of a completion, with one entry queued and with none. The
// pop judged in the cycle before the push ends in the push's cycle. Both take effect and the
// pop removes the older entry. With the queue empty, a pop judged in or before the push's cycle
// is refused.
task automatic test_meet_push_pop();
  longint at;
  longint zero;
  int     offsets[$];
  meet_start();
  meet_calibrate(MEET_PUSH, -4, 8, at, zero);
  for (int queued = 0; queued < 2; queued++) begin
    int unsigned hits[3] = '{default: 0};
    bit          last_cycle_hit = 1'b0;
    string       what;
    what = $sformatf("CPL_POP at a push with %0d queued", queued);
    meet_trial::window(at, zero, 3, 2, offsets);
    offsets.shuffle();
    foreach (offsets[n]) begin
      longint      relative;
      logic [29:0] key;
      logic [31:0] value;
      logic [31:0] head;
      logic [31:0] older;
      logic [31:0] status;
      logic        err;
      if (queued == 1) begin
        meet_truncated_job(key);
        wait_idle();
        reg_read_ok(ADDR_CPL_HEAD, older);
      end
      meet_truncated_job(key);
      meet_trial::at_beat(offsets[n], 1'b1, ADDR_CPL_POP, 32'h1, relative, value, err);
      meet_count_hits(hits, relative, at);
      last_cycle_hit |= meet_apb_end[ADDR_CPL_POP] - meet_apb_judged[ADDR_CPL_POP] + relative == at;
      if (err !== (queued == 0 && relative <= at))
        tb_error($sformatf("%s: judged at %0d, push at %0d, pslverr %b", what, relative, at, err));
      wait_idle();
      reg_read_ok(ADDR_STATUS, status);
      reg_read_ok(ADDR_CPL_HEAD, head);
      if (status[20:16] != (err ? 1 : queued) || head == older && queued == 1)
        tb_error($sformatf(
                 "%s: judged at %0d, then CPL_LEVEL %0d and CPL_HEAD 0x%08h (older 0x%08h)",
                 what,
                 relative,
                 status[20:16],
                 head,
                 older
                 ));
      reg_read_ok(ADDR_STAT + 16'(4 * STAT_JOBS_DONE), value);
      if (value != 32'(model.stat[STAT_JOBS_DONE]))
        tb_error($sformatf(
                 "%s: JOBS_DONE %0d, expected %0d", what, value, model.stat[STAT_JOBS_DONE]));
      pop_all();
    end
    meet_expect_hits(what, hits);
    if (!last_cycle_hit) tb_error({what, ": no pop ended in the push's cycle"});
  end
  meet_finish();
endtask

`BS_TEST("meet_idle_matrix", test_meet_idle_matrix)
`BS_TEST("meet_idle_locked", test_meet_idle_locked)
`BS_TEST("meet_submit", test_meet_submit)
`BS_TEST("meet_take", test_meet_take)
`BS_TEST("meet_check", test_meet_check)
`BS_TEST("meet_push_pop", test_meet_push_pop)
