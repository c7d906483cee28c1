package bs_ref_model_pkg;
  import bs_pkg::*;
  import bs_dec_model_pkg::*;
  import bs_ref_stall_pkg::*;
  import bs_ref_defect_pkg::*;
  import bs_ref_learner_pkg::*;

  localparam int unsigned PLANE_BEATS = BEATS_PER_PLANE;  // 288 at every Z
  localparam int unsigned OUT_BEATS = DATA_BEATS + 1;  // data beats and the status beat
  localparam int unsigned INFO_BYTES = INFO_BITS / 8;
  localparam int unsigned SLOT_RELEASE_SLACK = 64;  // cycles from a status beat to a free slot

  // APB MAP
  localparam logic [15:0] ADDR_STATUS = 16'h0008;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0010;
  localparam logic [15:0] ADDR_DEC_CFG = 16'h0014;
  localparam logic [15:0] ADDR_ITER_LIMITS = 16'h0018;
  localparam logic [15:0] ADDR_ERASED_THRESHOLD = 16'h001C;
  localparam logic [15:0] ADDR_SENSE_TIMEOUT = 16'h0020;
  localparam logic [15:0] ADDR_LEARN_CFG = 16'h0024;
  localparam logic [15:0] ADDR_DEFECT_BASE_LO = 16'h0028;
  localparam logic [15:0] ADDR_DEFECT_BASE_HI = 16'h002C;
  localparam logic [15:0] ADDR_DEFECT_SIZE = 16'h0030;
  localparam logic [15:0] ADDR_JOB_KEY = 16'h0040;
  localparam logic [15:0] ADDR_JOB_SUBMIT = 16'h0044;
  localparam logic [15:0] ADDR_CPL_HEAD = 16'h0048;
  localparam logic [15:0] ADDR_CPL_POP = 16'h004C;
  localparam logic [15:0] ADDR_MATRIX_COMMIT = 16'h0050;
  localparam logic [15:0] ADDR_MATRIX_STATUS = 16'h0054;
  localparam logic [15:0] ADDR_LLR_TABLE = 16'h0080;
  localparam logic [15:0] ADDR_STAT = 16'h0100;
  localparam logic [15:0] ADDR_STAT_CLEAR = 16'h0140;
  localparam logic [15:0] ADDR_DEFECT_REBUILDS = 16'h0144;
  localparam logic [15:0] ADDR_MATRIX = 16'h1000;

  localparam logic [31:0] RESET_DEC_CFG = 32'h0000_0101;
  localparam logic [31:0] RESET_ITER_LIMITS = 32'h1414_1414;
  localparam logic [31:0] RESET_ERASED_THRESHOLD = 32'd64;
  localparam logic [31:0] RESET_SENSE_TIMEOUT = 32'h0010_0000;
  localparam logic [31:0] RESET_LLR_HARD = 32'h0000_00C4;
  localparam logic [31:0] RESET_LLR_SOFT2 = 32'h0000_EA26;
  localparam logic [31:0] RESET_LLR_SOFT3 = 32'hFDCB_1345;

  // Statistics past the sixteenth sit behind STAT_CLEAR.
  function automatic logic [15:0] stat_register(int unsigned index);
    return (index < 16) ? ADDR_STAT + 16'(4 * index) : ADDR_DEFECT_REBUILDS + 16'(4 * (index - 16));
  endfunction

  // SENSE FAULTS
  typedef enum int {
    FAULT_NONE,
    FAULT_TRUNCATE,  // TLAST on beat param, before the expected last one
    FAULT_OVERRUN,  // param beats past the expected last one
    FAULT_STALL,  // a gap of param cycles in mid-packet, under the timeout
    FAULT_LATE,  // first beat after the timeout
    FAULT_STALL_TIMEOUT,  // a gap past the timeout after param beats
    FAULT_WRONG_TID,  // a stray packet with a retired identifier goes first
    FAULT_ALL_ONES,  // the read returns an erased-looking H plane
    FAULT_HELD  // first beat after the timeout and after param later requests of the slot
  } fault_e;

  typedef struct {
    fault_e      kind;
    int unsigned param;
    bit          after_next_request;  // late packet waits for the next request of its slot
  } fault_t;

  typedef enum int {
    READ_PENDING,
    READ_DELIVERED,
    READ_TRUNCATED,
    READ_OVERRUN,
    READ_TIMED_OUT,
    READ_CANCELLED
  } read_result_e;

  typedef enum int {
    CHANNEL_SIMPLE,  // random errors at a set rate, soft bits mark weak cells
    CHANNEL_GAUSSIAN  // threshold-voltage model of the channel note
  } channel_e;

  typedef class bs_ref_job;

  // What one fetch of the learner carries on the bus, over the entry as DRAM holds it.
  typedef enum int {
    FETCH_CLEAN,
    FETCH_FLIP,  // a bit flipped on one beat, every beat OKAY
    FETCH_SLVERR  // an error response on one beat
  } fetch_fault_e;

  // Faults the test places on the learner's own fetches of one entry, for its next run there.
  typedef struct {
    dram_addr_t   address;
    fetch_fault_e first;
    fetch_fault_e second;
  } fetch_plan_t;

  // Which entry the next scheduler lookup of an address meets, when the test placed it against a
  // fetch or a write-back of that address.
  typedef enum int {
    VIEW_TABLE,  // the table as it stands
    VIEW_BAD_FILL,  // a fill that is dropped
    VIEW_LEARNED  // the learner's latest write-back
  } lookup_view_e;

  typedef struct {
    dram_addr_t   address;
    lookup_view_e view;
  } view_plan_t;

  // How the learner's run ended, as the model predicts it.
  typedef enum int {
    LEARN_UPDATE,  // ordinary update or abandon of a present or absent entry
    LEARN_ABANDON_BAD,  // entry bad, no rebuild
    LEARN_REBUILD
  } learn_path_e;

  // A learner write-back the model expects on the DRAM port.
  typedef struct {
    int unsigned   job_serial;
    dram_addr_t    address;
    entry_beats_t  beats;
    bit            error;  // the DRAM answers this address with an error
  } learn_write_t;

  // What the flash controller model was asked and what it sent back.
  class bs_sense_record;
    int unsigned  serial;
    tid_t         tid;
    key_t         key;
    page_type_e   page_type;
    read_mode_e   mode;
    longint       accept_cycle;
    longint       valid_cycle;  // first cycle the request was seen
    bit           channel_idle;  // no other request was waiting or just accepted before it
    fault_t       fault;
    bit           pre_reset;  // accepted before the last reset of the block
    int           source;  // pool index, or -1 for an erased page
    plane_t       word;  // the stored codeword
    plane_t       h;
    plane_t       s1;
    plane_t       s2;
    int unsigned  expected_beats;
    int unsigned  beats_sent;
    read_result_e result;
    bs_ref_job    job;

    // SENDING
    bit           stray;  // not an answer to a request, dropped by the block
    logic [TID_W-1:0] send_tid;
    int unsigned  send_beats;  // beats of the packet as sent
    longint       ready_cycle;
    longint       last_activity;  // arm or last accepted beat, for the timeout guard
    bit           urgent;  // sent ahead of other ready packets
    bit           planes_made;
    longint       start_cycle;  // first beat driven
    bit           counted_drop;  // the block counts this packet in TID_DROPS
    bit           timed_out_inside;  // the timeout fell inside the packet
    bit           outcome_open;  // delivery or timeout, as the block decides
    int unsigned  beats_after_reset;

    function new();
      result = READ_PENDING;
      job    = null;
      pre_reset = 1'b0;
      beats_sent = 0;
      stray = 1'b0;
      urgent = 1'b0;
      planes_made = 1'b0;
      counted_drop = 1'b0;
      timed_out_inside = 1'b0;
      outcome_open = 1'b0;
      beats_after_reset = 0;
      fault.kind = FAULT_NONE;
      fault.param = 0;
      fault.after_next_request = 1'b0;
    endfunction

    function int unsigned hard_zeros();
      int unsigned count = 0;
      for (int c = 0; c < NUM_COLS; c++) count += Z - $countones(h[c]);
      return count;
    endfunction
  endclass

  // One packet as the output sink captured it.
  class bs_out_packet;
    logic [TAG_W-1:0]  tid;
    logic [BEAT_W-1:0] data[$];
    bit                user[$];
    bit                last[$];
    longint            end_cycle;
  endclass

  typedef enum int {
    JOB_QUEUED,
    JOB_WAIT_REQUEST,
    JOB_WAIT_READ,
    JOB_FINAL,
    JOB_DONE,
    JOB_LOST
  } job_state_e;

  class bs_ref_job;
    int unsigned      serial;
    logic [TAG_W-1:0] tag;
    key_t             key;
    page_type_e       page_type;
    step_e            first_step;
    step_e            last_step;
    bit               learn;
    job_state_e       state;
    step_e            step;
    int               slot;
    int unsigned      reads;
    int unsigned      decodes;
    bit               crc_failed;
    int unsigned      last_iterations;
    bs_sense_record   record;
    bs_sense_record   records[$];  // every read of the job, oldest first
    step_e            steps_run[$];
    read_mode_e       modes_read[$];
    longint           submit_cycle;
    longint           done_cycle;

    // DEFECT MAP
    bit               lookup_sent;
    dram_addr_t       entry_addr;
    learn_path_e      learn_path;
    mask_result_e     mask_result;
    plane_t           mask;
    bit               masked_decode;  // the last decode used the mask
    bit               defect_bad;
    bit               defect_bad_either;  // the job ended before it needed the lookup result
    bit               result_needed;

    // EXPECTED RESULT
    status_e          status;
    cpl_t             cpl;
    bit               send_data;
    bit               send_erased;
    learn_result_t    learn_result;
    plane_t           x;
    plane_t           stored;
    int               rtl_unsatisfied;  // checks failed by the block's word at its last success

    function new();
      state = JOB_QUEUED;
      rtl_unsatisfied = -1;
      slot = -1;
      reads = 0;
      decodes = 0;
      crc_failed = 1'b0;
      last_iterations = 0;
      record = null;
      send_data = 1'b0;
      send_erased = 1'b0;
      lookup_sent = 1'b0;
      mask_result = RESULT_NONE;
      masked_decode = 1'b0;
      defect_bad = 1'b0;
      defect_bad_either = 1'b0;
      result_needed = 1'b0;
    endfunction

    function bit needs_entry();
      return last_step == STEP_MASK || learn;
    endfunction

    function string describe();
      return $sformatf("job %0d (tag 0x%02h key 0x%08h steps %0d-%0d)", serial, tag, key,
                       first_step, last_step);
    endfunction
  endclass

  // CRC-32 OF THE INFORMATION BLOCK
  function automatic logic [31:0] crc32_word(plane_t word);
    logic [31:0] crc;
    logic [7:0]  value;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < USER_BYTES; i++) begin
      value = info_byte(word, i);
      crc ^= {24'h0, value};
      for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // Byte i of the information block holds positions 8 i to 8 i + 7.
  function automatic logic [7:0] info_byte(plane_t word, int unsigned index);
    return word[8*index/Z][(8*index)%Z+:8];
  endfunction

  function automatic bit crc32_ok(plane_t word);
    logic [31:0] stored;
    for (int i = 0; i < 4; i++) stored[8*i+:8] = info_byte(word, USER_BYTES + i);
    return crc32_word(word) == stored;
  endfunction

  function automatic read_mode_e step_mode(step_e step);
    case (step)
      STEP_HARD:  return READ_HARD;
      STEP_SOFT2: return READ_SOFT2;
      default:    return READ_SOFT3;
    endcase
  endfunction

  function automatic int unsigned mode_beats(read_mode_e mode);
    case (mode)
      READ_HARD:  return PLANE_BEATS;
      READ_SOFT2: return 2 * PLANE_BEATS;
      default:    return 3 * PLANE_BEATS;
    endcase
  endfunction

  // Beat b of a plane on the sense stream. At a reduced Z a column keeps its two beats, with its
  // lanes in the low bits of the first, and the padding is random because the block ignores it.
  function automatic logic [BEAT_W-1:0] sense_beat(plane_t plane, int unsigned beat);
    logic [BEAT_W-1:0] padding;
    if (Z >= 2 * BEAT_W) return plane[beat/BEATS_PER_COL][BEAT_W*(beat%BEATS_PER_COL)+:BEAT_W];
    padding = {$urandom, $urandom, $urandom, $urandom};
    if (beat % BEATS_PER_COL != 0) return padding;
    return (padding & ~((BEAT_W'(1) << Z) - 1'b1)) | BEAT_W'(plane[beat/BEATS_PER_COL]);
  endfunction

  // Data beat b of the output stream, plane bits 128 b to 128 b + 127 at every Z.
  function automatic logic [BEAT_W-1:0] plane_beat(plane_t plane, int unsigned beat);
    logic [BEAT_W-1:0] result;
    if (Z >= BEAT_W) return plane[beat*BEAT_W/Z][(beat*BEAT_W)%Z+:BEAT_W];
    for (int part = 0; part < BEAT_W / Z; part++) begin
      result[Z*part+:Z] = plane[beat*BEAT_W/Z+part];
    end
    return result;
  endfunction

  // The block as firmware and the flash controller see it.
  class bs_ref_model;
    bs_dec_model    dec;
    string          messages[$];  // mismatches, drained by the harness
    string          notes[$];
    bit             verbose;

    // REGISTER MIRROR
    logic [31:0]    dec_cfg;
    logic [31:0]    iter_limits;
    logic [31:0]    erased_threshold;
    logic [31:0]    sense_timeout;
    logic [31:0]    llr_table[4][3];
    logic [31:0]    job_key;
    matrix_entry_t  matrix_image[MAX_EDGES];
    bit             matrix_committed;

    // JOBS
    bs_ref_job      jobs[$];  // every job since time 0
    bs_ref_job      queued[$];
    bs_ref_job      slot_job[NUM_SLOTS];
    logic [GEN_W-1:0] slot_gen[NUM_SLOTS];
    longint         slot_accept_cycle[NUM_SLOTS];  // the slot's last request
    longint         slot_free_cycle[NUM_SLOTS];  // status beat of the slot's last job
    bit             slot_free_known[NUM_SLOTS];  // its completion could be pushed at once
    cpl_t           cpl_expected[$];  // pushed and not yet popped, oldest first
    int unsigned    job_serial;
    int unsigned    resets;

    // LEARNER
    bit             dram_write_errors[dram_addr_t];  // addresses whose writes fail
    learn_write_t   learn_writes[$];  // predicted, not yet seen on the port
    learn_write_t   learn_writes_cut[$];  // predicted before the last reset
    int unsigned    learn_runs;
    fetch_plan_t    fetch_plans[$];
    view_plan_t     view_plans[$];
    longint unsigned learner_refetches;  // second lookups of a corrupt entry

    // STATISTICS
    longint unsigned stat[NUM_STATS];
    bit             sense_error;  // IRQ_STATUS.SENSE_ERROR
    bit             defect_error;  // IRQ_STATUS.DEFECT_ERROR
    longint unsigned defect_lookups;  // scheduler lookups, exact
    longint unsigned defect_lookups_needed;  // lookups whose job waited for the result
    longint unsigned defect_prefetches;  // prefetches sent, some may be dropped
    longint unsigned learner_lookups;

    // DEFECT TABLE
    logic [31:0]    learn_cfg;
    logic [31:0]    defect_base_lo;
    logic [31:0]    defect_base_hi;
    logic [31:0]    defect_size;
    entry_beat_t    dram_words[dram_addr_t];  // beat b of an entry at its address + 16 b
    bit             dram_read_error[dram_addr_t];
    bit             expected_reads[dram_addr_t];  // entry addresses of jobs since the last change
    int unsigned    tid_drops_total;

    // OWED IDENTIFIERS
    // A read that timed out before the first beat of its packet leaves its identifier owed until
    // that beat arrives, and no request may carry it meanwhile.
    bit             owed[NUM_SLOTS][1 << GEN_W];
    longint         owed_cleared[NUM_SLOTS][1 << GEN_W];  // first beat of the late packet
    int unsigned    owed_reads;
    int unsigned    generations_skipped;

    function new();
      dec = new();
      verbose = 1'b0;
      job_serial = 0;
      resets = 0;
      learn_runs = 0;
      tid_drops_total = 0;
      matrix_committed = 1'b0;
      foreach (matrix_image[e]) matrix_image[e] = '0;
      reset();
    endfunction

    function void error(string text);
      messages.push_back(text);
    endfunction

    function void note(string text);
      if (verbose) $display("model: %s", text);
    endfunction

    // RESET
    function void reset();
      foreach (jobs[i]) begin
        if (jobs[i].state != JOB_DONE) jobs[i].state = JOB_LOST;
      end
      queued.delete();
      cpl_expected.delete();
      foreach (slot_job[s]) slot_job[s] = null;
      foreach (slot_gen[s]) slot_gen[s] = '0;
      foreach (slot_accept_cycle[s]) slot_accept_cycle[s] = 0;
      foreach (owed[s, g]) begin
        owed[s][g] = 1'b0;
        owed_cleared[s][g] = -1;
      end
      owed_reads = 0;
      generations_skipped = 0;
      foreach (slot_free_cycle[s]) slot_free_cycle[s] = 0;
      foreach (slot_free_known[s]) slot_free_known[s] = 1'b1;
      foreach (stat[n]) stat[n] = 0;
      sense_error = 1'b0;
      defect_error = 1'b0;
      learn_writes_cut = learn_writes;
      learn_writes.delete();
      defect_lookups = 0;
      defect_lookups_needed = 0;
      defect_prefetches = 0;
      learner_lookups = 0;
      learner_refetches = 0;
      learn_cfg = RESET_LEARN_CFG;
      defect_base_lo = '0;
      defect_base_hi = '0;
      defect_size = 32'(RESET_DEFECT_SIZE);
      expected_reads.delete();
      dec_cfg = RESET_DEC_CFG;
      iter_limits = RESET_ITER_LIMITS;
      erased_threshold = RESET_ERASED_THRESHOLD;
      sense_timeout = RESET_SENSE_TIMEOUT;
      job_key = '0;
      for (int t = 0; t < 4; t++) begin
        llr_table[t][0] = RESET_LLR_HARD;
        llr_table[t][1] = RESET_LLR_SOFT2;
        llr_table[t][2] = RESET_LLR_SOFT3;
      end
      matrix_committed = 1'b0;
      resets++;
    endfunction

    // CONFIGURATION
    function int unsigned offset();
      return dec_cfg[3:0];
    endfunction

    function bit early_term();
      return dec_cfg[8];
    endfunction

    function int unsigned iter_limit(step_e step);
      return iter_limits[8*step+:ITER_W];
    endfunction

    function int unsigned timeout_cycles();
      return sense_timeout[TIMEOUT_W-1:0];
    endfunction

    function llr_tables_t tables();
      llr_tables_t result;
      for (int t = 0; t < 4; t++) begin
        result[t].hard  = llr_table[t][0][7:0];
        result[t].soft2 = llr_table[t][1][15:0];
        result[t].soft3 = llr_table[t][2];
      end
      return result;
    endfunction

    static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
      logic [31:0] result;
      for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
      return result;
    endfunction

    // A write that the block completed without an error.
    function void observe_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                                longint cycle);
      if (addr >= ADDR_MATRIX && addr < ADDR_MATRIX + 4 * MAX_EDGES) begin
        matrix_image[(addr-ADDR_MATRIX)/4] = matrix_entry_t'(data[MATRIX_ENTRY_W-1:0]);
        matrix_committed = 1'b0;
        return;
      end
      if (addr >= ADDR_LLR_TABLE && addr < ADDR_LLR_TABLE + 16'h40 && addr[3:2] != 2'd3) begin
        llr_table[addr[5:4]][addr[3:2]] = merge(llr_table[addr[5:4]][addr[3:2]], data, strb);
        return;
      end
      case (addr)
        ADDR_DEC_CFG:          dec_cfg = merge(dec_cfg, data, strb) & 32'h0000_010F;
        ADDR_ITER_LIMITS:      iter_limits = merge(iter_limits, data, strb) & 32'h3F3F_3F3F;
        ADDR_ERASED_THRESHOLD: erased_threshold = merge(erased_threshold, data, strb) & 32'hFFFF;
        ADDR_SENSE_TIMEOUT:    sense_timeout = merge(sense_timeout, data, strb) & 32'hFF_FFFF;
        ADDR_JOB_KEY:          job_key = merge(job_key, data, strb) & 32'h3FFF_FFFF;
        ADDR_JOB_SUBMIT:       submit(data, cycle);
        ADDR_CPL_POP:          observe_pop();
        ADDR_MATRIX_COMMIT:    commit_matrix();
        ADDR_LEARN_CFG:        learn_cfg = merge(learn_cfg, data, strb) & 32'h000F_0F0F;
        ADDR_DEFECT_BASE_LO: begin
          defect_base_lo = merge(defect_base_lo, data, strb) & 32'hFFFF_FE00;
          expected_reads.delete();
        end
        ADDR_DEFECT_BASE_HI: begin
          defect_base_hi = merge(defect_base_hi, data, strb) & 32'h0000_00FF;
          expected_reads.delete();
        end
        ADDR_DEFECT_SIZE: begin
          defect_size = merge(defect_size, data, strb) & 32'h0000_001F;
          expected_reads.delete();
        end
        ADDR_STAT_CLEAR: begin
          foreach (stat[n]) stat[n] = 0;
          defect_lookups = 0;
          defect_lookups_needed = 0;
          defect_prefetches = 0;
          learner_lookups = 0;
          learner_refetches = 0;
        end
        ADDR_IRQ_STATUS: begin
          if (strb[0] && data[2]) sense_error = 1'b0;
          if (strb[0] && data[3]) defect_error = 1'b0;
        end
        default:               ;
      endcase
    endfunction

    function void commit_matrix();
      matrix_entry_t entries[$];
      foreach (matrix_image[e]) entries.push_back(matrix_image[e]);
      matrix_committed = dec.set_matrix(entries);
      if (!matrix_committed) note({"matrix commit fails: ", dec.matrix_error});
    endfunction

    // JOB SUBMIT
    function void submit(logic [31:0] command, longint cycle);
      bs_ref_job job = new();
      job.serial       = job_serial++;
      job.tag          = command[7:0];
      job.page_type    = page_type_e'(command[9:8]);
      job.first_step   = step_e'(command[13:12]);
      job.last_step    = step_e'(command[15:14]);
      job.learn        = command[16];
      job.key          = key_t'(job_key[KEY_W-1:0]);
      job.step         = job.first_step;
      job.submit_cycle = cycle;
      job.entry_addr   = key_entry_address(job.key);
      if (job.needs_entry()) expected_reads[job.entry_addr] = 1'b1;
      if (job.first_step > job.last_step)
        error($sformatf("%s accepted with first step after last", job.describe()));
      if (!matrix_committed) error($sformatf("%s accepted without a valid matrix", job.describe()));
      jobs.push_back(job);
      queued.push_back(job);
      note($sformatf("submit %s", job.describe()));
    endfunction

    // SENSE REQUEST
    function void observe_request(bs_sense_record rec);
      int unsigned slot = rec.tid.slot;
      bs_ref_job   job;
      int          found = -1;

      if (slot >= NUM_SLOTS) begin
        error($sformatf("sense request with slot %0d", slot));
        return;
      end
      check_generation(rec);
      slot_gen[slot] = rec.tid.gen;
      slot_accept_cycle[slot] = rec.accept_cycle;

      job = slot_job[slot];

      // Two jobs with one tag, key and status word cannot be told apart by their packets, so
      // the packet taken for this slot's job may have been the other slot's.
      if (job != null && job.state == JOB_FINAL) begin
        foreach (jobs[i]) begin
          if (jobs[i].state == JOB_DONE && jobs[i].slot >= 0 && jobs[i].slot != int'(slot) &&
              slot_job[jobs[i].slot] == null && jobs[i].tag == job.tag &&
              jobs[i].key == job.key && jobs[i].cpl == job.cpl) begin
            slot_job[jobs[i].slot] = job;
            job.slot = jobs[i].slot;
            jobs[i].slot = slot;
            slot_job[slot] = null;
            // The decoded-word check was recorded on the job of each slot, so it follows the slots.
            {job.rtl_unsatisfied, jobs[i].rtl_unsatisfied} = {jobs[i].rtl_unsatisfied,
                                                                job.rtl_unsatisfied};
            job = null;
            break;
          end
        end
      end

      if (job == null) begin
        foreach (queued[i]) begin
          if (queued[i].key == rec.key && queued[i].page_type == rec.page_type) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          error($sformatf(
                "sense request tid 0x%02h key 0x%08h matches no queued job", rec.tid, rec.key));
          return;
        end
        job = queued[found];
        queued.delete(found);
        job.slot = slot;
        job.state = JOB_WAIT_REQUEST;
        slot_job[slot] = job;
        if (job.needs_entry()) defect_prefetches++;
        // The job was taken shortly before its request appeared, when the channel was idle.
        for (int s = 0; s < slot; s++) begin
          if (slot_job[s] == null && slot_free_known[s] && rec.channel_idle &&
              rec.valid_cycle > slot_free_cycle[s] + SLOT_RELEASE_SLACK) begin
            error($sformatf("%s took slot %0d while slot %0d was free", job.describe(), slot, s));
            break;
          end
        end
      end

      if (job.state != JOB_WAIT_REQUEST) begin
        error($sformatf(
              "sense request tid 0x%02h for %s, which expects no read now", rec.tid, job.describe()
              ));
        return;
      end
      if (rec.key != job.key || rec.page_type != job.page_type)
        error($sformatf(
              "sense request key 0x%08h type %0d for %s", rec.key, rec.page_type, job.describe()));
      if (rec.mode != step_mode(job.step))
        error($sformatf(
              "sense request mode %0d for %s in step %0d", rec.mode, job.describe(), job.step));
      job.state = JOB_WAIT_READ;
      job.record = rec;
      job.records.push_back(rec);
      job.reads++;
      if (rec.mode == READ_SOFT3 && job.last_step == STEP_MASK) defect_lookup(job);
      job.modes_read.push_back(rec.mode);
      rec.job = job;
      note($sformatf("request tid 0x%02h mode %0d for %s", rec.tid, rec.mode, job.describe()));
    endfunction

    // GENERATIONS
    function bit owed_since(int unsigned slot, int unsigned gen, longint since);
      return owed[slot][gen] || owed_cleared[slot][gen] >= since;
    endfunction

    // A request steps its slot's generation by one, past owed generations only. It must not carry
    // a generation owed in any cycle it was offered, and an identifier stays owed in the cycle
    // after its late packet's first beat. A skipped generation must have been owed at some time
    // since the slot's last request, because the block may choose ahead of the load.
    function void check_generation(bs_sense_record rec);
      int unsigned slot = rec.tid.slot;
      int unsigned step;
      logic [GEN_W-1:0] gen;
      if (owed_since(slot, rec.tid.gen, rec.valid_cycle - 1)) begin
        error($sformatf(
              "sense request tid 0x%02h offered from cycle %0d while its late packet is owed",
              rec.tid,
              rec.valid_cycle
              ));
        return;
      end
      for (step = 1; step < (1 << GEN_W); step++) begin
        gen = GEN_W'(slot_gen[slot] + step);
        if (gen == rec.tid.gen) break;
        if (!owed_since(slot, gen, slot_accept_cycle[slot])) begin
          error($sformatf(
                "sense request tid 0x%02h skips generation %0d of slot %0d, which was not owed",
                rec.tid,
                gen,
                slot
                ));
          return;
        end
      end
      if (step == (1 << GEN_W))
        error($sformatf("sense request tid 0x%02h repeats the slot's last generation", rec.tid));
      else generations_skipped += step - 1;
    endfunction

    // The first beat of every packet the block takes, whatever its identifier.
    function void observe_packet_start(logic [TID_W-1:0] tid, longint cycle);
      tid_t id = tid;
      if (id.slot >= NUM_SLOTS || !owed[id.slot][id.gen]) return;
      owed[id.slot][id.gen] = 1'b0;
      owed_cleared[id.slot][id.gen] = cycle;
    endfunction

    // READ END
    // Called once the outcome of a read is fixed by what the flash model sent.
    function void observe_read_end(bs_sense_record rec);
      bs_ref_job job = rec.job;
      if (rec.pre_reset) return;
      if (rec.result == READ_TIMED_OUT && rec.beats_sent == 0 && rec.tid.slot < NUM_SLOTS) begin
        owed[rec.tid.slot][rec.tid.gen] = 1'b1;
        owed_reads++;
      end
      if (job == null) return;
      if (job.state != JOB_WAIT_READ || job.record != rec) begin
        error(
            $sformatf(
            "read of tid 0x%02h ended for %s in state %s", rec.tid, job.describe(), job.state.name()
            ));
        return;
      end
      case (rec.result)
        READ_TRUNCATED: begin
          sense_error = 1'b1;
          stat[STAT_TRUNCATED]++;
          finish(job, STATUS_TRUNCATED);
        end
        READ_OVERRUN: begin
          sense_error = 1'b1;
          stat[STAT_OVERRUN]++;
          finish(job, STATUS_OVERRUN);
        end
        READ_TIMED_OUT: begin
          sense_error = 1'b1;
          stat[STAT_TIMEOUT]++;
          finish(job, STATUS_TIMEOUT);
        end
        READ_DELIVERED: begin
          if (job.reads == 1 && rec.hard_zeros() <= erased_threshold) begin
            stat[STAT_ERASED]++;
            job.send_erased = 1'b1;
            finish(job, STATUS_ERASED);
          end else begin
            decode(job, rec);
          end
        end
        default: error($sformatf("read of tid 0x%02h ended without a result", rec.tid));
      endcase
    endfunction

    // A packet the block must drop for its identifier, counted in TID_DROPS.
    function void observe_drop();
      sense_error = 1'b1;
      stat[STAT_TID_DROPS]++;
      tid_drops_total++;
    endfunction

    // DECODE AND ESCALATION
    function void decode(bs_ref_job job, bs_sense_record rec);
      plane_t no_mask;
      int unsigned limit = iter_limit(job.step);
      bit use_mask = job.step == STEP_MASK && job.mask_result == RESULT_BUILT;
      foreach (no_mask[c]) no_mask[c] = '0;
      if (job.step == STEP_MASK) take_mask_result(job);
      dec.set_offset(offset());
      dec.set_early_term(early_term());
      dec.set_tables(tables());
      dec.decode_planes(rec.h, rec.s1, rec.s2, use_mask ? job.mask : no_mask, rec.mode,
                        rec.page_type, use_mask, limit);
      job.decodes++;
      job.steps_run.push_back(job.step);
      job.last_iterations = dec.iterations;
      job.masked_decode = use_mask;
      stat[STAT_DECODES]++;
      stat[STAT_ITERATIONS] += dec.iterations;
      predict_stalls(job, limit);
      note($sformatf(
           "%s step %0d decode %s in %0d iterations",
           job.describe(),
           job.step,
           dec.success ? "succeeds" : "fails",
           dec.iterations
           ));
      if (!dec.success) begin
        stat[STAT_DECODE_FAILS]++;
        escalate(job, rec);
        return;
      end
      if (!dec.syndrome_zero(dec.x))
        error("decoder model declared success with a nonzero syndrome");
      if (!crc32_ok(dec.x)) begin
        stat[STAT_CRC_FAILS]++;
        job.crc_failed = 1'b1;
        escalate(job, rec);
        return;
      end
      job.x = dec.x;
      job.stored = rec.word;
      job.send_data = 1'b1;
      finish(job, STATUS_OK);
    endfunction

    // Without a mask the step after a failed 3-bit decode has nothing new to try, so it is
    // skipped and the job ends in step 3 with the 3-bit iteration count.
    function void escalate(bs_ref_job job, bs_sense_record rec);
      if (job.step == STEP_SOFT3 && job.last_step == STEP_MASK) begin
        job.step = STEP_MASK;
        take_mask_result(job);
        if (job.mask_result == RESULT_BUILT) decode(job, rec);
        else finish(job, STATUS_UNCORRECTABLE);
        return;
      end
      if (job.step == job.last_step) begin
        finish(job, STATUS_UNCORRECTABLE);
        return;
      end
      job.step = step_e'(job.step + 1);
      job.state = JOB_WAIT_REQUEST;
    endfunction

    function void finish(bs_ref_job job, status_e status);
      job.status             = status;
      job.cpl                = '0;
      job.cpl.tag            = job.tag;
      job.cpl.status         = status;
      job.cpl.step           = job.step;
      job.cpl.iterations     = ITER_W'(job.last_iterations);
      job.cpl.flags.crc_failed = job.crc_failed;
      job.cpl.flags.mask_applied = job.masked_decode;
      job.cpl.flags.defect_bad = job.defect_bad;
      job.defect_bad_either = job.lookup_sent && !job.defect_bad &&
          job.mask_result == RESULT_BAD;
      job.state              = JOB_FINAL;
      note($sformatf("%s ends %s in step %0d", job.describe(), status.name(), job.step));
    endfunction

    // DEFECT MAP
    function logic [3:0] promote_level();
      return learn_cfg[11:8];
    endfunction

    function dram_addr_t defect_base();
      return {defect_base_hi[7:0], defect_base_lo[31:9], 9'h000};
    endfunction

    function dram_addr_t key_entry_address(key_t key);
      return entry_address(defect_base(), defect_size[4:0], key);
    endfunction

    // The table is held as single beats, because Verilator fails on an associative array of
    // unpacked entries.
    function void image_entry(dram_addr_t addr, output entry_beats_t beats);
      dram_addr_t word;
      foreach (beats[b]) begin
        word = addr + dram_addr_t'(16 * b);
        beats[b] = '0;
        if (dram_words.exists(word)) beats[b] = dram_words[word];
      end
    endfunction

    function void image_store(dram_addr_t addr, entry_beats_t beats);
      foreach (beats[b]) dram_words[addr+dram_addr_t'(16*b)] = beats[b];
    endfunction

    // Entries the test writes into DRAM before the cache can hold them.
    function void preload_entry(dram_addr_t addr, entry_beats_t beats);
      image_store(addr, beats);
    endfunction

    function void set_read_error(dram_addr_t addr);
      dram_read_error[addr] = 1'b1;
    endfunction

    // A learner write-back as the DRAM port completed it. An error response leaves DRAM as it was.
    function void apply_learner_commit(dram_addr_t addr, entry_beats_t beats, bit okay);
      if (okay) image_store(addr, beats);
      else defect_error = 1'b1;
    endfunction

    function void count_learner_lookup();
      learner_lookups++;
    endfunction

    // The lookup is decided on the table as it stands when the 3-bit request is issued.
    function void defect_lookup(bs_ref_job job);
      entry_beats_t beats;
      int unsigned  positions[$];
      lookup_view_e view = VIEW_TABLE;
      job.lookup_sent = 1'b1;
      job.entry_addr = key_entry_address(job.key);
      defect_lookups++;
      foreach (view_plans[i]) begin
        if (view_plans[i].address == job.entry_addr) begin
          view = view_plans[i].view;
          view_plans.delete(i);
          break;
        end
      end
      image_entry(job.entry_addr, beats);
      if (view == VIEW_LEARNED) beats = entry_as_learned(job.entry_addr);
      job.mask_result = mask_result(
          beats,
          dram_read_error.exists(
              job.entry_addr
          ) || view == VIEW_BAD_FILL,
          job.key,
          promote_level()
      );
      promoted_positions(beats, promote_level(), positions);
      m_plane(positions, job.mask);
      note($sformatf(
           "%s lookup at 0x%010h gives %s with %0d positions",
           job.describe(),
           job.entry_addr,
           job.mask_result.name(),
           positions.size()
           ));
    endfunction

    // The job waits for the result here, so the defect-bad flag is exact.
    function void take_mask_result(bs_ref_job job);
      if (!job.lookup_sent)
        error($sformatf("%s reached the mask step without a lookup", job.describe()));
      job.defect_bad = job.mask_result == RESULT_BAD;
      if (!job.result_needed) defect_lookups_needed++;
      job.result_needed = 1'b1;
    endfunction

    // A result that arrives after the job has ended may or may not reach its completion.
    function bit cpl_matches(bs_ref_job job, logic [31:0] value);
      cpl_t mask = '1;
      if (job.defect_bad_either) mask.flags.defect_bad = 1'b0;
      return (value & mask) == (job.cpl & mask);
    endfunction

    // Every AXI read the block issues, in handshake order.
    function void observe_dram_read(dram_addr_t addr, int unsigned id);
      stat[STAT_DEFECT_MISSES]++;
      if (!expected_reads.exists(addr))
        error($sformatf(
              "DRAM read of 0x%010h (ID %0d) matches the entry of no job since the last table change",
              addr,
              id
              ));
    endfunction

    function void observe_fill(dram_addr_t addr, entry_beats_t beats, bit response_error);
      if (fill_bad(beats, response_error)) begin
        stat[STAT_DEFECT_BAD]++;
        defect_error = 1'b1;
      end
    endfunction

    // Hits and misses depend on cache timing. The cache drops the lookup of a job that has left
    // its slot, maybe before it is counted, so only lookups whose job waited for the result are
    // sure to count. A failed write-back with joined owners reads its entry again, and that read
    // is a miss of no new lookup, so each learner write error allows one more count.
    function string check_defect_counts(longint unsigned hits, longint unsigned misses);
      longint unsigned low = defect_lookups_needed + learner_lookups + learner_refetches;
      longint unsigned high = defect_lookups + learner_lookups + defect_prefetches +
          stat[STAT_LEARN_ERRORS] + learner_refetches;
      if (hits + misses < low || hits + misses > high)
        return $sformatf(
            "DEFECT_HITS %0d + DEFECT_MISSES %0d outside %0d to %0d (%0d lookups, %0d learner lookups, %0d prefetches)",
            hits,
            misses,
            low,
            high,
            defect_lookups,
            learner_lookups,
            defect_prefetches
        );
      return "";
    endfunction

    // OUTPUT PACKET
    function void observe_packet(bs_out_packet packet);
      bs_ref_job   job = null;
      int unsigned count = packet.data.size();
      logic [BEAT_W-1:0] status_beat;
      logic [BEAT_W-1:0] expected_beat;
      int unsigned wrong;

      // With a tag in use twice, the status word tells the jobs apart.
      foreach (jobs[i]) begin
        if (jobs[i].state == JOB_FINAL && jobs[i].tag == packet.tid) begin
          if (job == null) job = jobs[i];
          if (count > 0 && cpl_matches(
                  jobs[i], packet.data[count-1][31:0]
              ) && packet.data[count-1][61:32] == jobs[i].key) begin
            job = jobs[i];
            break;
          end
        end
      end
      if (job == null) begin
        string states = "";
        foreach (jobs[i]) begin
          if (jobs[i].tag == packet.tid && jobs[i].state != JOB_DONE && jobs[i].state != JOB_LOST)
            states = {states, " ", jobs[i].state.name()};
        end
        error($sformatf(
              "output packet of %0d beats for tag 0x%02h, which has no finished job%s",
              count,
              packet.tid,
              states == "" ? "" : {" (active:", states, ")"}
              ));
        return;
      end

      // framing
      for (int b = 0; b < count; b++) begin
        if (packet.user[b] != (b == count - 1) || packet.last[b] != (b == count - 1)) begin
          error($sformatf(
                "%s output beat %0d of %0d has tuser %0d tlast %0d",
                job.describe(),
                b,
                count,
                packet.user[b],
                packet.last[b]
                ));
          break;
        end
      end
      if (count != ((job.send_data || job.send_erased) ? OUT_BEATS : 1)) begin
        error($sformatf("%s status %s sent %0d beats", job.describe(), job.status.name(), count));
      end

      // status beat
      status_beat = packet.data[count-1];
      if (cpl_matches(job, status_beat[31:0])) job.cpl = status_beat[31:0];
      if (status_beat[31:0] != job.cpl)
        error($sformatf(
              "%s status beat entry 0x%08h, expected 0x%08h",
              job.describe(),
              status_beat[31:0],
              job.cpl
              ));
      if (status_beat[61:32] != job.key)
        error($sformatf("%s status beat key 0x%08h", job.describe(), status_beat[61:32]));
      if (status_beat[BEAT_W-1:62] != '0)
        error($sformatf("%s status beat upper bits 0x%h", job.describe(), status_beat[BEAT_W-1:62]
              ));

      // data beats
      if (count == OUT_BEATS && (job.send_data || job.send_erased)) begin
        wrong = 0;
        for (int b = 0; b < DATA_BEATS; b++) begin
          expected_beat = job.send_erased ? '1 : plane_beat(job.x, b);
          if (packet.data[b] != expected_beat) begin
            if (wrong == 0)
              error($sformatf(
                    "%s data beat %0d is 0x%032h, expected 0x%032h",
                    job.describe(),
                    b,
                    packet.data[b],
                    expected_beat
                    ));
            wrong++;
          end
          if (job.send_data && packet.data[b] != plane_beat(job.stored, b) && wrong == 0) begin
            error($sformatf(
                  "%s declared OK but beat %0d differs from the stored codeword", job.describe(), b
                  ));
            wrong++;
          end
        end
        if (wrong > 1) error($sformatf("%s has %0d wrong data beats", job.describe(), wrong));
      end

      job.state = JOB_DONE;
      job.done_cycle = packet.end_cycle;
      if (job.slot >= 0 && slot_job[job.slot] == job) begin
        slot_job[job.slot] = null;
        slot_free_cycle[job.slot] = packet.end_cycle;
        slot_free_known[job.slot] = cpl_expected.size() < CPL_QUEUE_DEPTH;
      end
      if (job.status == STATUS_OK && job.learn && job.reads >= 2) begin
        run_learner(job);
        if (job.slot >= 0) slot_free_known[job.slot] = 1'b0;
      end
      cpl_expected.push_back(job.cpl);
      stat[STAT_JOBS_DONE]++;
      note($sformatf("%s output checked", job.describe()));
    endfunction

    // LEARNER
    // The entry at an address as the learner will find it, after the writes still in flight.
    function entry_beats_t entry_as_learned(dram_addr_t address);
      entry_beats_t beats;
      for (int i = learn_writes.size() - 1; i >= 0; i--) begin
        if (learn_writes[i].address == address && !learn_writes[i].error) begin
          foreach (beats[b]) beats[b] = learn_writes[i].beats[b];
          return beats;
        end
      end
      image_entry(address, beats);
      return beats;
    endfunction

    function void plan_lookup_view(dram_addr_t address, lookup_view_e view);
      view_plan_t plan;
      plan.address = address;
      plan.view = view;
      view_plans.push_back(plan);
    endfunction

    // The test's plan for the learner's next fetches of an entry. Only a run whose lookup has to
    // read DRAM itself takes one, so the test must see to it that the line is not cached.
    function void plan_learner_fetches(dram_addr_t address, fetch_fault_e first,
                                       fetch_fault_e second = FETCH_CLEAN);
      fetch_plan_t plan;
      plan.address = address;
      plan.first = first;
      plan.second = second;
      fetch_plans.push_back(plan);
    endfunction

    // A corrupt entry is fetched once more and rebuilt when the second fetch, OKAY on every beat,
    // finds it corrupt again. A read error in either fetch abandons the run. Flips on the bus in
    // both fetches rebuild a good entry too, because the block cannot tell them from a corrupt copy.
    function learn_path_e learner_path(dram_addr_t address, entry_beats_t beats);
      fetch_plan_t plan;
      bit          stored_bad = beats[0][31] && check_entry(beats) != ENTRY_OK;
      bit          first_bad;
      bit          second_bad;
      plan.address = address;
      plan.first = FETCH_CLEAN;
      plan.second = FETCH_CLEAN;
      foreach (fetch_plans[i]) begin
        if (fetch_plans[i].address == address) begin
          plan = fetch_plans[i];
          fetch_plans.delete(i);
          break;
        end
      end
      if (dram_read_error.exists(address) || plan.first == FETCH_SLVERR) return LEARN_ABANDON_BAD;
      first_bad = stored_bad || beats[0][31] && plan.first == FETCH_FLIP;
      if (!first_bad) return LEARN_UPDATE;
      learner_refetches++;
      if (plan.second == FETCH_SLVERR) return LEARN_ABANDON_BAD;
      second_bad = stored_bad || beats[0][31] && plan.second == FETCH_FLIP;
      if (!second_bad) return LEARN_UPDATE;
      return LEARN_REBUILD;
    endfunction

    // Runs after the output packet of a job that completed OK with learning on and two or more
    // reads. Runs are served in the order the packets ended, so each sees the one before.
    function void run_learner(bs_ref_job job);
      learn_job_t     input_job;
      learn_result_t  result;
      entry_beats_t   old_beats;
      lookup_e        outcome;
      learn_write_t   write;
      dram_addr_t     address = key_entry_address(job.key);

      input_job.key = job.key;
      input_job.page_type = job.page_type;
      input_job.mode = job.record.mode;
      input_job.table_word = llr_table[job.page_type][job.record.mode];
      input_job.h = job.record.h;
      input_job.s1 = job.record.s1;
      input_job.s2 = job.record.s2;
      input_job.x = job.x;
      foreach (input_job.d[c]) input_job.d[c] = '0;
      for (int r = 1; r < job.records.size(); r++)
      foreach (input_job.d[c]) input_job.d[c] |= job.records[r-1].h[c] ^ job.records[r].h[c];

      old_beats = entry_as_learned(address);
      outcome = lookup(old_beats, dram_read_error.exists(address), job.key);
      job.learn_path = learner_path(address, old_beats);
      case (job.learn_path)
        LEARN_REBUILD: begin
          result = learn_run(LOOKUP_ABSENT, empty_entry(job.key), input_job,
                             learn_config(learn_cfg), 1'b1);
          stat[STAT_DEFECT_REBUILDS]++;
        end
        LEARN_ABANDON_BAD:
        result = learn_run(LOOKUP_BAD, decode_entry(old_beats), input_job, learn_config(learn_cfg));
        default:
        result = learn_run(outcome, decode_entry(old_beats), input_job, learn_config(learn_cfg));
      endcase
      learn_runs++;
      count_learner_lookup();
      note($sformatf(
           "%s learner: %s, %0d evidence, %0d hits, %0d flips, %0d aged out, %0d new, %0d over",
           job.describe(),
           result.write ? "write" : "abandon",
           result.evidence_count,
           result.hits,
           result.flips,
           result.dropped_age,
           result.added,
           result.dropped_overflow
           ));
      job.learn_result = result;
      if (!result.write) return;

      write.job_serial = job.serial;
      write.address = address;
      write.beats = result.beats;
      write.error = dram_write_errors.exists(address);
      learn_writes.push_back(write);
      if (write.error) begin
        stat[STAT_LEARN_ERRORS]++;
        defect_error = 1'b1;
      end else begin
        stat[STAT_LEARN_COMMITS]++;
        job.cpl.flags.learned = 1'b1;
      end
    endfunction

    // A write burst the DRAM slave completed, checked field by field against the prediction.
    function void observe_entry_write(dram_addr_t address, entry_beats_t beats, bit failed);
      learn_write_t  write;
      defect_entry_t seen;
      defect_entry_t wanted;
      string         where;
      // A burst that closed in the cycle reset came belongs to a run from before the reset.
      if (learn_writes.size() == 0 && learn_writes_cut.size() > 0)
        learn_writes.push_back(learn_writes_cut.pop_front());
      if (learn_writes.size() == 0) begin
        error($sformatf("entry write to 0x%010h that no learner run predicts", address));
        return;
      end
      write = learn_writes.pop_front();
      where = $sformatf("learner write of job %0d", write.job_serial);
      if (address != write.address)
        error($sformatf("%s to 0x%010h, expected 0x%010h", where, address, write.address));
      if (failed != write.error)
        error($sformatf(
              "%s answered %s, the slave was set to %s",
              where,
              failed ? "error" : "OKAY",
              write.error ? "error" : "OKAY"
              ));
      seen = decode_entry(beats);
      wanted = decode_entry(write.beats);
      if (beats[0] != write.beats[0])
        error($sformatf(
              "%s header %s crc 0x%04h raw 0x%032h, expected %s crc 0x%04h raw 0x%032h",
              where,
              learn_describe(
                  seen
              ),
              beats[0][127:112],
              beats[0],
              learn_describe(
                  wanted
              ),
              write.beats[0][127:112],
              write.beats[0]
              ));
      for (int s = 0; s < int'(ENTRY_SLOTS); s++) begin
        if (seen.slots[s] != wanted.slots[s]) begin
          error($sformatf(
                "%s slot %0d is %s, expected %s",
                where,
                s,
                learn_slot_text(
                    seen.slots[s]
                ),
                learn_slot_text(
                    wanted.slots[s]
                )
                ));
          break;
        end
      end
      for (int b = 1; b < int'(ENTRY_BEATS); b++) begin
        if (beats[b] != write.beats[b]) begin
          error($sformatf(
                "%s beat %0d is 0x%032h, expected 0x%032h", where, b, beats[b], write.beats[b]));
          break;
        end
      end
      apply_learner_commit(address, write.beats, !failed);
    endfunction

    // COMPLETION QUEUE
    function void observe_pop();
      if (cpl_expected.size() == 0) begin
        error("CPL_POP accepted with no completion expected");
        return;
      end
      void'(cpl_expected.pop_front());
    endfunction

    // A CPL_HEAD read. Zero is accepted while the oldest entry may not be pushed yet.
    function void observe_head(logic [31:0] value);
      if (value == '0) return;
      if (cpl_expected.size() == 0) begin
        error($sformatf("CPL_HEAD reads 0x%08h with no completion expected", value));
        return;
      end
      if (value != cpl_expected[0])
        error($sformatf("CPL_HEAD reads 0x%08h, expected 0x%08h", value, cpl_expected[0]));
    endfunction

    // SUMMARY
    function int unsigned outstanding();
      int unsigned count = 0;
      foreach (jobs[i]) begin
        if (jobs[i].state != JOB_DONE && jobs[i].state != JOB_LOST) count++;
      end
      return count;
    endfunction

    function int unsigned count_status(status_e status, int unsigned from_serial = 0);
      int unsigned count = 0;
      foreach (jobs[i]) begin
        if (jobs[i].serial >= from_serial && jobs[i].state == JOB_DONE && jobs[i].status == status)
          count++;
      end
      return count;
    endfunction

    function bs_ref_job find_tag(logic [TAG_W-1:0] tag);
      for (int i = jobs.size() - 1; i >= 0; i--) begin
        if (jobs[i].tag == tag) return jobs[i];
      end
      return null;
    endfunction

    // DECODER STALLS
    // Stall cycles of every predicted decode if its frame runs alone, queued by slot. The
    // harness takes them in dispatch order and knows whether the frame did run alone.
    longint unsigned frame_stalls[NUM_SLOTS][$];

    function void predict_stalls(bs_ref_job job, int unsigned limit);
      if (job.slot < 0 || job.slot >= NUM_SLOTS) return;
      frame_stalls[job.slot].push_back(isolated_frame_stalls(matrix_image, dec.end_pass, limit));
    endfunction

    function string pending_list();
      string text = "";
      foreach (jobs[i]) begin
        if (jobs[i].state != JOB_DONE && jobs[i].state != JOB_LOST)
          text = {
            text,
            $sformatf("\n  %s step %0d %s", jobs[i].describe(), jobs[i].step, jobs[i].state.name())
          };
      end
      return text;
    endfunction
  endclass

endpackage
