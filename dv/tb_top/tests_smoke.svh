// SMOKE
// A few jobs through the whole block at any circulant size: a hard read, a 3-bit read, and the
// mask step on a defect-map miss and then on a hit. Synthesized netlists of the reduced-size top
// run it as well, so it stays short.
localparam int unsigned SMOKE_STUCK = 8;  // stuck cells of the masked page, all reading wrong

task automatic smoke_expect_step(input step_e step, input bit mask_applied);
  bs_ref_job job = defect_last_job();
  defect_expect_job(job, STATUS_OK, mask_applied, 1'b0);
  if (job.cpl.step != step)
    tb_error($sformatf("%s ended in step %0d, expected %0d", job.describe(), job.cpl.step, step));
endtask

task automatic test_smoke();
  logic [29:0]   key;
  logic [7:0]    tag;
  defect_entry_t entry;
  bs_ref_job     first_masked;
  defect_setup();
  $display("smoke at Z = %0d", Z);

  // hard and 3-bit reads
  flow_job(RBER_HARD, STEP_HARD, STEP_HARD, key, tag);
  wait_idle();
  smoke_expect_step(STEP_HARD, 1'b0);
  flow_job(RBER_SOFT2, STEP_SOFT3, STEP_SOFT3, key, tag);
  wait_idle();
  smoke_expect_step(STEP_SOFT3, 1'b0);

  // mask step on a miss, then on a hit
  key = flow_new_key();
  defect_page(key, 5);
  entry = defect_stuck_entry(key, 5, SMOKE_STUCK, 0);
  defect_write_entry(key, entry);
  flow_submit(flow_new_tag(), key, PAGE_LOWER, STEP_MASK, STEP_MASK);
  wait_idle();
  first_masked = defect_last_job();
  flow_submit(flow_new_tag(), key, PAGE_UPPER, STEP_MASK, STEP_MASK);
  flow_finish();
  defect_expect_job(first_masked, STATUS_OK, 1'b1, 1'b0);
  smoke_expect_step(STEP_MASK, 1'b1);
  if (dram.read_bursts != 1)
    tb_error($sformatf("%0d DRAM reads for one entry, expected 1", dram.read_bursts));
  defect_expect_stat(STAT_DEFECT_MISSES, 1);
  defect_expect_stat(STAT_DEFECT_HITS, 3);
endtask

`BS_TEST("smoke", test_smoke)
