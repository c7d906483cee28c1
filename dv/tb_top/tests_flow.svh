// CHANNEL OPERATING POINTS
// Raw error rates of the flash model at which each read mode is needed, at 20 iterations.
localparam int unsigned RBER_CLEAN = 0;
localparam int unsigned RBER_HARD = 2000;  // hard reads decode
localparam int unsigned RBER_SOFT2 = 12000;  // hard fails, 2-bit soft decodes
localparam int unsigned RBER_SOFT3 = 24000;  // 2-bit fails, 3-bit soft decodes
localparam int unsigned RBER_LOST = 40000;  // every step fails

localparam int unsigned FLOW_TIMEOUT = 12_000;  // SENSE_TIMEOUT of the timeout tests

int unsigned flow_tag_count = 0;
int unsigned flow_key_count = 0;
int unsigned flow_max_busy = 0;
int unsigned flow_serial_base = 0;
int unsigned flow_packet_base = 0;

// Highest number of slots that held a job at once.
always @(posedge clk) begin
  int unsigned busy;
  busy = 0;
  if (model != null) begin
    foreach (model.slot_job[s]) if (model.slot_job[s] != null) busy++;
  end
  if (busy > flow_max_busy) flow_max_busy = busy;
end

// HELPERS
// A random tag that no unfinished job holds.
function automatic logic [7:0] flow_new_tag();
  logic [7:0] tag;
  bit         taken;
  flow_tag_count++;
  do begin
    tag = 8'($urandom);
    taken = 1'b0;
    foreach (model.jobs[i]) begin
      if (model.jobs[i].tag == tag && model.jobs[i].state != JOB_DONE &&
          model.jobs[i].state != JOB_LOST)
        taken = 1'b1;
    end
  end while (taken);
  return tag;
endfunction

function automatic logic [29:0] flow_new_key();
  flow_key_count++;
  return {
    4'(flow_key_count), 12'(flow_key_count >> 4), 12'(flow_key_count * 7), 2'(flow_key_count)
  };
endfunction

task automatic flow_setup(input bit popping = 1'b1);
  require_pool(8);
  load_matrix(matrix_path);
  auto_pop = popping;
  flow_serial_base = model.jobs.size();
  flow_packet_base = sink.packets;
  flow_max_busy = 0;
endtask

// Submits once the job queue has room. The model queue is never shorter than the block's.
task automatic flow_submit(input logic [7:0] tag, input logic [29:0] key,
                           input page_type_e page_type, input step_e first_step,
                           input step_e last_step);
  while (model.queued.size() >= JOB_QUEUE_DEPTH - 1) @(posedge clk);
  submit_ok(tag, key, page_type, first_step, last_step);
endtask

// A job on a fresh codeword of the pool, with its own error rate.
task automatic flow_job(input int unsigned rber_ppm, input step_e first_step = STEP_HARD,
                        input step_e last_step = STEP_MASK, output logic [29:0] key,
                        output logic [7:0] tag);
  key = flow_new_key();
  tag = flow_new_tag();
  flash.set_page(key, $urandom_range(pool_size - 1), rber_ppm);
  flow_submit(tag, key, page_type_e'($urandom_range(3)), first_step, last_step);
endtask

task automatic flow_set_iter_limits(input int unsigned hard, input int unsigned soft2,
                                    input int unsigned soft3, input int unsigned mask);
  reg_write_ok(ADDR_ITER_LIMITS, {2'b0, 6'(mask), 2'b0, 6'(soft3), 2'b0, 6'(soft2), 2'b0, 6'(hard)
               });
endtask

// Random tables that keep the sign convention, with weak entries and erasures mixed in.
task automatic flow_random_tables();
  for (int page_type = 0; page_type < 4; page_type++) begin
    logic [31:0] table_value[3];
    int unsigned size;
    for (int mode = 0; mode < 3; mode++) begin
      size = 2 << mode;
      table_value[mode] = '0;
      for (int index = 0; index < int'(size); index++) begin
        int magnitude = $urandom_range(7, (page_type == 3 && index % 4 == 3) ? 0 : 1);
        int value = (index < int'(size) / 2) ? magnitude : -magnitude;
        table_value[mode][4*index+:4] = 4'(value);
      end
      reg_write_ok(ADDR_LLR_TABLE + 16'(16 * page_type + 4 * mode), table_value[mode]);
    end
  end
endtask

// Programs the tables of the channel note when the file exists. Returns 0 otherwise.
task automatic flow_load_llr_tables(input string path, output bit loaded);
  logic [31:0] entries[$];
  loaded = 1'b0;
  if (read_matrix_file(path, entries) != 12) return;
  foreach (entries[line])
    reg_write_ok(ADDR_LLR_TABLE + 16'(16 * (line / 3) + 4 * (line % 3)), entries[line]);
  loaded = 1'b1;
endtask

task automatic flow_randomize_traffic();
  sink.ready_pct = $urandom_range(95, 25);
  flash.req_ready_pct = $urandom_range(100, 30);
  flash.latency_min = $urandom_range(40);
  flash.latency_max = flash.latency_min + $urandom_range(600);
  flash.gap_pct = $urandom_range(5);
  auto_pop_delay_max = $urandom_range(400, 10);
endtask

// Fails when fewer than the wanted number of finished jobs since the setup match.
task automatic flow_expect_count(input string what, input int unsigned seen,
                                 input int unsigned wanted);
  if (seen < wanted)
    tb_error($sformatf("%s: %0d jobs, the test needs at least %0d", what, seen, wanted));
  else $display("%s: %0d jobs", what, seen);
endtask

function automatic int unsigned flow_count(status_e status, int step = -1);
  int unsigned count = 0;
  foreach (model.jobs[i]) begin
    if (model.jobs[i].serial >= flow_serial_base && model.jobs[i].state == JOB_DONE &&
        model.jobs[i].status == status && (step < 0 || model.jobs[i].cpl.step == step))
      count++;
  end
  return count;
endfunction

task automatic flow_finish();
  wait_idle();
  check_stats();
  $display(
      "flow: %0d OK, %0d erased, %0d uncorrectable, %0d truncated, %0d overrun, %0d timeout, at most %0d slots busy",
      flow_count(STATUS_OK), flow_count(STATUS_ERASED), flow_count(STATUS_UNCORRECTABLE),
      flow_count(STATUS_TRUNCATED), flow_count(STATUS_OVERRUN), flow_count(STATUS_TIMEOUT),
      flow_max_busy);
endtask

// TESTS

// Hard reads end to end with every slot busy, output backpressure and random sense latency.
task automatic test_flow_hard();
  logic [29:0] key;
  logic [7:0]  tag;
  int unsigned count = 24;
  flow_setup();
  flow_randomize_traffic();
  for (int n = 0; n < int'(count); n++) begin
    flow_job(RBER_HARD, STEP_HARD, step_e'($urandom_range(3)), key, tag);
    if (n % 8 == 7) flow_randomize_traffic();
  end
  flow_finish();
  flow_expect_count("hard jobs OK in the hard step", flow_count(STATUS_OK, STEP_HARD), count);
  if (flow_max_busy != NUM_SLOTS)
    tb_error($sformatf("only %0d slots were busy at once", flow_max_busy));
endtask

// Escalation through the soft steps, per-step limits and a job that no step decodes.
task automatic test_flow_escalate();
  logic [29:0] key;
  logic [7:0]  tag;
  int unsigned limit[4] = '{9, 14, 18, 11};
  int unsigned first_serial;
  flow_setup();
  flow_randomize_traffic();
  flow_set_iter_limits(limit[0], limit[1], limit[2], limit[3]);
  reg_write_ok(ADDR_DEC_CFG, 32'h0000_0101);
  for (int n = 0; n < 4; n++) begin
    flow_job(RBER_SOFT2, STEP_HARD, STEP_MASK, key, tag);
    flow_job(RBER_SOFT3, STEP_HARD, STEP_MASK, key, tag);
    flow_job(RBER_SOFT3, STEP_SOFT2, STEP_SOFT3, key, tag);
  end
  flow_job(RBER_LOST, STEP_HARD, STEP_MASK, key, tag);
  flow_job(RBER_LOST, STEP_HARD, STEP_SOFT2, key, tag);
  flow_job(RBER_LOST, STEP_MASK, STEP_MASK, key, tag);
  flow_job(RBER_SOFT2, STEP_HARD, STEP_HARD, key, tag);
  wait_idle();
  check_stats();
  flow_check_fail_iterations(flow_serial_base, limit);

  // limits at both ends of their range
  first_serial = model.jobs.size();
  limit = '{1, 63, 2, 1};
  flow_set_iter_limits(limit[0], limit[1], limit[2], limit[3]);
  for (int n = 0; n < 2; n++) begin
    flow_job(RBER_SOFT2, STEP_HARD, STEP_SOFT2, key, tag);
    flow_job(RBER_LOST, STEP_SOFT2, STEP_MASK, key, tag);
    flow_job(RBER_HARD, STEP_MASK, STEP_MASK, key, tag);
  end
  flow_finish();
  flow_check_fail_iterations(first_serial, limit);
  flow_expect_count("OK in the 2-bit step", flow_count(STATUS_OK, STEP_SOFT2), 3);
  flow_expect_count("OK in the 3-bit step", flow_count(STATUS_OK, STEP_SOFT3), 3);
  flow_expect_count("uncorrectable", flow_count(STATUS_UNCORRECTABLE), 4);
endtask

// A failed decode reports the limit of its own step.
task automatic flow_check_fail_iterations(input int unsigned first_serial,
                                          input int unsigned limit[4]);
  foreach (model.jobs[i]) begin
    bs_ref_job job = model.jobs[i];
    if (job.serial >= first_serial && job.state == JOB_DONE &&
        job.status == STATUS_UNCORRECTABLE && job.crc_failed == 1'b0) begin
      step_e decoded = job.steps_run[job.steps_run.size()-1];
      if (job.cpl.iterations != limit[decoded])
        tb_error($sformatf(
                 "%s failed step %0d with %0d iterations, the limit is %0d",
                 job.describe(),
                 decoded,
                 job.cpl.iterations,
                 limit[decoded]
                 ));
    end
  end
endtask

// Erased pages at and around the threshold, and a page just above it.
task automatic test_flow_erased();
  logic [29:0] key;
  logic [7:0]  tag;
  int unsigned zeros[$] = '{0, 1, 30, 64, 65, 200};
  flow_setup();
  flow_randomize_traffic();
  foreach (zeros[i]) begin
    key = flow_new_key();
    tag = flow_new_tag();
    flash.set_erased(key, zeros[i]);
    flow_submit(tag, key, page_type_e'($urandom_range(3)), step_e'(i % 3), step_e'(i % 3));
  end
  flow_job(RBER_HARD, STEP_HARD, STEP_HARD, key, tag);
  wait_idle();

  reg_write_ok(ADDR_ERASED_THRESHOLD, 32'd500);
  foreach (zeros[i]) zeros[i] = 400 + zeros[i] / 2;
  zeros.push_back(500);
  zeros.push_back(501);
  foreach (zeros[i]) begin
    key = flow_new_key();
    tag = flow_new_tag();
    flash.set_erased(key, zeros[i]);
    flow_submit(tag, key, PAGE_TOP, STEP_HARD, STEP_SOFT2);
  end
  wait_idle();

  // a zero threshold, and an erased-looking read that is not the first of its job
  reg_write_ok(ADDR_ERASED_THRESHOLD, 32'd0);
  for (int n = 0; n < 2; n++) begin
    key = flow_new_key();
    flash.set_erased(key, n);
    flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
  end
  wait_idle();
  reg_write_ok(ADDR_ERASED_THRESHOLD, 32'd64);
  key = flow_new_key();
  flash.set_page(key, 5, RBER_SOFT2);
  flash.add_fault(key, FAULT_NONE);
  flash.add_fault(key, FAULT_ALL_ONES);
  flow_submit(flow_new_tag(), key, PAGE_MIDDLE, STEP_HARD, STEP_SOFT2);
  key = flow_new_key();
  flash.set_page(key, 6, RBER_HARD);
  flash.add_fault(key, FAULT_ALL_ONES);
  flow_submit(flow_new_tag(), key, PAGE_UPPER, STEP_SOFT3, STEP_MASK);
  flow_finish();
  flow_expect_count("erased", flow_count(STATUS_ERASED), 12);
  flow_expect_count("not erased", flow_count(STATUS_UNCORRECTABLE), 5);
endtask

// Truncated, overrun and stray packets, and a stall under the timeout.
task automatic test_flow_sense_errors();
  logic [29:0] key;
  logic [7:0]  tag;
  flow_setup();
  flow_randomize_traffic();
  for (int n = 0; n < 3; n++) begin
    key = flow_new_key();
    flash.add_fault(key, FAULT_TRUNCATE, $urandom_range(860));
    flash.set_page(key, n, RBER_HARD);
    flow_submit(flow_new_tag(), key, PAGE_LOWER, step_e'(n), STEP_MASK);

    key = flow_new_key();
    flash.add_fault(key, FAULT_NONE);
    flash.add_fault(key, FAULT_TRUNCATE, (n == 0) ? 0 : $urandom_range(575));
    flash.set_page(key, n + 1, RBER_SOFT2);
    flow_submit(flow_new_tag(), key, PAGE_MIDDLE, STEP_HARD, STEP_MASK);

    key = flow_new_key();
    flash.add_fault(key, FAULT_OVERRUN, $urandom_range(5, 1));
    flash.set_page(key, n + 2, RBER_HARD);
    flow_submit(flow_new_tag(), key, PAGE_UPPER, step_e'(n), STEP_MASK);

    key = flow_new_key();
    flash.add_fault(key, FAULT_WRONG_TID, n);
    flash.set_page(key, n + 3, RBER_HARD);
    flow_submit(flow_new_tag(), key, PAGE_TOP, STEP_HARD, STEP_MASK);

    key = flow_new_key();
    flash.add_fault(key, FAULT_STALL, $urandom_range(2000, 200));
    flash.set_page(key, n + 4, RBER_HARD);
    flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_MASK);
  end
  flow_finish();
  flow_expect_count("truncated", flow_count(STATUS_TRUNCATED), 6);
  flow_expect_count("overrun", flow_count(STATUS_OVERRUN), 3);
  if (model.stat[STAT_TID_DROPS] < 3) tb_error("stray packets were not all dropped");
  if (flash.drops_sent < 3) tb_error("the flash model sent fewer than 3 stray packets");
endtask

// Timeouts: a late packet, a stall mid-packet, and the late packet of DR6 ahead of the
// next request's own packet in the same slot.
task automatic test_flow_timeout();
  logic [29:0]    key_late;
  logic [29:0]    key_next;
  logic [29:0]    key;
  logic [7:0]     tag;
  bs_ref_job      late_job;
  bs_ref_job      next_job;
  flow_setup();
  reg_write_ok(ADDR_SENSE_TIMEOUT, FLOW_TIMEOUT);

  // DR6: one job at a time, so that the second job takes the slot the first timed out in
  key_late = flow_new_key();
  key_next = flow_new_key();
  flash.set_page(key_late, 1, RBER_HARD);
  flash.set_page(key_next, 2, RBER_HARD);
  flash.add_fault(key_late, FAULT_LATE, 0, 1'b1);
  flow_submit(flow_new_tag(), key_late, PAGE_LOWER, STEP_HARD, STEP_MASK);
  wait_idle();
  flow_submit(flow_new_tag(), key_next, PAGE_LOWER, STEP_HARD, STEP_MASK);
  wait_idle();
  late_job = model.jobs[model.jobs.size()-2];
  next_job = model.jobs[model.jobs.size()-1];
  if (late_job.status != STATUS_TIMEOUT || next_job.status != STATUS_OK)
    tb_error("DR6 jobs did not end as TIMEOUT then OK");
  else if (late_job.slot != next_job.slot)
    tb_error($sformatf("DR6 jobs used slots %0d and %0d", late_job.slot, next_job.slot));
  else if (late_job.record.beats_sent == 0 ||
           late_job.record.start_cycle < next_job.record.accept_cycle ||
           late_job.record.start_cycle >= next_job.record.start_cycle)
    tb_error($sformatf(
             "DR6 late packet sent %0d beats from cycle %0d, new request at %0d, its packet at %0d",
             late_job.record.beats_sent,
             late_job.record.start_cycle,
             next_job.record.accept_cycle,
             next_job.record.start_cycle
             ));
  check_stats();

  // a stall past the timeout in mid-packet, alone
  key = flow_new_key();
  flash.set_page(key, 3, RBER_HARD);
  flash.add_fault(key, FAULT_STALL_TIMEOUT, $urandom_range(280, 1));
  flow_submit(flow_new_tag(), key, PAGE_MIDDLE, STEP_HARD, STEP_MASK);
  wait_idle();
  check_stats();

  // late reads among other traffic, and a late read of a later step
  flow_randomize_traffic();
  flash.latency_max = 300;
  for (int n = 0; n < 4; n++) begin
    key = flow_new_key();
    flash.set_page(key, 4 + n, (n == 3) ? RBER_SOFT2 : RBER_HARD);
    if (n == 3) flash.add_fault(key, FAULT_NONE);
    flash.add_fault(key, FAULT_LATE);
    flow_submit(flow_new_tag(), key, PAGE_UPPER, STEP_HARD, STEP_MASK);
    flow_job(RBER_HARD, STEP_HARD, STEP_MASK, key, tag);
  end
  flow_finish();
  flow_expect_count("timed out", flow_count(STATUS_TIMEOUT), 6);
endtask

// DR3: a job that starts at the mask step in a slot just freed by another codeword.
task automatic test_flow_mask_start();
  logic [29:0] key;
  logic [7:0]  tag;
  flow_setup();
  flow_randomize_traffic();
  for (int n = 0; n < 4; n++) begin
    flow_job(RBER_HARD, STEP_HARD, STEP_HARD, key, tag);
    wait_idle();
    flow_job((n == 3) ? RBER_LOST : RBER_SOFT3, STEP_MASK, STEP_MASK, key, tag);
    wait_idle();
  end

  // the 3-bit step failing leaves no new read for the mask step
  for (int n = 0; n < 2; n++) begin
    flow_job(RBER_LOST, STEP_SOFT3, STEP_MASK, key, tag);
    flow_job(RBER_SOFT3, STEP_SOFT3, STEP_MASK, key, tag);
    flow_job(RBER_HARD, STEP_MASK, STEP_MASK, key, tag);
  end
  flow_finish();
  flow_expect_count("OK in the mask step", flow_count(STATUS_OK, STEP_MASK), 5);
  flow_expect_count("uncorrectable in the mask step", flow_count(STATUS_UNCORRECTABLE, STEP_MASK),
                    3);
  foreach (model.jobs[i]) begin
    bs_ref_job job = model.jobs[i];
    if (job.serial >= flow_serial_base && job.first_step == STEP_SOFT3 && job.reads != 1)
      tb_error($sformatf("%s made %0d reads", job.describe(), job.reads));
  end
endtask

// Firmware leaves the completion queue full while more jobs finish.
task automatic test_flow_cpl_full();
  logic [29:0] key;
  logic [7:0]  tag;
  logic [31:0] status;
  int unsigned count = 22;
  longint      start;
  flow_setup(1'b0);
  flow_randomize_traffic();
  for (int n = 0; n < int'(count); n++) flow_job(RBER_HARD, STEP_HARD, STEP_MASK, key, tag);

  // every slot ends up holding a finished job behind the full queue
  start = cycle;
  do begin
    wait_cycles(500);
    reg_read_ok(ADDR_STATUS, status);
  end while (!(status[20:16] == CPL_QUEUE_DEPTH && model.outstanding() <=
               count - CPL_QUEUE_DEPTH - NUM_SLOTS) && cycle - start < 1_500_000);
  if (status[20:16] != CPL_QUEUE_DEPTH)
    tb_error($sformatf("CPL_LEVEL stays at %0d", status[20:16]));
  wait_cycles(3000);
  reg_read_ok(ADDR_STATUS, status);
  if (!status[2]) tb_error("STATUS.BUSY clear while slots wait for completion room");
  if (status[20:16] != CPL_QUEUE_DEPTH) tb_error("completion queue level changed without a pop");
  if (sink.packets - flow_packet_base > CPL_QUEUE_DEPTH + NUM_SLOTS)
    tb_error("more packets sent than the completion queue and slots can hold");

  // pops release the slots one by one
  for (int n = 0; n < 6; n++) begin
    logic [31:0] entry;
    bit          got;
    pop_completion(entry, got);
    wait_cycles($urandom_range(300));
  end
  auto_pop = 1'b1;
  flow_finish();
  if (pops != count) tb_error($sformatf("%0d completions popped, %0d jobs submitted", pops, count));
endtask

// Two jobs on one codeword with one tag, and one tag used while its first job is active.
task automatic test_flow_same_codeword();
  logic [29:0] key;
  logic [7:0]  tag;
  flow_setup();
  flow_randomize_traffic();
  for (int n = 0; n < 3; n++) begin
    key = flow_new_key();
    tag = flow_new_tag();
    flash.set_page(key, n, (n == 2) ? RBER_SOFT2 : RBER_HARD);
    flow_submit(tag, key, PAGE_LOWER, STEP_HARD, STEP_MASK);
    flow_submit(tag, key, PAGE_LOWER, step_e'(n), STEP_MASK);
  end
  flow_finish();
  flow_expect_count("OK", flow_count(STATUS_OK), 6);
endtask

// Matrix window reads back to back, from a process that does not take the harness's bus lock.
// Each read has wait states, so a reset that starts after its setup phase meets it.
task automatic flow_bus_traffic(int unsigned count);
  logic [31:0] value;
  logic        err;
  for (int n = 0; n < count; n++) apb.read(ADDR_MATRIX + 16'(4 * n), value, err);
endtask

task automatic flow_wait_matrix_setup();
  do @(posedge clk); while (!(psel === 1'b1 && penable === 1'b0 && paddr >= ADDR_MATRIX));
endtask

task automatic flow_check_release(string what);
  if (!apb.release_on_time)
    tb_error({what, " did not start its setup phase in the first cycle after reset"});
endtask

// Reset alone, then an APB access and a sense beat in the first cycle after it.
task automatic test_flow_reset_idle();
  logic [29:0] key;
  logic [7:0]  tag;
  logic [31:0] value;
  logic        err;
  flow_setup();
  for (int n = 0; n < 3; n++) flow_job(RBER_HARD, STEP_HARD, STEP_MASK, key, tag);
  flow_finish();

  // Another process keeps the bus busy across each reset below, so the transfer at release has
  // to take the first cycle from a transfer that sits in the reset.
  flash.beat_at_release = 1'b1;
  fork
    flow_bus_traffic(40);
    begin
      flow_wait_matrix_setup();
      fork
        reset_dut($urandom_range(20, 1));
        apb.read_at_release(16'h0000, value, err);
      join
    end
  join
  flow_check_release("ID read");
  if (err !== 1'b0 || value != 32'h4253_4C44)
    tb_error($sformatf("ID read in the first cycle after reset gives 0x%08h err %b", value, err));
  if (apb.cancelled == 0) tb_error("no transfer sat in the first reset");
  reg_read_ok(ADDR_STATUS, value);
  if (value[0] || value[2] || value[12:8] != 0 || value[20:16] != 0)
    tb_error($sformatf("STATUS after reset is 0x%08h", value));
  submit_job(flow_new_tag(), flow_new_key(), 2'd0, 2'd0, 2'd3, 1'b0, err);
  if (err !== 1'b1) tb_error("JOB_SUBMIT accepted after reset without a matrix commit");
  wait_cycles(200);
  check_stats();
  if (model.stat[STAT_TID_DROPS] != 1) tb_error("the stray beat at reset release was not counted");

  // a second reset while the flush is still open
  flash.ack_flush_enable = 1'b0;
  reset_dut(2);
  wait_cycles($urandom_range(200, 20));
  if (sense_flush_req !== 1'b1) tb_error("sense_flush_req not held while the flush is open");
  flash.ack_flush_enable = 1'b1;
  fork
    flow_bus_traffic(40);
    begin
      flow_wait_matrix_setup();
      fork
        reset_dut(3);
        apb.write_at_release(ADDR_IRQ_ENABLE, 32'h0000_0005, 4'hF, err);
      join
      flow_check_release("IRQ_ENABLE write");
      if (err !== 1'b0) tb_error("IRQ_ENABLE write in the first cycle after reset refused");
    end
  join
  if (apb.cancelled < 2) tb_error("no transfer sat in the second reset");
  reg_read_ok(ADDR_IRQ_ENABLE, value);
  if (value != 32'h0000_0005) tb_error($sformatf("IRQ_ENABLE reads 0x%08h after its write", value));
  reg_write_ok(ADDR_IRQ_ENABLE, 32'h0);
  wait_cycles(50);

  flow_setup();
  for (int n = 0; n < 4; n++) flow_job(RBER_HARD, STEP_HARD, STEP_MASK, key, tag);
  flow_finish();
endtask

// Resets of one cycle with an output beat waiting and with a sense packet in flight.
task automatic test_flow_reset_short();
  logic [29:0] key;
  logic [7:0]  tag;
  flow_setup();
  for (int round = 0; round < 2; round++) begin
    flow_randomize_traffic();
    for (int n = 0; n < 6; n++) flow_job(RBER_HARD, STEP_HARD, STEP_MASK, key, tag);
    wait_cycles($urandom_range(3000, 500));
    if (round == 0) begin
      sink.hold = 1'b1;
      for (int n = 0; n < 50_000 && m_out_tvalid !== 1'b1; n++) @(posedge clk);
      if (m_out_tvalid !== 1'b1) tb_error("no output beat waited before the reset");
    end else begin
      for (int n = 0; n < 50_000 && flash.active == null; n++) @(posedge clk);
      if (flash.active == null) tb_error("no sense packet in flight before the reset");
    end
    wait_cycles($urandom_range(20));
    reset_dut(1);
    sink.hold = 1'b0;
    wait_cycles(20);
    flow_setup();
    for (int n = 0; n < 3; n++) flow_job(RBER_HARD, STEP_HARD, STEP_MASK, key, tag);
    flow_finish();
  end
endtask

// Reset with jobs active, packets in flight and the output stalled. Old packets come back in
// the flush window and must not reach the new jobs, which reuse the same slots and generations.
task automatic test_flow_reset_traffic();
  logic [29:0] key;
  logic [7:0]  tag;
  int unsigned old_sent;
  flow_setup();

  // requests held back at the flash controller across the reset
  flash.latency_min = 20_000;
  flash.latency_max = 20_000;
  for (int n = 0; n < 3; n++) flow_job(RBER_HARD, STEP_HARD, STEP_MASK, key, tag);
  wait_cycles(2000);
  if (flash.pending.size() != NUM_SLOTS) tb_error("the first requests are not all outstanding");
  flash.flush_deliver_old = NUM_SLOTS;
  old_sent = flash.packets_sent;
  reset_dut(4);
  flash.latency_min = 0;
  flash.latency_max = 200;
  wait_cycles(100);
  flow_setup();
  for (int n = 0; n < 3; n++) flow_job(RBER_HARD, STEP_HARD, STEP_MASK, key, tag);
  flow_finish();
  if (flash.packets_sent - old_sent < 2 * NUM_SLOTS) tb_error("old packets were not delivered");
  if (model.stat[STAT_TID_DROPS] != NUM_SLOTS)
    tb_error($sformatf(
             "%0d packets dropped after reset, expected %0d", model.stat[STAT_TID_DROPS], NUM_SLOTS
             ));

  // mid-traffic, with the output stalled and a packet in flight
  for (int round = 0; round < 3; round++) begin
    flash.flush_deliver_old = $urandom_range(2);
    flow_randomize_traffic();
    for (int n = 0; n < 8; n++)
    flow_job((n % 3 == 0) ? RBER_SOFT2 : RBER_HARD, STEP_HARD, STEP_MASK, key, tag);
    wait_cycles($urandom_range(12_000, 3000));
    sink.hold = 1'b1;
    for (int n = 0; n < 5000 && flash.active == null; n++) @(posedge clk);
    wait_cycles($urandom_range(100));
    if (flash.active == null) $display("reset round %0d: no sense packet in flight", round);
    reset_dut($urandom_range(10, 2));
    sink.hold = 1'b0;
    wait_cycles(50);
    flow_setup();
    for (int n = 0; n < 4; n++) flow_job(RBER_HARD, STEP_HARD, STEP_MASK, key, tag);
    flow_finish();
  end
endtask

// Back-to-back hard decodes at 10 iterations without early termination.
task automatic test_throughput_top();
  logic [29:0] key;
  logic [7:0]  tag;
  int unsigned count = 12;
  int unsigned skip = 3;
  longint      first_end;
  longint      last_end;
  real         per_codeword;
  int unsigned first_packet;
  flow_setup();
  flow_set_iter_limits(10, 10, 10, 10);
  reg_write_ok(ADDR_DEC_CFG, 32'h0000_0001);
  sink.ready_pct = 100;
  flash.req_ready_pct = 100;
  flash.latency_min = 2;
  flash.latency_max = 8;
  flash.gap_pct = 0;
  auto_pop_delay_max = 50;
  first_packet = sink.captured.size();
  for (int n = 0; n < int'(count); n++) flow_job(RBER_HARD, STEP_HARD, STEP_HARD, key, tag);
  flow_finish();
  flow_expect_count("OK", flow_count(STATUS_OK, STEP_HARD), count);
  if (sink.captured.size() - first_packet == count) begin
    first_end = sink.captured[first_packet+skip-1].end_cycle;
    last_end = sink.captured[first_packet+count-1].end_cycle;
    per_codeword = real'(last_end - first_end) / real'(count - skip);
    $display("throughput: %0.1f cycles per codeword over %0d codewords (budget 6547)",
             per_codeword, count - skip);
    if (per_codeword > 6547.0)
      tb_error($sformatf("%0.1f cycles per codeword is over the budget of 6547", per_codeword));
  end else begin
    tb_error("throughput run lost packets");
  end
endtask

// A random mix of steps, rates, faults, erased pages, tables and learn enables.
task automatic test_flow_random();
  logic [29:0] key;
  logic [7:0]  tag;
  logic        err;
  int unsigned count = 36;
  int unsigned rates[5] = '{RBER_CLEAN, RBER_HARD, RBER_SOFT2, RBER_SOFT3, RBER_LOST};
  flow_setup();
  reg_write_ok(ADDR_SENSE_TIMEOUT, 4 * FLOW_TIMEOUT);
  flow_set_iter_limits($urandom_range(20, 5), $urandom_range(20, 5), $urandom_range(25, 8),
                       $urandom_range(20, 5));
  reg_write_ok(ADDR_DEC_CFG, {
               23'h0, 1'($urandom), 4'h0, ($urandom_range(9) == 0) ? 4'd15 : 4'($urandom_range(2))
               });
  flow_random_tables();
  for (int n = 0; n < int'(count); n++) begin
    step_e first_step = step_e'($urandom_range(3));
    step_e last_step = step_e'($urandom_range(3, first_step));
    int unsigned pick = $urandom_range(99);
    key = flow_new_key();
    tag = flow_new_tag();
    if (pick < 8) flash.set_erased(key, $urandom_range(80));
    else flash.set_page(key, $urandom_range(pool_size - 1), rates[$urandom_range(4)]);
    pick = $urandom_range(99);
    if (pick < 6) flash.add_fault(key, FAULT_TRUNCATE, $urandom_range(900));
    else if (pick < 12) flash.add_fault(key, FAULT_OVERRUN, $urandom_range(3, 1));
    else if (pick < 18) flash.add_fault(key, FAULT_WRONG_TID, $urandom_range(1));
    else if (pick < 22) flash.add_fault(key, FAULT_STALL, $urandom_range(3000, 100));
    if (n % 6 == 0) flow_randomize_traffic();
    while (model.queued.size() >= JOB_QUEUE_DEPTH - 1) @(posedge clk);
    submit_job(tag, key, 2'($urandom_range(3)), first_step, last_step, 1'($urandom), err);
    if (err !== 1'b0) tb_error("JOB_SUBMIT refused");
  end
  flow_finish();
  $display("flash: %0d faults left, %0d strays and late packets dropped", flash.faults.size(),
           flash.drops_sent);
endtask

// Short timeouts, scarce ready on every port, every fault, and resets under traffic.
task automatic test_flow_stress();
  logic [29:0] key;
  logic [7:0]  tag;
  logic        err;
  int unsigned rates[5] = '{RBER_CLEAN, RBER_HARD, RBER_SOFT2, RBER_SOFT3, RBER_LOST};
  int unsigned ready_choice[4] = '{3, 20, 60, 100};
  flow_setup();
  for (int round = 0; round < 4; round++) begin
    reg_write_ok(ADDR_SENSE_TIMEOUT, $urandom_range(4000, 300));
    flow_set_iter_limits($urandom_range(12, 1), $urandom_range(12, 1), $urandom_range(16, 1),
                         $urandom_range(12, 1));
    reg_write_ok(ADDR_ERASED_THRESHOLD, (round == 3) ? 32'hFFFF : $urandom_range(100));
    for (int n = 0; n < 16; n++) begin
      step_e       first_step = step_e'($urandom_range(3));
      step_e       last_step = step_e'($urandom_range(3, first_step));
      int unsigned pick = $urandom_range(99);
      if (n % 4 == 0) begin
        sink.ready_pct = ready_choice[$urandom_range(3)];
        flash.req_ready_pct = ready_choice[$urandom_range(3)];
        flash.latency_min = $urandom_range(100);
        flash.latency_max = flash.latency_min + $urandom_range(3000);
        flash.gap_pct = $urandom_range(20);
      end
      key = flow_new_key();
      tag = flow_new_tag();
      if (pick < 10) flash.set_erased(key, $urandom_range(120));
      else flash.set_page(key, $urandom_range(pool_size - 1), rates[$urandom_range(4)]);
      pick = $urandom_range(99);
      if (pick < 8) flash.add_fault(key, FAULT_TRUNCATE, $urandom_range(900));
      else if (pick < 16) flash.add_fault(key, FAULT_OVERRUN, $urandom_range(4, 1));
      else if (pick < 24) flash.add_fault(key, FAULT_WRONG_TID, $urandom_range(1));
      else if (pick < 30) flash.add_fault(key, FAULT_STALL, $urandom_range(1000, 10));
      else if (pick < 36) flash.add_fault(key, FAULT_LATE);
      else if (pick < 40) flash.add_fault(key, FAULT_STALL_TIMEOUT, $urandom_range(800));
      else if (pick < 44) flash.add_fault(key, FAULT_ALL_ONES);
      while (model.queued.size() >= JOB_QUEUE_DEPTH - 1) @(posedge clk);
      submit_job(tag, key, 2'($urandom_range(3)), first_step, last_step, 1'($urandom), err);
      if (err !== 1'b0) tb_error("JOB_SUBMIT refused");
    end
    if (round == 1 || round == 2) begin
      wait_cycles($urandom_range(40_000, 100));
      flash.flush_deliver_old = $urandom_range(3);
      reset_dut($urandom_range(6, 2));
      wait_cycles($urandom_range(30));
      flow_setup();
    end else begin
      flow_finish();
    end
  end
  flow_finish();
endtask

// Generation numbers wrap past 63 with one slot in use, with stale identifiers around the wrap.
task automatic test_flow_generation_wrap();
  logic [29:0] key;
  logic [7:0]  tag;
  int unsigned count = 140;
  flow_setup();
  flash.latency_max = 40;
  for (int n = 0; n < int'(count); n++) begin
    key = flow_new_key();
    if (n % 16 == 5) flash.set_page(key, n % pool_size, RBER_HARD);
    else flash.set_erased(key, $urandom_range(20));
    if (n % 7 == 3 || n > 60 && n < 70) flash.add_fault(key, FAULT_WRONG_TID, 1);
    flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_HARD, STEP_HARD);
    wait_idle();
  end
  flow_finish();
  foreach (model.slot_gen[slot]) $display("slot %0d generation %0d", slot, model.slot_gen[slot]);
  if (flash.requests < 66) tb_error("too few requests to wrap a generation");
endtask

// The Gaussian threshold-voltage channel with stuck cells, on TLC and QLC pages.
task automatic test_flow_gaussian();
  logic [29:0] key;
  logic [7:0]  tag;
  bit          tables;
  real         wear[4] = '{2.2, 2.9, 3.3, 3.46};
  flow_setup();
  flow_load_llr_tables("dv/tests/cases/llr_tables.hex", tables);
  if (!tables) $display("channel tables not found, running with the reset tables");
  flash.channel = CHANNEL_GAUSSIAN;
  flow_randomize_traffic();
  for (int n = 0; n < 12; n++) begin
    bit qlc = n % 2;
    key = flow_new_key();
    flash.set_cell_page(key, $urandom_range(pool_size - 1), qlc, wear[n/3%4] * (qlc ? 0.5 : 1.0));
    for (int stuck_count = 0; stuck_count < 32; stuck_count++)
    flash.add_stuck_level(key, $urandom_range(CODE_BITS - 1), $urandom_range(qlc ? 15 : 7));
    flow_submit(flow_new_tag(), key, page_type_e'(qlc ? $urandom_range(3) : $urandom_range(2)),
                STEP_HARD, STEP_MASK);
  end
  flow_finish();
  flash.channel = CHANNEL_SIMPLE;
  flow_expect_count("OK", flow_count(STATUS_OK), 5);
endtask

// TEST PROCESSES
`BS_TEST("flow_hard", test_flow_hard)
`BS_TEST("flow_escalate", test_flow_escalate)
`BS_TEST("flow_erased", test_flow_erased)
`BS_TEST("flow_sense_errors", test_flow_sense_errors)
`BS_TEST("flow_timeout", test_flow_timeout)
`BS_TEST("flow_mask_start", test_flow_mask_start)
`BS_TEST("flow_cpl_full", test_flow_cpl_full)
`BS_TEST("flow_same_codeword", test_flow_same_codeword)
`BS_TEST("flow_reset_idle", test_flow_reset_idle)
`BS_TEST("flow_reset_traffic", test_flow_reset_traffic)
`BS_TEST("flow_reset_short", test_flow_reset_short)
`BS_TEST("flow_random", test_flow_random)
`BS_TEST("flow_generation_wrap", test_flow_generation_wrap)
`BS_TEST("flow_gaussian", test_flow_gaussian)
`BS_TEST("flow_stress", test_flow_stress)
`BS_TEST("throughput_top", test_throughput_top)
