// Read faults at the read of every step, and CRC failures after the hard step.
task automatic test_flow_step_faults();
  logic [29:0] key;
  logic [29:0] masked_key;
  int unsigned ends[status_e];
  fault_e      kinds[3] = '{FAULT_TRUNCATE, FAULT_OVERRUN, FAULT_LATE};
  flow_setup();
  flow_randomize_traffic();
  defect_config(DEFECT_TEST_BASE, 10);
  reg_write_ok(ADDR_SENSE_TIMEOUT, FLOW_TIMEOUT);

  // a faulty read at each step, earlier reads clean and undecodable
  for (int step = STEP_HARD; step <= STEP_MASK; step++) begin
    foreach (kinds[k]) begin
      key = flow_new_key();
      flash.set_page(key, step * 3 + k, RBER_LOST);
      if (step == STEP_MASK) begin
        flash.add_fault(key, kinds[k], (kinds[k] == FAULT_TRUNCATE) ? $urandom_range(860) : 2);
        flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_MASK, STEP_MASK);
      end else begin
        for (int clean = STEP_HARD; clean < step; clean++) flash.add_fault(key, FAULT_NONE);
        flash.add_fault(key, kinds[k], (kinds[k] == FAULT_TRUNCATE) ? $urandom_range(280) : 2);
        flow_submit(flow_new_tag(), key, PAGE_MIDDLE, STEP_HARD, STEP_MASK);
      end
    end
  end
  flow_finish();
  foreach (model.jobs[i]) begin
    bs_ref_job job = model.jobs[i];
    if (job.serial >= flow_serial_base) ends[job.status]++;
  end
  flow_expect_count("truncated", ends[STATUS_TRUNCATED], 4);
  flow_expect_count("overrun", ends[STATUS_OVERRUN], 4);
  flow_expect_count("timed out", ends[STATUS_TIMEOUT], 4);

  // An all-ones read after the first decodes to the all-ones word, whose CRC-32 fails. The 3-bit
  // planes are all ones too, so the masked decode of the last job fails its CRC-32 as well.
  flow_serial_base = model.jobs.size();
  for (int step = STEP_SOFT2; step <= STEP_SOFT3; step++) begin
    key = flow_new_key();
    flash.set_page(key, 20 + step, RBER_LOST);
    for (int clean = STEP_HARD; clean < step; clean++) flash.add_fault(key, FAULT_NONE);
    flash.add_fault(key, FAULT_ALL_ONES);
    if (step == STEP_SOFT3) begin
      masked_key = key;
      defect_write_entry(key, defect_stuck_entry(key, 20 + step, 24, 0));
    end
    flow_submit(flow_new_tag(), key, PAGE_UPPER, STEP_HARD,
                step_e'((step == STEP_SOFT3) ? STEP_MASK : step));
  end
  flow_finish();
  foreach (model.jobs[i]) begin
    bs_ref_job job = model.jobs[i];
    if (job.serial < flow_serial_base) continue;
    if (job.status != STATUS_UNCORRECTABLE || !job.cpl.flags.crc_failed ||
        job.cpl.flags.mask_applied != (job.key == masked_key))
      tb_error($sformatf(
               "%s ends 0x%08h, expected uncorrectable with the CRC failed", job.describe(), job.cpl
               ));
  end
endtask

// A corrupted entry answered around a 3-bit decode that passes: before it ends, between its end
// and the status beat, and after the job has left its slot. The job ends OK in the 3-bit step
// without a mask, and only the model's timing decides the defect-bad flag.
task automatic test_defect_bad_after_pass();
  logic [29:0]  key;
  entry_beats_t beats;
  int unsigned  flagged = 0;
  defect_setup();
  sink.ready_pct = 100;
  flash.gap_pct = 0;
  for (int n = 0; n < 10; n++) begin
    key = flow_new_key();
    defect_page(key, n, RBER_CLEAN);
    encode_entry(defect_stuck_entry(key, n, 16, 0), beats);
    defect_corrupt(beats, CORRUPT_FLIP, n % ENTRY_BEATS);
    defect_write_beats(model.key_entry_address(key), beats);
    dram.set_latency(200 + 300 * n, 200 + 300 * n);
    flow_submit(flow_new_tag(), key, PAGE_MIDDLE, STEP_SOFT3, STEP_MASK);
    wait_idle();
    if (defect_last_job().status != STATUS_OK || defect_last_job().cpl.step != STEP_SOFT3 ||
        defect_last_job().cpl.flags.mask_applied)
      tb_error($sformatf(
               "%s ends 0x%08h, expected OK in the 3-bit step without a mask",
               defect_last_job().describe(),
               defect_last_job().cpl
               ));
    flagged += defect_last_job().cpl.flags.defect_bad;
  end
  flow_finish();

  // the sweep must place results on both sides of the status beat
  $display("defect-bad flag on %0d of 10 jobs", flagged);
  if (flagged == 0 || flagged == 10) tb_error("every result fell on one side of the status beat");
endtask

`BS_TEST("flow_step_faults", test_flow_step_faults)
`BS_TEST("defect_bad_after_pass", test_defect_bad_after_pass)
