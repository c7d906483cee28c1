// SETTINGS
localparam int unsigned MASK_WAIT_BOUND = 717;  // specification, section Cache
localparam int unsigned MASK_WAIT_FILL_END = 4;
localparam int unsigned MASK_WAIT_LAPS = 10;  // jobs behind the first three
localparam int unsigned MASK_WAIT_HOLD = 500_000;  // sense latency of a packet not yet released
localparam longint MASK_WAIT_LIMIT = 200_000;
localparam int unsigned MASK_WAIT_RELEASE_LEAD = 5;  // from a lifted hold to the fill's end
localparam logic [1:0] MASK_WAIT_BUILT = 2'd1;  // MASK_BUILT of the defect package

typedef struct {
  int unsigned slot;
  longint      cycle;
  logic [1:0]  outcome;
  logic [29:0] key;
} mask_wait_result_t;

// PROBES
int unsigned       mask_wait_lookups[NUM_SLOTS];
longint            mask_wait_lookup_at[NUM_SLOTS];
longint            mask_wait_key_lookup[logic [29:0]];  // latest lookup of the key
int unsigned       mask_wait_requests[NUM_SLOTS];
logic [29:0]       mask_wait_slot_key[NUM_SLOTS];  // key of the slot's latest 3-bit request
longint            mask_wait_sense_end[logic [29:0]];  // TLAST of the key's packet
logic [39:0]       mask_wait_read_addr[8];
longint            mask_wait_last_beat[logic [39:0]];  // last R handshake of the latest read
mask_wait_result_t mask_wait_results[$];

// A slot's next job, timed from the slot's last mask result to the end of the job's fill.
typedef struct {
  int unsigned slot;
  logic [29:0] key;
  longint      after;
} mask_wait_turn_t;

mask_wait_turn_t mask_wait_turn[$];
logic [29:0]     mask_wait_keys[$];  // in submission order, the first three take slots 0 to 2
int              mask_wait_index[$];  // their jobs in the model
bit              mask_wait_submitted;

always @(posedge clk) begin
  tid_t tid;
  if (rst_n === 1'b1) begin
    if (dut.defect_link.lookup_valid === 1'b1 && dut.defect_link.lookup_ready === 1'b1 &&
        dut.defect_link.lookup_prefetch === 1'b0) begin
      tid = dut.defect_link.lookup_tid;
      if (tid.slot < NUM_SLOTS) begin
        mask_wait_lookups[tid.slot]++;
        mask_wait_lookup_at[tid.slot] = cycle;
        mask_wait_key_lookup[dut.defect_link.lookup_key] = cycle;
      end
    end
    if (dut.defect_link.result_valid === 1'b1) begin
      tid = dut.defect_link.result_tid;
      if (tid.slot < NUM_SLOTS)
        mask_wait_results.push_back('{slot: tid.slot, cycle: cycle,
                                    outcome: dut.defect_link.result_outcome,
                                    key: mask_wait_slot_key[tid.slot]});
    end
    if (sense_req_valid === 1'b1 && sense_req_ready === 1'b1 && sense_req_mode == 2'd2) begin
      tid = sense_req_tid;
      if (tid.slot < NUM_SLOTS) begin
        mask_wait_requests[tid.slot]++;
        mask_wait_slot_key[tid.slot] = sense_req_key;
      end
    end
    if (s_sense_tvalid === 1'b1 && s_sense_tready === 1'b1 && s_sense_tlast === 1'b1) begin
      tid = s_sense_tid;
      if (tid.slot < NUM_SLOTS) mask_wait_sense_end[mask_wait_slot_key[tid.slot]] = cycle;
    end
    if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1)
      mask_wait_read_addr[m_axi_arid] = m_axi_araddr;
    if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rlast === 1'b1)
      mask_wait_last_beat[mask_wait_read_addr[m_axi_rid]] = cycle;
  end
end

// HELPERS
function automatic logic [39:0] mask_wait_addr(logic [29:0] key);
  return model.key_entry_address(key);
endfunction

// Lets the held sense packet of a key go. Returns 0 while its request has not been taken.
function automatic bit mask_wait_release_packet(logic [29:0] key);
  foreach (flash.pending[i]) begin
    if (!flash.pending[i].stray && flash.pending[i].key == key) begin
      flash.pending[i].ready_cycle = flash.cycle;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic longint mask_wait_fill_end(logic [29:0] key);
  logic [39:0] addr = mask_wait_addr(key);
  return mask_wait_last_beat.exists(addr) ? mask_wait_last_beat[addr] : -1;
endfunction

class mask_wait_steps;
  // Waits until the last R beat of a held entry has been taken after its hold is lifted.
  static task automatic release_fill(input logic [29:0] key, output longint last_beat);
    logic [39:0] addr = mask_wait_addr(key);
    longint      start;
    @(negedge clk);
    start = cycle;
    dram.hold_last.delete(addr);
    while (mask_wait_fill_end(key) < start && cycle - start < 1000) @(posedge clk);
    last_beat = mask_wait_fill_end(key);
    if (last_beat < start)
      tb_error($sformatf("no last beat of entry 0x%010h after its release", addr));
  endtask

  static task automatic submit_all();
    mask_wait_submitted = 1'b0;
    foreach (mask_wait_keys[j]) begin
      while (model.queued.size() >= JOB_QUEUE_DEPTH - 1) @(posedge clk);
      mask_wait_index.push_back(model.jobs.size());
      submit_ok(flow_new_tag(), mask_wait_keys[j], PAGE_LOWER, STEP_MASK, STEP_MASK);
    end
    mask_wait_submitted = 1'b1;
  endtask

  // Lets the victim's packet go and waits for its last beat.
  static task automatic read_planes(input logic [29:0] key);
    longint start;
    @(negedge clk);
    start = cycle;
    if (!mask_wait_release_packet(key)) tb_error("the victim's read was not requested");
    while (!mask_wait_sense_end.exists(key) && cycle - start < 20_000) @(posedge clk);
    if (!mask_wait_sense_end.exists(key)) tb_error("the victim's read did not end");
  endtask

  static task automatic wait_lookups(input int unsigned count);
    longint start = cycle;
    while (cycle - start < 20_000) begin
      int unsigned seen = 0;
      foreach (mask_wait_lookups[s]) seen += (mask_wait_lookups[s] != 0);
      if (seen >= count) return;
      @(posedge clk);
    end
    tb_error("the first three jobs did not all send their lookups");
  endtask
endclass

// TEST
// The victim's lookup waits on a held fill while the other two slots run jobs that start at the
// mask step. Each of those reads is a single truncated beat, released as soon as the job's mask
// is built, so that the slot takes its next job at once and that job's lookup joins a fresh fill.
// The victim's fill ends just after the higher of the other slots has started its expansion and
// before the lower one's fill. The victim slot comes from +VICTIM_SLOT (2 by default) and the
// jobs behind the first three from +LAPS. With +TURNAROUND the last beat of each later fill is
// placed so that the fill ends that many cycles after the slot's previous mask result, and each
// lap must meet that cycle. Every lookup that waited on its fill, the victim's and each later one,
// must get its result within the bound of the fill's last beat.
task automatic test_mask_wait();
  int unsigned       victim = 2;
  int unsigned       others[2];  // the higher first
  int unsigned       laps = MASK_WAIT_LAPS;
  int unsigned       turnaround = 0;
  bit                used[logic [39:0]];
  logic [29:0]       to_release[$];  // packets whose mask is built
  int unsigned       released_lookups[NUM_SLOTS];
  int unsigned       handled = 0;
  longint            start;
  longint            victim_lookup;
  longint            victim_beat;
  longint            victim_result = -1;
  longint            beat;
  longint            waited;
  longint            worst = -1;
  int unsigned       timed = 0;
  int unsigned       placed = 0;  // laps whose fill ended while the victim waited
  int unsigned       passes = 0;
  int unsigned       late_owners = 0;
  int unsigned       built = 0;
  longint            turn_min = -1;
  longint            turn_max = -1;
  longint            last_result[NUM_SLOTS];
  bs_ref_job         job;

  void'($value$plusargs("VICTIM_SLOT=%d", victim));
  void'($value$plusargs("LAPS=%d", laps));
  void'($value$plusargs("TURNAROUND=%d", turnaround));
  if (victim >= NUM_SLOTS) victim = NUM_SLOTS - 1;
  others[0] = (victim == 2) ? 1 : 2;
  others[1] = (victim == 0) ? 1 : 0;
  defect_setup();
  dram.set_backpressure(100);
  dram.set_latency(4, 8);
  flash.req_ready_pct = 100;
  flash.gap_pct = 0;
  flash.latency_min = MASK_WAIT_HOLD;
  flash.latency_max = MASK_WAIT_HOLD;
  sink.ready_pct = 100;
  foreach (last_result[s]) last_result[s] = -1;

  // ENTRIES AND JOBS
  // 64 promoted slots each, so that every expansion is as long as an entry allows
  mask_wait_keys.delete();
  mask_wait_index.delete();
  for (int j = 0; j < int'(NUM_SLOTS + laps); j++) begin
    logic [29:0] key = defect_key_in_set(j % CACHE_SETS, used);
    defect_page(key, j % pool_size);
    defect_write_entry(key, defect_stuck_entry(key, j % pool_size, ENTRY_SLOTS, 0));
    if (j != int'(victim)) flash.add_fault(key, FAULT_TRUNCATE, 0);
    dram.hold_last[mask_wait_addr(key)] = 1'b1;
    mask_wait_keys.push_back(key);
  end
  fork
    mask_wait_steps::submit_all();
  join_none

  // the victim reads its planes before any fill ends
  mask_wait_steps::wait_lookups(NUM_SLOTS);
  victim_lookup = mask_wait_lookup_at[victim];
  mask_wait_steps::read_planes(mask_wait_keys[victim]);
  if (model.jobs[mask_wait_index[victim]].slot != int'(victim))
    tb_error($sformatf("the victim's job took slot %0d", model.jobs[mask_wait_index[victim]].slot));

  // the higher slot expands, the victim and then the lower slot become waiting owners
  mask_wait_steps::release_fill(mask_wait_keys[others[0]], beat);
  mask_wait_steps::release_fill(mask_wait_keys[victim], victim_beat);
  mask_wait_steps::release_fill(mask_wait_keys[others[1]], beat);
  foreach (released_lookups[s]) released_lookups[s] = mask_wait_lookups[s];

  // LAPS
  // A built mask lets the job's packet go. The next job's fill ends once its lookup has joined,
  // or at the placed cycle. Holds are changed at the falling edge, so that the models see them at
  // the next rising edge whatever order the simulator runs its processes in.
  start = cycle;
  while ((!mask_wait_submitted || model.outstanding() > 0) && cycle - start < MASK_WAIT_LIMIT) begin
    @(negedge clk);
    while (handled < mask_wait_results.size()) begin
      mask_wait_result_t result = mask_wait_results[handled++];
      if (result.key == mask_wait_keys[victim]) begin
        victim_result = result.cycle;
        continue;
      end
      if (result.outcome != MASK_WAIT_BUILT)
        tb_error(
            $sformatf(
            "slot %0d got outcome %0d, the test needs a built mask", result.slot, result.outcome));
      built++;
      to_release.push_back(result.key);
      last_result[result.slot] = result.cycle;
    end
    for (int i = to_release.size() - 1; i >= 0; i--) begin
      if (mask_wait_release_packet(to_release[i])) to_release.delete(i);
    end
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      logic [39:0] addr = mask_wait_addr(mask_wait_slot_key[slot]);
      bit          joined = mask_wait_lookups[slot] > released_lookups[slot] &&
          mask_wait_requests[slot] == mask_wait_lookups[slot] &&
          cycle > mask_wait_lookup_at[slot] + 1;
      bit          due = turnaround == 0 || last_result[slot] < 0 ||
          cycle + MASK_WAIT_RELEASE_LEAD >= last_result[slot] + turnaround;
      if (joined && due && dram.hold_last.exists(addr)) begin
        released_lookups[slot] = mask_wait_lookups[slot];
        dram.hold_last.delete(addr);
        if (last_result[slot] >= 0)
          mask_wait_turn.push_back('{slot: slot, key: mask_wait_slot_key[slot],
                                   after: last_result[slot]});
      end
    end
  end
  if (!mask_wait_submitted || model.outstanding() > 0)
    tb_error($sformatf(
             "%0d jobs still open %0d cycles after the fills were released:%s",
             model.outstanding(),
             MASK_WAIT_LIMIT,
             model.pending_list()
             ));

  // MEASUREMENT
  // Placement is checked only on laps whose fill ends while the victim waits. Once the victim has
  // its result its slot takes queued jobs, and their fills share the DRAM with the laps.
  foreach (mask_wait_turn[i]) begin
    longint fill_end = mask_wait_fill_end(mask_wait_turn[i].key);
    longint turn = fill_end + MASK_WAIT_FILL_END - mask_wait_turn[i].after;
    bit     in_wait = victim_result < 0 || fill_end < victim_result;
    placed += in_wait;
    if (turnaround != 0 && in_wait && turn != turnaround)
      tb_error($sformatf(
               "slot %0d: fill ended %0d cycles after the mask result, placed for %0d",
               mask_wait_turn[i].slot,
               turn,
               turnaround
               ));
    if (turn_min < 0 || turn < turn_min) turn_min = turn;
    if (turn > turn_max) turn_max = turn;
  end
  if (victim_result < 0) begin
    tb_error($sformatf("slot %0d got no mask result", victim));
  end else begin
    if (victim_lookup >= victim_beat + MASK_WAIT_FILL_END)
      tb_error("the victim's lookup did not wait on its fill");
    foreach (mask_wait_results[i]) begin
      mask_wait_result_t result = mask_wait_results[i];
      longint            fill_end = mask_wait_fill_end(result.key);
      if (result.key == mask_wait_keys[victim] || fill_end <= victim_beat || fill_end >= victim_result)
        continue;
      if (result.slot < victim) late_owners++;
      if (result.outcome == MASK_WAIT_BUILT && result.cycle < victim_result) passes++;
    end
    waited = victim_result - victim_beat;
    $display(
        "mask wait: slot %0d result %0d cycles after its fill's last beat, %0d later owners of lower slots, %0d later owners served first, bound %0d",
        victim, waited, late_owners, passes, MASK_WAIT_BOUND);
    if (late_owners == 0)
      tb_error("no lookup of a lower slot became a waiting owner while the victim waited");
    if (turnaround != 0 && placed == 0) tb_error("no placed fill ended while the victim waited");
  end

  // BOUND OF EVERY WAITING LOOKUP
  foreach (mask_wait_results[i]) begin
    mask_wait_result_t result = mask_wait_results[i];
    longint            fill_end = mask_wait_fill_end(result.key);
    longint            lookup = mask_wait_key_lookup.exists(result.key) ?
        mask_wait_key_lookup[result.key] : -1;
    if (fill_end < 0 || lookup < 0 || lookup >= fill_end + MASK_WAIT_FILL_END ||
        result.cycle < fill_end)
      continue;
    timed++;
    waited = result.cycle - fill_end;
    if (waited > worst) worst = waited;
    if (waited > MASK_WAIT_BOUND)
      tb_error($sformatf(
               "slot %0d waited %0d cycles for its mask result, above %0d",
               result.slot,
               waited,
               MASK_WAIT_BOUND
               ));
  end
  $display("mask wait: %0d waiting lookups, longest wait %0d cycles, bound %0d", timed, worst,
           MASK_WAIT_BOUND);
  $display(
      "mask wait: %0d built masks on the other slots, turnaround %0d to %0d cycles, %0d fills ended while the victim waited",
      built, turn_min, turn_max, placed);
  if (timed < NUM_SLOTS) tb_error($sformatf("only %0d lookups waited on their fills", timed));

  flow_finish();
  job = model.jobs[mask_wait_index[victim]];
  defect_expect_job(job, STATUS_OK, 1'b1, 1'b0);
  foreach (mask_wait_index[j]) begin
    if (j != int'(victim))
      defect_expect_job(model.jobs[mask_wait_index[j]], STATUS_TRUNCATED, 1'b0, 1'b0);
  end
endtask

`BS_TEST("mask_wait", test_mask_wait)
