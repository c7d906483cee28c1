// Sense receiver: writes each accepted sense packet into the planes of its slot.
module bs_sense_rx
  import bs_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  cfg_t                 cfg,
    input  logic                 s_tvalid,
    output logic                 s_tready,
    input  logic [   BEAT_W-1:0] s_tdata,
    input  logic                 s_tlast,
    input  logic [    TID_W-1:0] s_tid,
    bs_rx_if.receiver            rx,
    bs_slot_if.client            slot,
    output logic [NUM_STATS-1:0] stat_event   // TRUNCATED, OVERRUN, TIMEOUT, TID_DROPS
);

  localparam int unsigned WORD_DEPTH = 2;  // assembled words waiting for the slot port
  localparam int unsigned WORD_PTR_W = $clog2(WORD_DEPTH);
  localparam int unsigned OLD_DEPTH = 3;  // H and D words read ahead for the D update
  localparam int unsigned OLD_PTR_W = $clog2(OLD_DEPTH);
  localparam int unsigned OLD_COUNT_W = $clog2(OLD_DEPTH + 1);
  localparam int unsigned PLANE_W = 2;
  localparam int unsigned COLUMN_COUNT_W = $clog2(NUM_COLS + 1);
  localparam logic [COL_W-1:0] LAST_COLUMN = COL_W'(NUM_COLS - 1);
  localparam logic [PLANE_W-1:0] HARD_PLANE = PLANE_W'(PLANE_H);
  localparam logic [NUM_PLANES-1:0] MASK_H = NUM_PLANES'(1) << PLANE_H;
  localparam logic [NUM_PLANES-1:0] MASK_D = NUM_PLANES'(1) << PLANE_D;
  localparam int unsigned GEN_COUNT = 1 << GEN_W;

  typedef enum logic [1:0] {
    PKT_IDLE,     // waiting for the first beat of a packet
    PKT_ACCEPT,
    PKT_OVERRUN,  // past the expected last beat, dropping up to TLAST
    PKT_DROP
  } packet_state_e;

  typedef enum logic [1:0] {
    PF_IDLE,
    PF_OPEN,    // packet still arriving, reads run ahead up to the last column
    PF_CLOSING  // packet ended, reads only for words already taken
  } prefetch_state_e;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [PLANE_W-1:0] plane;
    logic [COL_W-1:0]   column;
    logic               update_d;  // H of a later read, D takes the old H and D
    logic [Z-1:0]       data;
  } word_t;

  typedef struct packed {
    logic [Z-1:0] hard;
    logic [Z-1:0] disagree;
  } old_word_t;

  function automatic logic [WORD_PTR_W-1:0] next_word_pointer(logic [WORD_PTR_W-1:0] pointer);
    return (32'(pointer) == WORD_DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  function automatic logic [OLD_PTR_W-1:0] next_old_pointer(logic [OLD_PTR_W-1:0] pointer);
    return (32'(pointer) == OLD_DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  function automatic logic [NUM_SLOTS-1:0] slot_select(logic [SLOT_W-1:0] slot_number);
    for (int index = 0; index < NUM_SLOTS; index++) begin
      slot_select[index] = slot_number == SLOT_W'(index);
    end
  endfunction

  // SLOT ENTRIES
  logic       [NUM_SLOTS-1:0]                   armed_q;
  logic       [NUM_SLOTS-1:0]                   first_q;
  logic       [NUM_SLOTS-1:0][       GEN_W-1:0] gen_q;
  read_mode_e [NUM_SLOTS-1:0]                   mode_q;
  logic       [NUM_SLOTS-1:0][   TIMEOUT_W-1:0] timer_q;
  logic       [NUM_SLOTS-1:0]                   arm_hold_q;  // first cycle after the arm
  logic       [NUM_SLOTS-1:0][ZERO_COUNT_W-1:0] zero_count_q;
  logic       [NUM_SLOTS-1:0]                   pending_q;  // read ended, not yet reported
  status_e    [NUM_SLOTS-1:0]                   end_status_q;
  logic       [   TIMEOUT_W-1:0]                timer_limit_q;

  // INPUT REGISTER
  logic              in_valid_q;
  logic              in_last_q;
  logic [BEAT_W-1:0] in_data_q;
  tid_t              in_tid_q;
  logic              in_advance;
  logic              beat_taken;

  // Ready is cut by reset in the same cycle, so nothing transfers while reset is sampled low.
  assign s_tready = rst_n && (!in_valid_q || in_advance);
  assign beat_taken = in_valid_q && in_advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else if (s_tvalid && s_tready) begin
      in_valid_q <= 1'b1;
    end else if (in_advance) begin
      in_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_tvalid && s_tready) begin
      in_data_q <= s_tdata;
      in_last_q <= s_tlast;
      in_tid_q  <= s_tid;
    end
  end

  // PACKET MATCH
  logic       match;
  read_mode_e match_mode;
  logic       match_first;

  always_comb begin
    match       = 1'b0;
    match_mode  = READ_HARD;
    match_first = 1'b0;
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (in_tid_q.slot == SLOT_W'(index) && armed_q[index] && gen_q[index] == in_tid_q.gen) begin
        match       = 1'b1;
        match_mode  = mode_q[index];
        match_first = first_q[index];
      end
    end
  end

  // PACKET STATE
  packet_state_e               packet_q;
  packet_state_e               packet_next;
  logic          [ SLOT_W-1:0] packet_slot_q;
  read_mode_e                  packet_mode_q;
  logic                        packet_first_q;
  logic          [PLANE_W-1:0] plane_q;  // position of the next beat
  logic          [  COL_W-1:0] column_q;
  logic                        half_q;
  logic          [ BEAT_W-1:0] low_half_q;

  logic                        packet_start;
  logic                        expected_last;
  logic                        beat_accepted;
  logic          [ SLOT_W-1:0] beat_slot;
  logic                        beat_hard;
  logic                        beat_first;
  logic                        tid_drop;
  logic                        packet_end;
  status_e                     packet_end_status;
  logic                        packet_timeout;
  logic          [NUM_SLOTS-1:0] timeout;

  assign packet_start = beat_taken && packet_q == PKT_IDLE && match;
  assign expected_last = packet_q == PKT_ACCEPT && plane_q == PLANE_W'(packet_mode_q) &&
      column_q == LAST_COLUMN && half_q;
  assign beat_accepted = packet_start || (beat_taken && packet_q == PKT_ACCEPT);
  assign beat_slot = (packet_q == PKT_IDLE) ? in_tid_q.slot : packet_slot_q;
  assign beat_hard = packet_q == PKT_IDLE || plane_q == HARD_PLANE;
  assign beat_first = (packet_q == PKT_IDLE) ? match_first : packet_first_q;
  assign tid_drop = beat_taken && packet_q == PKT_IDLE && !match;
  assign packet_timeout = (packet_q == PKT_ACCEPT || packet_q == PKT_OVERRUN) &&
      |(timeout & slot_select(packet_slot_q));

  always_comb begin
    packet_next       = packet_q;
    packet_end        = 1'b0;
    packet_end_status = STATUS_OK;
    case (packet_q)
      PKT_IDLE: begin
        if (beat_taken && !in_last_q) begin
          packet_next = match ? PKT_ACCEPT : PKT_DROP;
        end
        if (packet_start && in_last_q) begin
          packet_end        = 1'b1;
          packet_end_status = STATUS_TRUNCATED;
        end
      end
      PKT_ACCEPT: begin
        if (beat_taken) begin
          if (in_last_q) begin
            packet_next       = PKT_IDLE;
            packet_end        = 1'b1;
            packet_end_status = expected_last ? STATUS_OK : STATUS_TRUNCATED;
          end else if (expected_last) begin
            packet_next = PKT_OVERRUN;
          end
        end else if (packet_timeout) begin
          packet_next = PKT_DROP;
        end
      end
      PKT_OVERRUN: begin
        if (beat_taken) begin
          if (in_last_q) begin
            packet_next       = PKT_IDLE;
            packet_end        = 1'b1;
            packet_end_status = STATUS_OVERRUN;
          end
        end else if (packet_timeout) begin
          packet_next = PKT_DROP;
        end
      end
      default: begin
        if (beat_taken && in_last_q) begin
          packet_next = PKT_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_q <= PKT_IDLE;
    end else begin
      packet_q <= packet_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_slot_q  <= '0;
      packet_mode_q  <= READ_HARD;
      packet_first_q <= 1'b0;
      plane_q        <= '0;
      column_q       <= '0;
      half_q         <= 1'b0;
    end else if (packet_start) begin
      packet_slot_q  <= in_tid_q.slot;
      packet_mode_q  <= match_mode;
      packet_first_q <= match_first;
      plane_q        <= '0;
      column_q       <= '0;
      half_q         <= 1'b1;
    end else if (beat_accepted) begin
      half_q <= !half_q;
      if (half_q) begin
        column_q <= (column_q == LAST_COLUMN) ? '0 : column_q + 1'b1;
        if (column_q == LAST_COLUMN) begin
          plane_q <= plane_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accepted && (packet_start || !half_q)) begin
      low_half_q <= in_data_q;
    end
  end

  // TIMERS
  // A beat reaches the timer one cycle after its handshake, through the input register. The arm
  // clears the timer again in the next cycle, so that the wait for the first beat is counted from
  // the same point as the wait between beats.
  logic [NUM_SLOTS-1:0] beat_hits;
  logic [NUM_SLOTS-1:0] timer_clear;

  always_comb begin
    for (int index = 0; index < NUM_SLOTS; index++) begin
      beat_hits[index] = beat_taken && beat_slot == SLOT_W'(index) &&
          (packet_start || packet_q == PKT_ACCEPT || packet_q == PKT_OVERRUN);
      timer_clear[index] = beat_hits[index] || arm_hold_q[index];
      timeout[index] = armed_q[index] && timer_q[index] == timer_limit_q && !timer_clear[index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_hold_q <= '0;
    end else begin
      for (int index = 0; index < NUM_SLOTS; index++) begin
        arm_hold_q[index] <= rx.arm_valid && rx.arm_slot == SLOT_W'(index);
      end
    end
  end

  // The limit is one less than the register because the timer reads zero in the first cycle
  // after it is cleared.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_limit_q <= '1;
    end else begin
      timer_limit_q <= cfg.sense_timeout - 1'b1;
    end
  end

  // ZERO COUNT
  // At a reduced Z a column keeps its two beats, and only the low Z bits of the first carry cells,
  // so the padding is left out of the count.
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_W + 1);
  localparam int unsigned FIRST_BEAT_LANES = (Z < BEAT_W) ? Z : BEAT_W;
  localparam logic [BEAT_W-1:0] FIRST_BEAT_CELLS = {BEAT_W{1'b1}} >> (BEAT_W - FIRST_BEAT_LANES);
  localparam bit HIGH_BEAT_CELLS = Z > BEAT_W;

  logic                    count_beat;

  logic                    count_mid_valid;
  logic [      SLOT_W-1:0] count_mid_slot;
  logic                    count_valid;
  logic [      SLOT_W-1:0] count_slot;
  logic [BEAT_COUNT_W-1:0] count;

  assign count_beat = beat_accepted && beat_hard && beat_first &&
      (HIGH_BEAT_CELLS || packet_start || !half_q);

  bs_popcount #(
      .WIDTH(BEAT_W),
      .GROUP(16),
      .TAG_W(SLOT_W)
  ) u_zero_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (count_beat),
      .in_data  (~in_data_q & FIRST_BEAT_CELLS),
      .in_tag   (beat_slot),
      .mid_valid(count_mid_valid),
      .mid_tag  (count_mid_slot),
      .out_valid(count_valid),
      .out_tag  (count_slot),
      .out_count(count)
  );

  // SLOT ENTRY UPDATE
  logic [NUM_SLOTS-1:0] read_end;
  logic [NUM_SLOTS-1:0] report;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q      <= '0;
      first_q      <= '0;
      gen_q        <= '0;
      timer_q      <= '0;
      zero_count_q <= '0;
      pending_q    <= '0;
      for (int index = 0; index < NUM_SLOTS; index++) begin
        mode_q[index]       <= READ_HARD;
        end_status_q[index] <= STATUS_OK;
      end
    end else begin
      for (int index = 0; index < NUM_SLOTS; index++) begin
        if (rx.arm_valid && rx.arm_slot == SLOT_W'(index)) begin
          armed_q[index]      <= 1'b1;
          first_q[index]      <= rx.arm_first;
          gen_q[index]        <= rx.arm_gen;
          mode_q[index]       <= rx.arm_mode;
          timer_q[index]      <= '0;
          zero_count_q[index] <= '0;
        end else begin
          if (read_end[index]) begin
            armed_q[index] <= 1'b0;
          end
          if (timer_clear[index]) begin
            timer_q[index] <= '0;
          end else if (armed_q[index]) begin
            timer_q[index] <= timer_q[index] + 1'b1;
          end
          if (count_valid && count_slot == SLOT_W'(index)) begin
            zero_count_q[index] <= zero_count_q[index] + ZERO_COUNT_W'(count);
          end
        end

        if (read_end[index]) begin
          pending_q[index]    <= 1'b1;
          end_status_q[index] <= timeout[index] ? STATUS_TIMEOUT : packet_end_status;
        end else if (report[index]) begin
          pending_q[index] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_SLOTS; index++) begin
      read_end[index] = timeout[index] || (packet_end && beat_slot == SLOT_W'(index));
    end
  end

  // OWED IDENTIFIERS
  // A read that times out before the first beat of its packet leaves its identifier owed, and the
  // scheduler issues no owed generation. The late packet then matches no armed slot, and its first
  // beat clears the bit.
  logic [NUM_SLOTS-1:0][GEN_COUNT-1:0] owed_q;
  logic [NUM_SLOTS-1:0]                packet_open;  // packet of the slot started, not ended
  logic [NUM_SLOTS-1:0]                owed_set;
  logic [NUM_SLOTS-1:0]                owed_clear;

  always_comb begin
    for (int index = 0; index < NUM_SLOTS; index++) begin
      packet_open[index] = (packet_q == PKT_ACCEPT || packet_q == PKT_OVERRUN) &&
          packet_slot_q == SLOT_W'(index);
      owed_set[index] = timeout[index] && !packet_open[index];
      owed_clear[index] = tid_drop && in_tid_q.slot == SLOT_W'(index);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int index = 0; index < NUM_SLOTS; index++) begin
        if (owed_clear[index]) begin
          owed_q[index][in_tid_q.gen] <= 1'b0;
        end
        if (owed_set[index]) begin
          owed_q[index][gen_q[index]] <= 1'b1;
        end
      end
    end
  end

  assign rx.owed = owed_q;

  // WORD QUEUE
  word_t [WORD_DEPTH-1:0] word_q;
  logic  [WORD_DEPTH-1:0] word_valid_q;
  logic  [WORD_PTR_W-1:0] word_write_q;
  logic  [WORD_PTR_W-1:0] word_read_q;
  logic                   word_push;
  logic                   word_full;
  word_t                  word_in;
  word_t                  head;
  logic                   head_valid;
  logic                   write_fire;

  assign word_push = beat_taken && packet_q == PKT_ACCEPT && half_q;
  assign word_full = word_valid_q[word_write_q];
  assign head = word_q[word_read_q];
  assign head_valid = word_valid_q[word_read_q];

  always_comb begin
    word_in          = '0;
    word_in.slot     = packet_slot_q;
    word_in.plane    = plane_q;
    word_in.column   = column_q;
    word_in.update_d = plane_q == HARD_PLANE && !packet_first_q;
    word_in.data     = Z'({in_data_q, low_half_q});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid_q <= '0;
      word_write_q <= '0;
      word_read_q  <= '0;
    end else begin
      if (write_fire) begin
        word_valid_q[word_read_q] <= 1'b0;
        word_read_q               <= next_word_pointer(word_read_q);
      end
      if (word_push) begin
        word_valid_q[word_write_q] <= 1'b1;
        word_write_q               <= next_word_pointer(word_write_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_push) begin
      word_q[word_write_q] <= word_in;
    end
  end

  // PREFETCH OF OLD H AND D
  // A later read sets D where H changes, so every H word needs the old H and D of its column.
  // The reads run ahead of the stream in the port cycles that writes leave free.
  prefetch_state_e                        prefetch_q;
  logic            [        SLOT_W-1:0]   prefetch_slot_q;
  logic            [COLUMN_COUNT_W-1:0]   prefetch_column_q;  // next column to read
  logic            [COLUMN_COUNT_W-1:0]   update_words_q;  // H words taken of this packet
  logic            [COLUMN_COUNT_W-1:0]   prefetch_target;
  logic                                   prefetch_start;
  logic                                   read_fire;
  logic            [   SLOT_RD_LAT-1:0]   returning_q;
  logic                                   update_queued;
  logic                                   prefetch_flush;

  old_word_t       [     OLD_DEPTH-1:0]   old_q;
  logic            [     OLD_PTR_W-1:0]   old_write_q;
  logic            [     OLD_PTR_W-1:0]   old_read_q;
  logic            [   OLD_COUNT_W-1:0]   old_filled_q;
  logic            [   OLD_COUNT_W-1:0]   old_reserved_q;  // reads issued and not yet used
  logic                                   old_pop;
  old_word_t                              old_head;

  assign prefetch_start = packet_start && !match_first;
  assign prefetch_target = (prefetch_q == PF_OPEN) ? COLUMN_COUNT_W'(NUM_COLS) : update_words_q;
  assign read_fire = prefetch_q != PF_IDLE && prefetch_column_q < prefetch_target &&
      !write_fire && 32'(old_reserved_q) < OLD_DEPTH;
  always_comb begin
    update_queued = 1'b0;
    for (int entry = 0; entry < WORD_DEPTH; entry++) begin
      if (word_valid_q[entry] && word_q[entry].update_d) begin
        update_queued = 1'b1;
      end
    end
  end

  assign prefetch_flush = prefetch_q == PF_CLOSING && prefetch_column_q >= update_words_q &&
      !update_queued && returning_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch_q        <= PF_IDLE;
      prefetch_slot_q   <= '0;
      prefetch_column_q <= '0;
      update_words_q    <= '0;
    end else begin
      case (prefetch_q)
        PF_IDLE: begin
          if (prefetch_start) begin
            prefetch_q <= (packet_next == PKT_ACCEPT) ? PF_OPEN : PF_CLOSING;
          end
        end
        PF_OPEN: begin
          if (packet_next != PKT_ACCEPT) begin
            prefetch_q <= PF_CLOSING;
          end
        end
        default: begin
          if (prefetch_flush) begin
            prefetch_q <= PF_IDLE;
          end
        end
      endcase

      if (prefetch_start) begin
        prefetch_slot_q   <= in_tid_q.slot;
        prefetch_column_q <= '0;
        update_words_q    <= '0;
      end else begin
        if (read_fire) begin
          prefetch_column_q <= prefetch_column_q + 1'b1;
        end
        if (word_push && word_in.update_d) begin
          update_words_q <= update_words_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    old_head = '0;
    for (int entry = 0; entry < OLD_DEPTH; entry++) begin
      if (old_read_q == OLD_PTR_W'(entry)) begin
        old_head = old_q[entry];
      end
    end
  end

  assign old_pop = write_fire && head.update_d;

  // Reads issued past the last word of a cut-off packet leave words behind, so the buffer is
  // emptied once the packet has no word left.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returning_q    <= '0;
      old_write_q    <= '0;
      old_read_q     <= '0;
      old_filled_q   <= '0;
      old_reserved_q <= '0;
    end else begin
      returning_q <= {returning_q[SLOT_RD_LAT-2:0], read_fire};
      if (prefetch_flush) begin
        old_write_q    <= '0;
        old_read_q     <= '0;
        old_filled_q   <= '0;
        old_reserved_q <= '0;
      end else begin
        if (returning_q[SLOT_RD_LAT-1]) begin
          old_write_q <= next_old_pointer(old_write_q);
        end
        if (old_pop) begin
          old_read_q <= next_old_pointer(old_read_q);
        end
        old_filled_q <= old_filled_q + OLD_COUNT_W'(returning_q[SLOT_RD_LAT-1]) -
            OLD_COUNT_W'(old_pop);
        old_reserved_q <= old_reserved_q + OLD_COUNT_W'(read_fire) - OLD_COUNT_W'(old_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (returning_q[SLOT_RD_LAT-1]) begin
      old_q[old_write_q].hard     <= slot.rdata[PLANE_H];
      old_q[old_write_q].disagree <= slot.rdata[PLANE_D];
    end
  end

  // STALLS
  // A beat waits in the input register only when its word finds the queue full, or when a later
  // read starts while the reads of a cut-off packet are still being retired.
  assign write_fire = head_valid && (!head.update_d || old_filled_q != '0);
  assign in_advance = !((packet_q == PKT_ACCEPT && half_q && word_full && !write_fire) ||
                        (packet_q == PKT_IDLE && match && !match_first && prefetch_q != PF_IDLE));

  // SLOT PORT
  // The port is held idle while reset is low, as the queue state is unknown before the first
  // reset edge.
  always_comb begin
    slot.en     = rst_n && (write_fire || read_fire);
    slot.we     = write_fire;
    slot.slot   = write_fire ? head.slot : prefetch_slot_q;
    slot.addr   = write_fire ? head.column : prefetch_column_q[COL_W-1:0];
    slot.planes = MASK_H | MASK_D;
    if (write_fire && head.plane != HARD_PLANE) begin
      slot.planes = NUM_PLANES'(1) << head.plane;
    end
    slot.wdata          = '0;
    slot.wdata[PLANE_H] = head.data;
    slot.wdata[PLANE_S1] = head.data;
    slot.wdata[PLANE_S2] = head.data;
    if (head.update_d) begin
      slot.wdata[PLANE_D] = old_head.disagree | (old_head.hard ^ head.data);
    end
  end

  // READ END REPORT
  // A slot is reported once none of its words, counts or reads is in flight.
  logic [NUM_SLOTS-1:0] slot_busy;
  logic                 report_valid;
  logic [   SLOT_W-1:0] report_slot;
  status_e              report_status;
  logic                 report_erased;

  always_comb begin
    for (int index = 0; index < NUM_SLOTS; index++) begin
      slot_busy[index] = (count_mid_valid && count_mid_slot == SLOT_W'(index)) ||
          (count_valid && count_slot == SLOT_W'(index)) ||
          (prefetch_q != PF_IDLE && prefetch_slot_q == SLOT_W'(index));
      for (int entry = 0; entry < WORD_DEPTH; entry++) begin
        if (word_valid_q[entry] && word_q[entry].slot == SLOT_W'(index)) begin
          slot_busy[index] = 1'b1;
        end
      end
    end

    report        = '0;
    report_valid  = 1'b0;
    report_slot   = '0;
    report_status = STATUS_OK;
    report_erased = 1'b0;
    for (int index = NUM_SLOTS - 1; index >= 0; index--) begin
      if (pending_q[index] && !slot_busy[index]) begin
        report        = '0;
        report[index] = 1'b1;
        report_valid  = 1'b1;
        report_slot   = SLOT_W'(index);
        report_status = end_status_q[index];
        report_erased = first_q[index] && end_status_q[index] == STATUS_OK &&
            zero_count_q[index] <= cfg.erased_threshold;
      end
    end
  end

  logic       done_valid_q;
  logic [SLOT_W-1:0] done_slot_q;
  status_e    done_status_q;
  logic       done_erased_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q  <= 1'b0;
      done_slot_q   <= '0;
      done_status_q <= STATUS_OK;
      done_erased_q <= 1'b0;
      stat_event    <= '0;
    end else begin
      done_valid_q  <= report_valid;
      done_slot_q   <= report_slot;
      done_status_q <= report_status;
      done_erased_q <= report_erased;
      stat_event                 <= '0;
      stat_event[STAT_TRUNCATED] <= report_valid && report_status == STATUS_TRUNCATED;
      stat_event[STAT_OVERRUN]   <= report_valid && report_status == STATUS_OVERRUN;
      stat_event[STAT_TIMEOUT]   <= report_valid && report_status == STATUS_TIMEOUT;
      stat_event[STAT_TID_DROPS] <= tid_drop;
    end
  end

  assign rx.done_valid  = done_valid_q;
  assign rx.done_slot   = done_slot_q;
  assign rx.done_status = done_status_q;
  assign rx.done_erased = done_erased_q;

  // UNUSED CONFIGURATION FIELDS
  logic unused_cfg;

  assign unused_cfg = ^cfg;

endmodule
