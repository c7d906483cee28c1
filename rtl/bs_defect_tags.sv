// Tag stage of the defect-map cache with line state, miss-status registers and LRU order.
module bs_defect_tags
  import bs_pkg::*;
  import bs_defect_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // lookup from the address stage
    input  logic                     in_valid,
    output logic                     in_ready,
    output logic                     in_empty,
    input  logic [              1:0] in_source,
    input  key_t                     in_key,
    input  tid_t                     in_tid,
    input  entry_addr_t              in_addr,
    // miss-status registers
    output logic                     alloc_valid,
    output logic [       MSHR_W-1:0] alloc_mshr,
    output entry_addr_t              alloc_addr,
    output logic [       LINE_W-1:0] alloc_line,
    input  logic                     fill_done,
    input  logic [       MSHR_W-1:0] fill_done_mshr,
    input  logic                     fill_done_bad,
    input  logic [       LINE_W-1:0] fill_done_line,
    // mask expander
    input  logic                     expander_idle,
    input  logic                     expander_pin,
    input  logic [       LINE_W-1:0] expander_pin_line,
    output logic                     expander_start,
    output logic                     expander_bad,       // report MASK_BAD without a read
    output logic [       LINE_W-1:0] expander_line,
    output key_t                     expander_key,
    output tid_t                     expander_tid,
    // answer stream
    input  logic                     answer_idle,
    input  logic                     answer_pin,
    input  logic [       LINE_W-1:0] answer_pin_line,
    output logic                     answer_start,
    output logic                     answer_bad,         // report ENTRY_BAD without a read
    output logic [       LINE_W-1:0] answer_line,
    output key_t                     answer_key,
    // learner hold and commit
    input  logic                     abandon,
    input  logic                     commit_start,
    input  logic                     commit_busy,
    input  logic                     commit_done,
    input  logic                     commit_error,
    output logic                     hold,
    output logic [       LINE_W-1:0] hold_line,
    output entry_addr_t              hold_addr,
    output logic                     hold_owned,         // a fill owner still waits on the line
    // statistics
    output logic                     count_hit,
    output logic                     count_miss
);

  localparam logic [1:0] SOURCE_PREFETCH = 2'd1;
  localparam logic [1:0] SOURCE_LEARN = 2'd2;
  localparam int unsigned NUM_LINES = CACHE_WAYS * CACHE_SETS;

  typedef enum logic [1:0] {
    LINE_INVALID,
    LINE_FILLING,
    LINE_VALID
  } line_state_e;

  typedef logic [LINE_TAG_W-1:0] line_tag_t;
  typedef logic [WAY_W-1:0] rank_t;  // 0 most recently used

  // LINE STATE
  line_state_e [NUM_LINES-1:0]              line_state_q;
  line_tag_t   [NUM_LINES-1:0]              line_tag_q;
  rank_t       [CACHE_SETS-1:0][CACHE_WAYS-1:0] rank_q;
  logic        [NUM_MSHRS-1:0]              mshr_valid_q;
  entry_addr_t [NUM_MSHRS-1:0]              mshr_addr_q;
  logic        [NUM_MSHRS-1:0][LINE_W-1:0]  mshr_line_q;
  logic                                     hold_q;
  logic        [LINE_W-1:0]                 hold_line_q;

  // TAG STAGE REGISTER
  logic                                     stage_valid_q;
  logic        [1:0]                        stage_source_q;
  key_t                                     stage_key_q;
  tid_t                                     stage_tid_q;
  entry_addr_t                              stage_addr_q;
  logic                                     stage_waiting_q;  // on the fill of stage_mshr_q
  logic                                     stage_bad_q;  // that fill was dropped
  logic        [MSHR_W-1:0]                 stage_mshr_q;

  // MISS OWNERS
  // A lookup that misses leaves the tag stage at once. Its register keeps it as the owner, and
  // after the fill the owner goes to the expander or answer stream ahead of a tag-stage hit.
  logic        [NUM_MSHRS-1:0]              owner_q;
  logic        [NUM_MSHRS-1:0]              owner_learn_q;
  logic        [NUM_MSHRS-1:0]              owner_ready_q;  // fill ended
  logic        [NUM_MSHRS-1:0]              owner_bad_q;
  key_t        [NUM_MSHRS-1:0]              owner_key_q;
  tid_t        [NUM_MSHRS-1:0]              owner_tid_q;

  // The abandon is registered, because it arrives late from the learner.
  logic abandon_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abandon_q <= 1'b0;
    end else begin
      abandon_q <= abandon;
    end
  end

  // EVENTS OF THIS CYCLE
  // Decisions are made on the state as this cycle's events leave it.
  line_state_e [NUM_LINES-1:0]              line_state_event;
  logic        [NUM_MSHRS-1:0]              mshr_valid_event;
  logic                                     hold_event;
  logic        [NUM_LINES-1:0]              pinned;
  logic        [NUM_LINES-1:0]              owner_pinned;
  logic                                     committing;

  always_comb begin
    line_state_event = line_state_q;
    mshr_valid_event = mshr_valid_q;
    if (fill_done) begin
      mshr_valid_event[fill_done_mshr] = 1'b0;
      line_state_event[fill_done_line] = fill_done_bad ? LINE_INVALID : LINE_VALID;
    end
    if (commit_done && commit_error) begin
      line_state_event[hold_line_q] = LINE_INVALID;
    end
    hold_event = hold_q && !abandon_q && !commit_done;
    committing = (commit_busy && !commit_done) || commit_start;

    owner_pinned = '0;
    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      if (owner_q[mshr] && owner_ready_q[mshr] && !owner_bad_q[mshr]) begin
        owner_pinned[mshr_line_q[mshr]] = 1'b1;
      end
    end

    for (int line = 0; line < NUM_LINES; line++) begin
      pinned[line] = line_state_event[line] == LINE_FILLING || owner_pinned[line] ||
          (expander_pin && expander_pin_line == LINE_W'(line)) ||
          (answer_pin && answer_pin_line == LINE_W'(line)) ||
          (hold_event && hold_line_q == LINE_W'(line));
    end
  end

  // COMPARE
  logic [SET_W-1:0] set;
  line_tag_t        tag;
  logic [CACHE_WAYS-1:0] way_match;
  logic [NUM_MSHRS-1:0] mshr_match;
  logic             line_hit;
  logic [WAY_W-1:0] hit_way;
  logic             fill_hit;
  logic [MSHR_W-1:0] fill_mshr;

  assign set = stage_addr_q[SET_W-1:0];
  assign tag = stage_addr_q[$bits(entry_addr_t)-1:SET_W];

  always_comb begin
    line_hit = 1'b0;
    hit_way  = '0;
    for (int way = 0; way < CACHE_WAYS; way++) begin
      way_match[way] = line_state_event[{set, WAY_W'(way)}] == LINE_VALID &&
          line_tag_q[{set, WAY_W'(way)}] == tag;
      if (way_match[way]) begin
        line_hit = 1'b1;
        hit_way  = WAY_W'(way);
      end
    end
    fill_hit  = 1'b0;
    fill_mshr = '0;
    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      mshr_match[mshr] = mshr_valid_event[mshr] && mshr_addr_q[mshr] == stage_addr_q;
      if (mshr_match[mshr]) begin
        fill_hit  = 1'b1;
        fill_mshr = MSHR_W'(mshr);
      end
    end
  end

  // VICTIM AND FREE REGISTER
  // An invalid way goes first, else the least recently used way that is not pinned.
  logic             victim_found;
  logic [WAY_W-1:0] victim_way;
  logic             mshr_free;
  logic [MSHR_W-1:0] free_mshr;

  always_comb begin
    logic invalid_found;
    rank_t oldest;
    invalid_found = 1'b0;
    victim_found = 1'b0;
    victim_way = '0;
    oldest = '0;
    for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
      if (line_state_event[{set, WAY_W'(way)}] == LINE_INVALID && !pinned[{set, WAY_W'(way)}]) begin
        invalid_found = 1'b1;
        victim_way = WAY_W'(way);
      end
    end
    if (invalid_found) begin
      victim_found = 1'b1;
    end else begin
      for (int way = 0; way < CACHE_WAYS; way++) begin
        if (!pinned[{set, WAY_W'(way)}] && (!victim_found || rank_q[set][way] > oldest)) begin
          victim_found = 1'b1;
          victim_way = WAY_W'(way);
          oldest = rank_q[set][way];
        end
      end
    end

    mshr_free = 1'b0;
    free_mshr = '0;
    for (int mshr = NUM_MSHRS - 1; mshr >= 0; mshr--) begin
      if (!mshr_valid_event[mshr] && !owner_q[mshr]) begin
        mshr_free = 1'b1;
        free_mshr = MSHR_W'(mshr);
      end
    end
  end

  // OWNERS SERVED
  logic              expander_owner;
  logic [MSHR_W-1:0] expander_owner_mshr;
  logic              answer_owner;
  logic [MSHR_W-1:0] answer_owner_mshr;

  always_comb begin
    expander_owner = 1'b0;
    expander_owner_mshr = '0;
    answer_owner = 1'b0;
    answer_owner_mshr = '0;
    for (int mshr = NUM_MSHRS - 1; mshr >= 0; mshr--) begin
      if (owner_q[mshr] && owner_ready_q[mshr]) begin
        if (owner_learn_q[mshr]) begin
          answer_owner = 1'b1;
          answer_owner_mshr = MSHR_W'(mshr);
        end else begin
          expander_owner = 1'b1;
          expander_owner_mshr = MSHR_W'(mshr);
        end
      end
    end
  end

  logic expander_free;
  logic answer_free;
  logic owner_to_expander;
  logic owner_to_answer;

  assign owner_to_expander = expander_idle && expander_owner;
  assign owner_to_answer = answer_idle && answer_owner;
  assign expander_free = expander_idle && !expander_owner;
  assign answer_free = answer_idle && !answer_owner;

  // DECISION
  logic              is_prefetch;
  logic              is_learn;
  logic              reader_free;
  logic              can_allocate;
  logic              leave;
  logic              allocate;
  logic              touch;
  logic [WAY_W-1:0]  touch_way;
  logic              wait_fill;
  logic              stay_bad;
  logic              start;
  logic              start_bad;
  logic [LINE_W-1:0] start_line;
  logic [LINE_W-1:0] hit_line;

  assign is_prefetch = stage_source_q == SOURCE_PREFETCH;
  assign is_learn = stage_source_q == SOURCE_LEARN;
  assign reader_free = is_learn ? answer_free : expander_free;
  assign can_allocate = victim_found && mshr_free;
  assign hit_line = {set, hit_way};

  always_comb begin
    leave = 1'b0;
    allocate = 1'b0;
    touch = 1'b0;
    touch_way = hit_way;
    wait_fill = 1'b0;
    stay_bad = 1'b0;
    start = 1'b0;
    start_bad = 1'b0;
    start_line = hit_line;

    if (!stage_valid_q) begin
      leave = 1'b0;
    end else if (stage_bad_q) begin
      start_bad = 1'b1;
      start = reader_free;
      leave = reader_free;
    end else if (stage_waiting_q) begin
      // A good fill makes the line valid, and the lookup hits on it in the next cycle.
      if (fill_done && fill_done_mshr == stage_mshr_q && fill_done_bad) begin
        start_bad = 1'b1;
        start = reader_free;
        leave = reader_free;
        stay_bad = !reader_free;
      end
    end else if (is_prefetch) begin
      // A prefetch never waits: it hits, allocates or is dropped.
      leave = 1'b1;
      if (line_hit) begin
        touch = 1'b1;
      end else if (!fill_hit && can_allocate) begin
        allocate = 1'b1;
        touch = 1'b1;
        touch_way = victim_way;
      end
    end else if (fill_hit) begin
      wait_fill = 1'b1;
    end else if (line_hit) begin
      if (!(committing && hold_line_q == hit_line) && reader_free) begin
        start = 1'b1;
        leave = 1'b1;
        touch = 1'b1;
      end
    end else if (can_allocate) begin
      allocate = 1'b1;
      leave = 1'b1;
      touch = 1'b1;
      touch_way = victim_way;
    end
  end

  assign in_ready = !stage_valid_q || leave;
  assign in_empty = !stage_valid_q;

  // UNIT STARTS
  // Owners of ended fills go first.
  always_comb begin
    expander_start = owner_to_expander || (start && !is_learn);
    expander_bad = start_bad;
    expander_line = start_line;
    expander_key = stage_key_q;
    expander_tid = stage_tid_q;
    if (owner_to_expander) begin
      expander_bad = owner_bad_q[expander_owner_mshr];
      expander_line = mshr_line_q[expander_owner_mshr];
      expander_key = owner_key_q[expander_owner_mshr];
      expander_tid = owner_tid_q[expander_owner_mshr];
    end

    answer_start = owner_to_answer || (start && is_learn);
    answer_bad = start_bad;
    answer_line = start_line;
    answer_key = stage_key_q;
    if (owner_to_answer) begin
      answer_bad  = owner_bad_q[answer_owner_mshr];
      answer_line = mshr_line_q[answer_owner_mshr];
      answer_key  = owner_key_q[answer_owner_mshr];
    end
  end

  assign alloc_valid = allocate;
  assign alloc_mshr = free_mshr;
  assign alloc_addr = stage_addr_q;
  assign alloc_line = {set, victim_way};

  // Dropped prefetches count nowhere.
  assign count_miss = allocate;
  assign count_hit = leave && !allocate && (!is_prefetch || line_hit || fill_hit);

  // STAGE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_waiting_q <= 1'b0;
      stage_bad_q <= 1'b0;
    end else if (in_ready) begin
      stage_valid_q <= in_valid;
      stage_waiting_q <= 1'b0;
      stage_bad_q <= 1'b0;
    end else if (wait_fill) begin
      stage_waiting_q <= 1'b1;
    end else if (stage_waiting_q && fill_done && fill_done_mshr == stage_mshr_q) begin
      stage_waiting_q <= 1'b0;
      stage_bad_q <= stay_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready && in_valid) begin
      stage_source_q <= in_source;
      stage_key_q <= in_key;
      stage_tid_q <= in_tid;
      stage_addr_q <= in_addr;
    end
    if (wait_fill) begin
      stage_mshr_q <= fill_mshr;
    end
  end

  // OWNER UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else begin
      if (owner_to_expander) begin
        owner_q[expander_owner_mshr] <= 1'b0;
      end
      if (owner_to_answer) begin
        owner_q[answer_owner_mshr] <= 1'b0;
      end
      if (allocate) begin
        owner_q[free_mshr] <= !is_prefetch;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_done) begin
      owner_ready_q[fill_done_mshr] <= 1'b1;
      owner_bad_q[fill_done_mshr] <= fill_done_bad;
    end
    if (allocate) begin
      owner_learn_q[free_mshr] <= is_learn;
      owner_ready_q[free_mshr] <= 1'b0;
      owner_bad_q[free_mshr] <= 1'b0;
      owner_key_q[free_mshr] <= stage_key_q;
      owner_tid_q[free_mshr] <= stage_tid_q;
    end
  end

  // LINE AND REGISTER UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_valid_q <= '0;
      hold_q <= 1'b0;
      for (int line = 0; line < NUM_LINES; line++) begin
        line_state_q[line] <= LINE_INVALID;
      end
      for (int index = 0; index < CACHE_SETS; index++) begin
        for (int way = 0; way < CACHE_WAYS; way++) begin
          rank_q[index][way] <= WAY_W'(way);
        end
      end
    end else begin
      line_state_q <= line_state_event;
      mshr_valid_q <= mshr_valid_event;
      hold_q <= hold_event;

      if (allocate) begin
        line_state_q[{set, victim_way}] <= LINE_FILLING;
        mshr_valid_q[free_mshr] <= 1'b1;
      end

      // A dropped entry leaves nothing to protect, so a bad answer holds no line.
      if (answer_start && !answer_bad) begin
        hold_q <= 1'b1;
      end

      if (touch) begin
        for (int way = 0; way < CACHE_WAYS; way++) begin
          if (rank_q[set][way] < rank_q[set][touch_way]) begin
            rank_q[set][way] <= rank_q[set][way] + 1'b1;
          end
        end
        rank_q[set][touch_way] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      line_tag_q[{set, victim_way}] <= tag;
      mshr_addr_q[free_mshr] <= stage_addr_q;
      mshr_line_q[free_mshr] <= {set, victim_way};
    end
    if (answer_start) begin
      hold_line_q <= answer_line;
    end
  end

  assign hold = hold_q;
  assign hold_owned = owner_pinned[hold_line_q];
  assign hold_line = hold_line_q;
  assign hold_addr = {line_tag_q[hold_line_q], hold_line_q[LINE_W-1:WAY_W]};

endmodule
