// WRITE-BACK SCOREBOARD
int unsigned learn_writes_seen = 0;

always @(posedge clk) begin
  if (model != null) begin
    while (learn_writes_seen < dram.write_log.size()) begin
      model.observe_entry_write(dram.write_log[learn_writes_seen].addr,
                                dram.write_log[learn_writes_seen].data,
                                dram.write_log[learn_writes_seen].resp != 2'b00);
      learn_writes_seen++;
    end
  end
end

// DEFECT TABLE
// Places an entry in DRAM behind the block's back, as firmware would at power-up.
task automatic learn_dram_put(input logic [29:0] key, input entry_beats_t beats);
  logic [39:0] address = model.entry_address(key);
  dram.preload_entry(address, beats);
  model.dram_image[address] = beats;
endtask

// The entry the learner leaves once every stuck cell of a page is promoted.
task automatic learn_preload_promoted(input logic [29:0] key, input int unsigned position[$],
                                      input int unsigned level[$], input page_type_e page_type);
  bit           stuck[$];
  learn_entry_t entry;
  foreach (level[i]) stuck.push_back(flash.level_bit(level[i], page_type, 3));
  entry = learn_promoted_entry(key, position, stuck, model.learn_cfg_word[11:8]);
  learn_dram_put(key, learn_encode(entry));
endtask

// MASK-ASSISTED FER
localparam int unsigned MASK_FER_SEED = 32'h7A5C_0000;  // noise of frame n is seeded MASK_FER_SEED + n
localparam int unsigned MASK_FER_STUCK = 32;

// Stuck cells of frame n, drawn from a seed of their own so that every run places them alike.
task automatic mask_fer_stuck(input int unsigned frame, output int unsigned position[$],
                              output int unsigned level[$]);
  bit taken[int unsigned];
  process::self().srandom(MASK_FER_SEED + frame + 32'h0100_0000);
  position.delete();
  level.delete();
  while (position.size() < MASK_FER_STUCK) begin
    int unsigned candidate = $urandom_range(CODE_BITS - 1);
    if (taken.exists(candidate)) continue;
    taken[candidate] = 1'b1;
    position.push_back(candidate);
  end
  position.sort();
  foreach (position[i]) level.push_back($urandom_range(7));
endtask

// Frames FRAME_FIRST to FRAME_FIRST + FRAME_COUNT - 1 on the TLC middle page at wear WEAR, each
// with 32 stuck cells. MASK_FER=plain runs 3-bit jobs. MASK_FER=mask preloads each frame's
// promoted entry and runs jobs that start and end at the mask step.
task automatic test_mask_fer();
  string       mode = "plain";
  string       out_path = "";
  int unsigned first = 0;
  int unsigned count = 100;
  real         wear = 3.30;
  bit          masked;
  bit          tables;
  int          handle = 0;
  int unsigned failures = 0;
  int unsigned serial_of[int unsigned];
  void'($value$plusargs("MASK_FER=%s", mode));
  void'($value$plusargs("FRAME_FIRST=%d", first));
  void'($value$plusargs("FRAME_COUNT=%d", count));
  void'($value$plusargs("WEAR=%f", wear));
  void'($value$plusargs("FER_OUT=%s", out_path));
  masked = mode == "mask";
  if (mode != "plain" && !masked) tb_error({"MASK_FER must be plain or mask, not ", mode});
  if (first + count > 1024) tb_error("frames past 1023 would share defect entries");

  flow_setup();
  flow_load_llr_tables("dv/tests/cases/llr_tables.hex", tables);
  if (!tables) tb_error("channel tables not found");
  flow_set_iter_limits(20, 20, 20, 20);
  flash.channel = CHANNEL_GAUSSIAN;
  flash.latency_min = 2;
  flash.latency_max = 40;
  flash.gap_pct = 0;
  flash.req_ready_pct = 100;
  sink.ready_pct = 100;
  auto_pop_delay_max = 50;

  for (int unsigned n = first; n < first + count; n++) begin
    logic [29:0] key = 30'(n);  // keys under 1024 have entries of their own at every table size
    int unsigned position[$];
    int unsigned level[$];
    mask_fer_stuck(n, position, level);
    flash.set_cell_page(key, n % pool_size, 1'b0, wear);
    flash.set_noise_seed(key, MASK_FER_SEED + n);
    foreach (position[i]) flash.add_stuck_level(key, position[i], level[i]);
    if (masked) learn_preload_promoted(key, position, level, PAGE_MIDDLE);
    serial_of[n] = model.jobs.size();
    if (masked) flow_submit(8'(n), key, PAGE_MIDDLE, STEP_MASK, STEP_MASK);
    else flow_submit(8'(n), key, PAGE_MIDDLE, STEP_SOFT3, STEP_SOFT3);
  end
  flow_finish();

  if (out_path != "") begin
    handle = $fopen(out_path, "w");
    if (handle == 0) tb_error({"cannot write ", out_path});
  end
  foreach (serial_of[n]) begin
    bs_ref_job job = model.jobs[serial_of[n]];
    bit ok = job.state == JOB_DONE && job.status == STATUS_OK;
    if (masked && ok && !job.cpl.flags.mask_applied)
      tb_error($sformatf("frame %0d decoded without its mask", n));
    if (!ok) failures++;
    if (handle != 0) $fdisplay(handle, "%0d %0d %0d %0d", n, ok, job.cpl.iterations,
                               job.cpl.flags.mask_applied);
  end
  if (handle != 0) $fclose(handle);
  $display("mask fer: %s, wear %0.3f, frames %0d to %0d, %0d failures", mode, wear, first,
           first + count - 1, failures);
endtask

// TEST PROCESSES
`BS_TEST("mask_fer", test_mask_fer)

final begin
  if (model != null && model.learn_runs > 0)
    $display("learner: %0d runs, %0d write-backs checked", model.learn_runs, learn_writes_seen);
end
