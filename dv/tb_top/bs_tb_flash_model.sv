module bs_tb_flash_model
  import bs_pkg::*;
  import bs_dec_model_pkg::*;
  import bs_ref_model_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              sense_req_valid,
    output logic              sense_req_ready,
    input  logic [TID_W-1:0]  sense_req_tid,
    input  logic [KEY_W-1:0]  sense_req_key,
    input  logic [1:0]        sense_req_page_type,
    input  logic [1:0]        sense_req_mode,
    input  logic              sense_flush_req,
    output logic              sense_flush_ack,
    output logic              s_sense_tvalid,
    input  logic              s_sense_tready,
    output logic [BEAT_W-1:0] s_sense_tdata,
    output logic              s_sense_tlast,
    output logic [TID_W-1:0]  s_sense_tid
);

  localparam int unsigned TIMEOUT_GUARD = 64;  // cycles kept clear on each side of the timeout

  typedef struct {
    int          source;  // pool index, -1 erased page
    int unsigned rber_ppm;  // raw bit errors per million cells
    int unsigned weak_ppm;  // correct cells still read as weak
    int unsigned zeros;  // zero bits of an erased page
    bit          qlc;  // Gaussian channel, QLC cells instead of TLC
    real         wear;  // Gaussian channel, sigma scale
  } media_t;

  typedef struct {
    logic [KEY_W-1:0] key;
    fault_t           fault;
  } keyed_fault_t;

  typedef struct {
    logic [KEY_W-1:0] key;
    int unsigned      position;
    bit               value;  // read value of the simple channel
    int               level;  // pinned level of the Gaussian channel, -1 for the lowest storing value
  } stuck_cell_t;

  // KNOBS
  bs_ref_model      model;
  bit               ack_flush_enable = 1'b1;  // 0 keeps the flush open for good
  int unsigned      ack_delay_max = 12;
  int unsigned      req_ready_pct = 70;
  int unsigned      latency_min = 8;
  int unsigned      latency_max = 200;
  int unsigned      gap_pct = 2;  // idle cycles inside a packet
  int unsigned      flush_deliver_old = 0;  // pre-reset packets sent in the flush window
  bit               beat_at_release = 1'b0;  // a stray packet waits through reset
  int unsigned      timeout_cycles = 32'h0010_0000;
  channel_e         channel = CHANNEL_SIMPLE;
  int unsigned      default_rber_ppm = 1000;
  int unsigned      default_weak_ppm = 20000;
  media_t           media[logic [KEY_W-1:0]];
  keyed_fault_t     faults[$];
  stuck_cell_t      stuck[$];
  int unsigned      noise_seed[logic [KEY_W-1:0]];  // pages whose reads repeat from run to run
  logic [Z-1:0]     pool[$];  // NUM_COLS columns a codeword
  int unsigned      pool_words = 0;

  // STATE AND COUNTERS
  string            errors_q[$];
  bs_sense_record   pending[$];
  bs_sense_record   active;
  int unsigned      serial = 0;
  int unsigned      beat;
  int unsigned      gap_left;
  int unsigned      stall_at;
  int unsigned      stall_cycles;
  int unsigned      requests = 0;
  int unsigned      packets_sent = 0;
  int unsigned      drops_sent = 0;
  int unsigned      late_reads = 0;
  int unsigned      forced_late = 0;
  longint           cycle = 0;
  bit               in_reset = 1'b1;
  int unsigned      cycles_out_of_reset = 0;
  bit               flushing = 1'b0;  // flush request seen, not yet ended
  bit               flushed = 1'b0;  // requests allowed
  bit               flush_seen = 1'b0;
  int unsigned      ack_wait;
  int unsigned      old_to_deliver;
  longint           last_request_serial[NUM_SLOTS];
  logic [TID_W+KEY_W+4-1:0] held_request;
  bit               request_waiting = 1'b0;
  longint           request_valid_cycle = 0;
  longint           last_accept_cycle = 0;
  bit               ack_seen = 1'b0;
  bit               stalled_drop = 1'b0;  // reported once a test
  bit               trace = 1'b0;

  // EXACT GAPS
  // A read of a key set here gets exactly the given number of cycles without a beat, either
  // between its acceptance and its first beat (beat 0) or after the given beat. The outcome
  // follows from the gap alone: SENSE_TIMEOUT or more idle cycles time the read out.
  typedef struct {
    int unsigned gap;
    int unsigned after_beat;
  } exact_gap_t;

  exact_gap_t       exact_gaps[logic [KEY_W-1:0]];
  exact_gap_t       gap_of[int unsigned];  // by record serial
  int unsigned      exact_gap_reads = 0;  // gaps seen exactly as planned
  bit               gap_to_offer = 1'b0;  // a gap ends when the beat is offered, not taken
  longint           offer_cycle = 0;  // cycle whose handshake the current beat could first make

  // OPEN OUTCOMES
  // A read of a key set here gets no outcome at its request, because its first beat may come near
  // the timeout or be held back by the block. It is decided in the cycle the read would time out,
  // SENSE_TIMEOUT cycles after the one that follows the request: the read goes on if its first
  // beat has been taken by then, in the first cycle after the beat's handshake with
  // s_sense_tready high, and times out with a late packet otherwise.
  bit               open_outcome[logic [KEY_W-1:0]];

  // PLACED TRAFFIC
  // A read of a key in first_ready_at gets its packet ready in the given cycle of this model, as
  // an exact gap from its request. While ready_with_beat is set, no request is taken except in
  // the cycle in which that beat of the active packet, counted from 1, is offered.
  longint           first_ready_at[logic [KEY_W-1:0]];
  int unsigned      ready_with_beat = 0;

  // HELD PACKETS
  // A read whose fault is FAULT_HELD times out in the block, and its packet waits until the given
  // number of later requests of its slot has been accepted, or until the test releases it. It is
  // then sent in its turn among the other ready packets.
  int unsigned      hold_left[int unsigned];  // later requests still to come, by record serial
  int unsigned      held_reads = 0;
  int unsigned      held_sent = 0;

  function automatic bit has_old_pending();
    foreach (pending[i]) begin
      if (pending[i].pre_reset) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void fail(string text);
    errors_q.push_back($sformatf("flash: %s", text));
  endfunction

  // POOL
  function automatic int load_pool(string path);
    int          handle;
    string       line;
    logic [Z-1:0] value;
    int unsigned column = 0;
    pool.delete();
    pool_words = 0;
    handle = $fopen(path, "r");
    if (handle == 0) return -1;
    while (!$feof(
        handle
    )) begin
      line = "";
      if ($fgets(line, handle) == 0) break;
      if (line.len() < Z / 4) continue;
      if ($sscanf(line, "%h", value) != 1) continue;
      pool.push_back(value);
      column++;
      if (column == NUM_COLS) begin
        pool_words++;
        column = 0;
      end
    end
    $fclose(handle);
    return (column == 0) ? int'(pool_words) : -1;
  endfunction

  // MEDIA AND FAULTS
  function automatic void set_page(logic [KEY_W-1:0] key, int source, int unsigned rber_ppm,
                                   int unsigned weak_ppm = 20000);
    media_t entry;
    entry.source = source;
    entry.rber_ppm = rber_ppm;
    entry.weak_ppm = weak_ppm;
    entry.zeros = 0;
    entry.qlc = 1'b0;
    entry.wear = 1.0;
    media[key] = entry;
  endfunction

  // A page of the Gaussian channel, used when channel is CHANNEL_GAUSSIAN.
  function automatic void set_cell_page(logic [KEY_W-1:0] key, int source, bit qlc, real wear);
    media_t entry;
    entry.source = source;
    entry.rber_ppm = 0;
    entry.weak_ppm = 0;
    entry.zeros = 0;
    entry.qlc = qlc;
    entry.wear = wear;
    media[key] = entry;
  endfunction

  function automatic void set_erased(logic [KEY_W-1:0] key, int unsigned zeros);
    media_t entry;
    entry.source = -1;
    entry.rber_ppm = 0;
    entry.weak_ppm = 0;
    entry.zeros = zeros;
    entry.qlc = 1'b0;
    entry.wear = 1.0;
    media[key] = entry;
  endfunction

  function automatic void add_fault(logic [KEY_W-1:0] key, fault_e kind, int unsigned param = 0,
                                    bit after_next_request = 1'b0);
    keyed_fault_t entry;
    entry.key = key;
    entry.fault.kind = kind;
    entry.fault.param = param;
    entry.fault.after_next_request = after_next_request;
    faults.push_back(entry);
  endfunction

  function automatic void set_noise_seed(logic [KEY_W-1:0] key, int unsigned seed);
    noise_seed[key] = seed;
  endfunction

  function automatic void add_stuck(logic [KEY_W-1:0] key, int unsigned position, bit value);
    stuck_cell_t entry;
    entry.key = key;
    entry.position = position;
    entry.value = value;
    entry.level = -1;
    stuck.push_back(entry);
  endfunction

  function automatic void add_stuck_level(logic [KEY_W-1:0] key, int unsigned position,
                                          int unsigned level);
    stuck_cell_t entry;
    entry.key = key;
    entry.position = position;
    entry.value = 1'b0;
    entry.level = level;
    stuck.push_back(entry);
  endfunction

  function automatic fault_t take_fault(logic [KEY_W-1:0] key);
    fault_t none;
    none.kind = FAULT_NONE;
    none.param = 0;
    none.after_next_request = 1'b0;
    foreach (faults[i]) begin
      if (faults[i].key == key) begin
        none = faults[i].fault;
        faults.delete(i);
        break;
      end
    end
    return none;
  endfunction

  function automatic media_t page_of(logic [KEY_W-1:0] key);
    media_t entry;
    if (media.exists(key)) return media[key];
    entry.source = (pool_words == 0) ? 0 : int'(key % pool_words);
    entry.rber_ppm = default_rber_ppm;
    entry.weak_ppm = default_weak_ppm;
    entry.zeros = 0;
    entry.qlc = 1'b0;
    entry.wear = 1.0;
    return entry;
  endfunction

  // CHANNEL
  // Errors fall mostly on cells that the soft reads mark weak, so soft decoding gains.
  function automatic void make_planes(bs_sense_record rec);
    media_t      page = page_of(rec.key);
    int unsigned draw;
    int unsigned level;
    bit          flip;
    bit          value;

    rec.source = page.source;
    if (page.source >= 0 && pool_words == 0) fail("no codeword pool loaded");

    // A seeded page reads the same whatever traffic came before, so that two runs see the
    // same frames.
    if (noise_seed.exists(rec.key)) process::self().srandom(noise_seed[rec.key] ^ (rec.mode << 28));
    for (int c = 0; c < NUM_COLS; c++) begin
      rec.word[c] = (page.source < 0 || pool_words == 0) ? '1 :
          pool[(page.source % pool_words) * NUM_COLS + c];
      rec.h[c] = rec.word[c];
      rec.s1[c] = '0;
      rec.s2[c] = '0;
    end

    if (page.source < 0) begin
      for (int n = 0; n < int'(page.zeros); n++) begin
        int unsigned position;
        do position = $urandom_range(CODE_BITS - 1); while (rec.h[position/Z][position%Z] == 1'b0);
        rec.h[position/Z][position%Z] = 1'b0;
      end
    end else if (channel == CHANNEL_SIMPLE) begin
      for (int c = 0; c < NUM_COLS; c++) begin
        for (int j = 0; j < Z; j++) begin
          draw = $urandom_range(999_999);
          flip = draw < page.rber_ppm;
          if (flip) begin
            draw = $urandom_range(99);
            level = (draw < 55) ? 3 : (draw < 80) ? 2 : (draw < 93) ? 1 : 0;
          end else begin
            draw = $urandom_range(999_999);
            level = (draw < page.weak_ppm) ? $urandom_range(3, 1) : 0;
          end
          value = rec.word[c][j] ^ flip;
          rec.h[c][j] = value;
          if (rec.mode == READ_SOFT2) begin
            rec.s1[c][j] = level >= 2;
          end else if (rec.mode == READ_SOFT3) begin
            rec.s1[c][j] = level[1];
            rec.s2[c][j] = level[0];
          end
        end
      end
    end else begin
      gaussian_planes(rec, page);
    end

    foreach (stuck[i]) begin
      if (stuck[i].key == rec.key && !(channel == CHANNEL_GAUSSIAN && page.source >= 0)) begin
        rec.h[stuck[i].position/Z][stuck[i].position%Z] = stuck[i].value;
        rec.s1[stuck[i].position/Z][stuck[i].position%Z] = 1'b0;
        rec.s2[stuck[i].position/Z][stuck[i].position%Z] = 1'b0;
      end
    end
    if (rec.fault.kind == FAULT_ALL_ONES) begin
      foreach (rec.h[c]) begin
        rec.h[c] = '1;
        rec.s1[c] = '0;
        rec.s2[c] = '0;
      end
    end
    rec.planes_made = 1'b1;
  endfunction

  // GAUSSIAN CHANNEL
  // Threshold-voltage model of the channel note: Gray-coded levels, the erased level lower and
  // wider, the page's hard bit from the level read, soft bits from the distance to the
  // nearest of the page's own thresholds in steps of an eighth of the level spacing.
  function automatic real gauss();
    real first = (real'($urandom) + 1.0) / 4294967296.0;
    real second = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(first)) * $cos(6.283185307179586 * second);
  endfunction

  function automatic bit level_bit(int unsigned level, int unsigned page, int unsigned pages);
    int unsigned gray = level ^ (level >> 1);
    return !gray[pages-1-page];
  endfunction

  function automatic void gaussian_planes(bs_sense_record rec, media_t page_media);
    int unsigned levels = page_media.qlc ? 16 : 8;
    int unsigned pages = page_media.qlc ? 4 : 3;
    int unsigned page = (rec.page_type >= pages) ? pages - 1 : rec.page_type;
    real         spacing = page_media.qlc ? 0.3 : 0.6;
    real         delta = spacing / 8.0;
    real         mean[16];
    real         sigma[16];
    real         threshold[15];
    real         page_threshold[$];
    int unsigned with_bit[2][$];
    int unsigned pinned[int unsigned];
    int unsigned level;
    int unsigned read_level;
    real         vt;
    real         distance;

    for (int l = 0; l < int'(levels); l++) begin
      mean[l] = spacing * l;
      sigma[l] = 0.05 * page_media.wear;
      with_bit[level_bit(l, page, pages)].push_back(l);
    end
    mean[0] = -0.5 * spacing;
    sigma[0] = 1.5 * sigma[0];
    for (int t = 0; t < int'(levels) - 1; t++) begin
      threshold[t] = (mean[t] + mean[t+1]) / 2.0;
      if (level_bit(t, page, pages) != level_bit(t + 1, page, pages))
        page_threshold.push_back(threshold[t]);
    end

    foreach (stuck[i]) begin
      if (stuck[i].key == rec.key)
        pinned[stuck[i].position] = (stuck[i].level >= 0) ? stuck[i].level % levels :
            with_bit[stuck[i].value][0];
    end

    for (int c = 0; c < NUM_COLS; c++) begin
      for (int j = 0; j < Z; j++) begin
        level = with_bit[rec.word[c][j]][$urandom_range(levels/2-1)];
        if (pinned.exists(c * Z + j)) level = pinned[c*Z+j];
        vt = mean[level] + sigma[level] * gauss();
        read_level = 0;
        for (int t = 0; t < int'(levels) - 1; t++) if (threshold[t] <= vt) read_level = t + 1;
        distance = 1.0e9;
        foreach (page_threshold[t]) begin
          real gap = (vt > page_threshold[t]) ? vt - page_threshold[t] : page_threshold[t] - vt;
          if (gap < distance) distance = gap;
        end
        rec.h[c][j] = level_bit(read_level, page, pages);
        if (rec.mode != READ_HARD) rec.s1[c][j] = distance < 2.0 * delta;
        if (rec.mode == READ_SOFT3)
          rec.s2[c][j] = distance < delta || distance >= 2.0 * delta && distance < 3.0 * delta;
      end
    end
  endfunction

  function automatic logic [BEAT_W-1:0] beat_data(bs_sense_record rec, int unsigned index);
    if (rec.stray || index >= rec.expected_beats) return {$urandom, $urandom, $urandom, $urandom};
    case (index / PLANE_BEATS)
      0: return sense_beat(rec.h, index % PLANE_BEATS);
      1: return sense_beat(rec.s1, index % PLANE_BEATS);
      default: return sense_beat(rec.s2, index % PLANE_BEATS);
    endcase
  endfunction

  // Beats after the first of a packet that the block drops are taken without stall.
  function automatic bit dropped_beat(bs_sense_record rec);
    if (rec.pre_reset) return rec.beats_after_reset > 0;
    if (rec.beats_sent == 0) return 1'b0;
    return rec.stray || rec.result == READ_TIMED_OUT || rec.beats_sent >= rec.expected_beats;
  endfunction

  function automatic bit held(bs_sense_record rec);
    return hold_left.exists(rec.serial) && hold_left[rec.serial] > 0;
  endfunction

  // Nothing in flight and nothing left to send, but late packets that wait for requests.
  function automatic bit quiet();
    if (active != null) return 1'b0;
    foreach (pending[i]) begin
      if (held(pending[i])) continue;
      if (!(pending[i].fault.kind == FAULT_LATE && pending[i].fault.after_next_request &&
            last_request_serial[pending[i].tid.slot] == pending[i].serial))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned held_waiting();
    int unsigned count = 0;
    foreach (pending[i]) count += held(pending[i]);
    return count;
  endfunction

  // Releases the oldest held packet of an identifier, or every held packet. Returns the count.
  function automatic int unsigned release_held(bit every = 1'b1, logic [TID_W-1:0] tid = '0);
    int unsigned count = 0;
    foreach (pending[i]) begin
      if (held(pending[i]) && (every || pending[i].send_tid == tid)) begin
        hold_left[pending[i].serial] = 0;
        count++;
        if (!every) break;
      end
    end
    return count;
  endfunction

  function automatic void count_later_request(bs_sense_record rec);
    foreach (pending[i]) begin
      if (held(pending[i]) && pending[i].tid.slot == rec.tid.slot) hold_left[pending[i].serial]--;
    end
  endfunction

  // REQUESTS
  function automatic void accept_request();
    bs_sense_record rec = new();
    bs_sense_record stray_packet;
    rec.serial = serial++;
    rec.tid = tid_t'(sense_req_tid);
    rec.key = key_t'(sense_req_key);
    rec.page_type = page_type_e'(sense_req_page_type);
    rec.mode = read_mode_e'(sense_req_mode);
    rec.accept_cycle = cycle;
    rec.valid_cycle = request_waiting ? request_valid_cycle : cycle;
    rec.channel_idle = rec.valid_cycle > last_accept_cycle + 8;
    last_accept_cycle = cycle;
    rec.last_activity = cycle;
    rec.send_tid = sense_req_tid;
    rec.expected_beats = mode_beats(rec.mode);
    rec.fault = take_fault(rec.key);
    rec.ready_cycle = cycle + $urandom_range(latency_max, latency_min);
    requests++;
    if (sense_req_mode > 2) fail($sformatf("request mode %0d", sense_req_mode));
    if (rec.tid.slot < NUM_SLOTS) last_request_serial[rec.tid.slot] = rec.serial;
    if (model != null) model.observe_request(rec);

    case (rec.fault.kind)
      FAULT_TRUNCATE: begin
        if (rec.fault.param >= rec.expected_beats - 1) rec.fault.param = rec.expected_beats - 2;
        rec.send_beats = rec.fault.param + 1;
      end
      FAULT_OVERRUN: rec.send_beats = rec.expected_beats + ((rec.fault.param == 0) ? 1 : rec.fault.param);
      default: rec.send_beats = rec.expected_beats;
    endcase

    if (open_outcome.exists(rec.key)) begin
      rec.outcome_open = 1'b1;
      open_outcome.delete(rec.key);
    end
    if (first_ready_at.exists(rec.key)) begin
      exact_gaps[rec.key] = '{gap: first_ready_at[rec.key] - cycle, after_beat: 0};
      first_ready_at.delete(rec.key);
    end
    if (rec.fault.kind == FAULT_LATE) declare_late(rec);
    if (exact_gaps.exists(rec.key)) plan_exact_gap(rec);
    if (hold_left.num() > 0) count_later_request(rec);
    if (rec.fault.kind == FAULT_HELD) begin
      declare_late(rec);
      rec.urgent = 1'b0;
      hold_left[rec.serial] = rec.fault.param;
      held_reads++;
    end

    if (rec.fault.kind == FAULT_WRONG_TID) begin
      stray_packet = new();
      stray_packet.serial = serial++;
      stray_packet.stray = 1'b1;
      stray_packet.urgent = 1'b1;
      stray_packet.counted_drop = 1'b1;
      stray_packet.send_tid = (rec.fault.param % 2 == 0) ? {2'd3, GEN_W'($urandom)} :
          {rec.tid.slot, GEN_W'(rec.tid.gen - 1)};
      stray_packet.send_beats = $urandom_range(40, 1);
      stray_packet.expected_beats = 0;
      stray_packet.ready_cycle = cycle + 1;
      pending.push_back(stray_packet);
    end
    pending.push_back(rec);
  endfunction

  function automatic void plan_exact_gap(bs_sense_record rec);
    exact_gap_t plan = exact_gaps[rec.key];
    exact_gaps.delete(rec.key);
    if (plan.after_beat >= rec.send_beats) plan.after_beat = rec.send_beats - 1;
    gap_of[rec.serial] = plan;
    if (plan.after_beat != 0) return;
    rec.ready_cycle = cycle + plan.gap;
    if (plan.gap >= timeout_cycles && !rec.outcome_open) begin
      rec.result = READ_TIMED_OUT;
      rec.counted_drop = 1'b1;
      late_reads++;
      if (model != null) model.observe_read_end(rec);
    end
  endfunction

  function automatic bit exact(bs_sense_record rec);
    return rec != null && gap_of.exists(rec.serial);
  endfunction

  // The first beat after a planned gap checks that the block took no beat in between.
  function automatic void check_exact_gap(int unsigned taken);
    exact_gap_t  plan = gap_of[active.serial];
    longint      idle = (gap_to_offer ? offer_cycle : cycle) - active.last_activity - 1;
    if (taken != plan.after_beat) return;
    if (idle != plan.gap)
      fail($sformatf(
           "tid 0x%02h: %0d idle cycles before beat %0d, %0d planned",
           active.send_tid,
           idle,
           taken,
           plan.gap
           ));
    else exact_gap_reads++;
  endfunction

  // The read times out in the block, and its packet, if sent, comes after the timeout.
  function automatic void declare_late(bs_sense_record rec);
    if (trace)
      $display(
          "%0t flash: tid 0x%02h accepted at %0d made late, last activity %0d",
          $time,
          rec.send_tid,
          rec.accept_cycle,
          rec.last_activity
      );
    rec.result = READ_TIMED_OUT;
    rec.counted_drop = 1'b1;
    rec.ready_cycle = rec.last_activity + timeout_cycles + TIMEOUT_GUARD;
    rec.urgent = rec.fault.after_next_request;
    late_reads++;
    if (model != null) model.observe_read_end(rec);
  endfunction

  // Runs before the handshakes of the cycle. A first beat still held back in the timeout cycle
  // makes its whole packet late, to be dropped and counted once, and the beats from the next
  // cycle on are taken without stall.
  function automatic void decide_open(bs_sense_record rec);
    if (rec == null || !rec.outcome_open) return;
    if (rec.beats_sent > 0 && rec.last_activity < cycle && s_sense_tready === 1'b1) begin
      rec.outcome_open = 1'b0;
      return;
    end
    if (cycle < rec.accept_cycle + 1 + timeout_cycles) return;
    rec.outcome_open = 1'b0;
    rec.result = READ_TIMED_OUT;
    rec.counted_drop = 1'b1;
    late_reads++;
    if (model != null) model.observe_read_end(rec);
  endfunction

  function automatic bit eligible(bs_sense_record rec);
    if (rec.ready_cycle > cycle) return 1'b0;
    if (flushing) return rec.pre_reset && old_to_deliver > 0;
    if (rec.pre_reset) return 1'b0;
    if (!flushed) return 1'b0;
    if (held(rec)) return 1'b0;
    if (rec.fault.kind == FAULT_LATE && rec.fault.after_next_request &&
        last_request_serial[rec.tid.slot] == rec.serial)
      return 1'b0;

    // the next request of that slot answers only after the late packet
    if (!rec.stray) begin
      foreach (pending[i]) begin
        if (pending[i].fault.kind == FAULT_LATE && pending[i].fault.after_next_request &&
            !pending[i].pre_reset && pending[i].tid.slot == rec.tid.slot &&
            pending[i].serial < rec.serial)
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void start_next();
    int choice = -1;
    int count = 0;
    foreach (pending[i]) begin
      if (eligible(pending[i]) && pending[i].urgent) begin
        choice = i;
        break;
      end
    end
    if (choice < 0) begin
      foreach (pending[i]) begin
        if (eligible(pending[i])) begin
          count++;
          if ($urandom_range(count - 1) == 0) choice = i;
        end
      end
    end
    if (choice < 0) return;
    active = pending[choice];
    pending.delete(choice);
    if (active.pre_reset) begin
      active.counted_drop = 1'b1;
      old_to_deliver--;
    end
    if (!active.stray && !active.planes_made) make_planes(active);
    active.start_cycle = cycle;
    beat = 0;
    gap_left = 0;
    stall_at = active.send_beats + 1;
    stall_cycles = 0;
    if (exact(active) && gap_of[active.serial].after_beat != 0) begin
      stall_at = gap_of[active.serial].after_beat;
      stall_cycles = gap_of[active.serial].gap;
    end else if (!active.pre_reset && active.result == READ_PENDING) begin
      if (active.fault.kind == FAULT_STALL) begin
        stall_at = $urandom_range(active.send_beats - 1, 1);
        stall_cycles = active.fault.param;
        if (stall_cycles + 2 * TIMEOUT_GUARD > timeout_cycles)
          stall_cycles = (timeout_cycles > 2 * TIMEOUT_GUARD) ? timeout_cycles - 2 * TIMEOUT_GUARD : 0;
      end else if (active.fault.kind == FAULT_STALL_TIMEOUT) begin
        stall_at = (active.fault.param == 0 || active.fault.param >= active.send_beats) ?
            active.send_beats / 2 : active.fault.param;
        stall_cycles = timeout_cycles + 2 * TIMEOUT_GUARD;
      end
    end
  endfunction

  // A read still waiting close to the timeout is made late, so that its outcome is clear.
  function automatic void guard_timeouts();
    foreach (pending[i]) begin
      if (!pending[i].stray && !pending[i].pre_reset && pending[i].result == READ_PENDING && !exact(
              pending[i]
          ) && cycle - pending[i].last_activity + TIMEOUT_GUARD >= timeout_cycles) begin
        forced_late++;
        declare_late(pending[i]);
      end
    end
    if (active != null && !active.stray && !active.pre_reset && active.result == READ_PENDING &&
        !exact(
            active
        ) && cycle - active.last_activity + TIMEOUT_GUARD >= timeout_cycles && gap_left == 0)
      fail($sformatf(
           "packet of tid 0x%02h held %0d cycles by the block, close to the timeout",
           active.send_tid,
           cycle - active.last_activity
           ));
  endfunction

  function automatic void end_packet();
    if (trace)
      $display(
          "%0t flash: packet tid 0x%02h of %0d beats, accepted at %0d, sent %0d to %0d, fault %s, %s%s%s",
          $time,
          active.send_tid,
          active.beats_sent,
          active.accept_cycle,
          active.start_cycle,
          cycle,
          active.fault.kind.name(),
          active.result.name(),
          active.stray ? " stray" : "",
          active.pre_reset ? " from before reset" : ""
      );
    packets_sent++;
    if (active.pre_reset) begin
      if (active.beats_after_reset > 0) begin
        drops_sent++;
        if (model != null) model.observe_drop();
      end
    end else if (active.stray || active.result == READ_TIMED_OUT && active.counted_drop &&
                 active.beats_sent > 0 && !active.timed_out_inside) begin
      drops_sent++;
      if (model != null) model.observe_drop();
    end else if (active.result == READ_PENDING) begin
      case (active.fault.kind)
        FAULT_TRUNCATE: active.result = READ_TRUNCATED;
        FAULT_OVERRUN:  active.result = READ_OVERRUN;
        default:        active.result = READ_DELIVERED;
      endcase
      if (model != null) model.observe_read_end(active);
    end
    active = null;
  endfunction

  function automatic void mark_reset();
    foreach (pending[i]) begin
      pending[i].pre_reset = 1'b1;
      pending[i].ready_cycle = cycle;
    end
    if (active != null) begin
      active.pre_reset = 1'b1;
      active.beats_after_reset = 0;
      gap_left = 0;
      stall_at = active.send_beats + 1;
    end
  endfunction

  // MAIN LOOP
  initial begin
    int seed;
    bit accepted;
    bit offering;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    trace = $test$plusargs("FLASH_TRACE");
    process::self().srandom(seed ^ 32'h5EED_F1A5);
    foreach (last_request_serial[s]) last_request_serial[s] = -1;
    active = null;
    sense_req_ready = 1'b0;
    sense_flush_ack = 1'b0;
    s_sense_tvalid = 1'b0;
    s_sense_tlast = 1'b0;
    s_sense_tid = '0;
    s_sense_tdata = '0;

    forever begin
      @(posedge clk);
      cycle++;

      // RESET AND FLUSH
      if (rst_n !== 1'b1) begin
        if (!in_reset) mark_reset();
        in_reset = 1'b1;
        cycles_out_of_reset = 0;
        flushing = 1'b0;
        flushed = 1'b0;
        flush_seen = 1'b0;
        ack_seen = 1'b0;
        sense_flush_ack <= 1'b0;
        if (sense_req_valid === 1'b1) fail("sense_req_valid high in reset");
        if (sense_flush_req === 1'b1) fail("sense_flush_req high in reset");
        if (beat_at_release && active == null) begin
          active = new();
          active.serial = serial++;
          active.stray = 1'b1;
          active.pre_reset = 1'b1;
          active.send_tid = TID_W'($urandom);
          active.send_beats = $urandom_range(4, 1);
          beat = 0;
          gap_left = 0;
          stall_at = active.send_beats + 1;
          beat_at_release = 1'b0;
        end
      end else begin
        in_reset = 1'b0;
        cycles_out_of_reset++;
        if (cycles_out_of_reset == 2 && sense_flush_req !== 1'b1 && !flush_seen)
          fail("sense_flush_req not raised in the first cycle after reset");
        if (sense_flush_req === 1'b1 && !flush_seen) begin
          flushing = 1'b1;
          flush_seen = 1'b1;
          old_to_deliver = flush_deliver_old;
          ack_wait = $urandom_range(ack_delay_max);
        end else if (sense_flush_req === 1'b1 && flushed) begin
          fail("sense_flush_req raised again without a reset");
        end
        if (flushing && sense_flush_ack) begin
          if (sense_flush_req !== 1'b1) begin
            flushing = 1'b0;
            flushed = 1'b1;
            sense_flush_ack <= 1'b0;
          end else if (ack_seen) begin
            fail("sense_flush_req still high one cycle after the acknowledge");
          end
          ack_seen = 1'b1;
        end
      end

      // REQUEST HANDSHAKE
      if (rst_n === 1'b1 && sense_req_valid === 1'b1) begin
        if (!flushed) fail("sense request before the flush has ended");
        if (request_waiting && held_request !== {sense_req_tid, sense_req_key,
                                                 sense_req_page_type, sense_req_mode})
          fail("sense request changed while waiting for ready");
        if (sense_req_ready) begin
          accept_request();
          request_waiting = 1'b0;
          ready_with_beat = 0;
        end else begin
          if (!request_waiting) request_valid_cycle = cycle;
          request_waiting = 1'b1;
          held_request = {sense_req_tid, sense_req_key, sense_req_page_type, sense_req_mode};
        end
      end else if (rst_n === 1'b1 && request_waiting) begin
        fail("sense_req_valid dropped before ready");
        request_waiting = 1'b0;
      end else if (rst_n !== 1'b1) begin
        request_waiting = 1'b0;
      end

      // STREAM HANDSHAKE
      accepted = active != null && s_sense_tvalid && rst_n === 1'b1 && s_sense_tready === 1'b1;
      if (active != null && s_sense_tvalid && rst_n === 1'b1 && s_sense_tready !== 1'b1 &&
          dropped_beat(
              active
          ) && !stalled_drop) begin
        stalled_drop = 1'b1;
        fail($sformatf("a beat of dropped packet tid 0x%02h was stalled", active.send_tid));
      end
      if (rst_n === 1'b1) begin
        decide_open(active);
        foreach (pending[i]) decide_open(pending[i]);
      end
      if (accepted) begin
        if (exact(active)) check_exact_gap(active.beats_sent);
        if (active.beats_sent == 0 && model != null)
          model.observe_packet_start(active.send_tid, cycle);
        if (active.beats_sent == 0 && hold_left.exists(active.serial)) held_sent++;
        active.beats_sent++;
        active.last_activity = cycle;
        if (active.pre_reset) active.beats_after_reset++;
        beat++;
        if (beat == active.send_beats) begin
          end_packet();
        end else if (beat == stall_at) begin
          gap_left = stall_cycles;
          if (active.fault.kind == FAULT_STALL_TIMEOUT || exact(
                  active
              ) && stall_cycles >= timeout_cycles) begin
            active.result = READ_TIMED_OUT;
            active.timed_out_inside = 1'b1;
            late_reads++;
            if (model != null) model.observe_read_end(active);
          end
        end else if ($urandom_range(99) < gap_pct) begin
          gap_left = $urandom_range(3, 1);
        end
      end

      if (!in_reset) guard_timeouts();

      // FLUSH ACKNOWLEDGE
      if (flushing && !sense_flush_ack && (old_to_deliver == 0 || !has_old_pending())) begin
        for (int i = pending.size() - 1; i >= 0; i--) begin
          if (pending[i].pre_reset) begin
            pending[i].result = READ_CANCELLED;
            pending.delete(i);
          end
        end
        if (active == null || !active.pre_reset) begin
          if (ack_wait > 0) ack_wait--;
          else if (ack_flush_enable) sense_flush_ack <= 1'b1;
        end
      end

      // NEXT BEAT
      offering = s_sense_tvalid && !accepted;
      if (!(s_sense_tvalid && !accepted)) begin
        if (active == null && !in_reset) start_next();
        offering = active != null && gap_left == 0;
        if (offering) begin
          offer_cycle = cycle + 1;
          s_sense_tvalid <= 1'b1;
          s_sense_tdata <= beat_data(active, beat);
          s_sense_tlast <= (beat + 1 == active.send_beats);
          s_sense_tid <= active.send_tid;
        end else begin
          s_sense_tvalid <= 1'b0;
          s_sense_tdata <= {$urandom, $urandom, $urandom, $urandom};
          s_sense_tlast <= 1'($urandom);
          s_sense_tid <= TID_W'($urandom);
          if (gap_left > 0) gap_left--;
        end
      end

      if (ready_with_beat != 0) sense_req_ready <= offering && beat + 1 == ready_with_beat;
      else sense_req_ready <= ($urandom_range(99) < req_ready_pct);
    end
  end

endmodule
