// Tag stage of the defect-map cache with line state, miss-status registers and waiting lookups.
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
    // live lookups of the scheduler
    input  logic [    NUM_SLOTS-1:0] slot_live,
    input  logic [NUM_SLOTS-1:0][GEN_W-1:0] slot_gen,
    // miss-status registers
    output logic                     alloc_valid,
    output logic [       MSHR_W-1:0] alloc_mshr,
    output entry_addr_t              alloc_addr,
    output logic [       LINE_W-1:0] alloc_line,
    input  logic                     fill_done,
    input  logic [       MSHR_W-1:0] fill_done_mshr,
    input  logic                     fill_done_bad,
    input  logic                     fill_done_corrupt,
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
    output logic                     answer_corrupt,     // as ENTRY_CORRUPT
    output logic [       LINE_W-1:0] answer_line,
    output key_t                     answer_key,
    // learner hold and commit
    input  logic                     abandon,
    input  logic                     commit_start,
    input  logic                     commit_busy,
    input  logic                     commit_done,
    input  logic                     commit_error,
    input  logic                     response_error,     // error response taken this cycle
    output logic                     refill_room,        // a register is free for a re-read
    output logic                     hold,
    output logic [       LINE_W-1:0] hold_line,
    output entry_addr_t              hold_addr,
    output logic                     hold_owned,         // an owner still waits on the line
    // statistics
    output logic                     count_hit,
    output logic                     count_miss
);

  localparam logic [1:0] SOURCE_PREFETCH = 2'd1;
  localparam logic [1:0] SOURCE_LEARN_AGAIN = 2'd3;
  localparam int unsigned NUM_LINES = CACHE_WAYS * CACHE_SETS;
  localparam int unsigned NUM_CLIENTS = NUM_SLOTS + 1;  // the slots, then the learner
  localparam int unsigned CLIENT_LEARN = NUM_SLOTS;
  localparam int unsigned CLIENT_W = $clog2(NUM_CLIENTS);

  typedef enum logic [1:0] {
    LINE_INVALID,
    LINE_FILLING,
    LINE_VALID,
    LINE_REBUILD  // corrupt entry held by the learner until its rebuild is written
  } line_state_e;

  typedef logic [LINE_TAG_W-1:0] line_tag_t;

  // LINE STATE
  line_state_e [NUM_LINES-1:0]              line_state_q;
  line_tag_t   [NUM_LINES-1:0]              line_tag_q;
  logic        [NUM_MSHRS-1:0]              mshr_valid_q;
  entry_addr_t [NUM_MSHRS-1:0]              mshr_addr_q;
  logic                                     hold_q;
  logic        [LINE_W-1:0]                 hold_line_q;
  logic        [CACHE_WAYS-1:0]             hold_way;  // held line in the stage's set, one-hot

  // TAG STAGE REGISTER
  logic                                     stage_valid_q;
  logic        [1:0]                        stage_source_q;
  key_t                                     stage_key_q;
  tid_t                                     stage_tid_q;
  entry_addr_t                              stage_addr_q;
  logic        [CACHE_SETS-1:0]             stage_set_hot_q;
  logic                                     stage_loaded_q;      // entered in the last cycle

  // STAGE COMPARES
  // The compares of the offered lookup and those of the lookup that stayed are both registered,
  // and the choice between them is made after the flops, so the decision does not select them.
  logic        [CACHE_WAYS-1:0]             offered_tag_match_q;  // tags as registered
  logic        [NUM_MSHRS-1:0]              offered_mshr_match_q; // addresses as registered
  logic                                     offered_same_set_q;   // set of the previous lookup
  logic                                     offered_same_addr_q;  // address of the previous lookup
  logic                                     offered_hold_addr_q;  // address of the held line
  logic        [CACHE_WAYS-1:0]             kept_tag_match_q;
  logic        [NUM_MSHRS-1:0]              kept_mshr_match_q;
  logic                                     kept_hold_addr_q;
  logic        [CACHE_WAYS-1:0]             stage_tag_match;
  logic        [NUM_MSHRS-1:0]              stage_mshr_match;
  logic                                     stage_same_set;
  logic                                     stage_same_addr;
  logic                                     stage_hold_addr;

  assign stage_tag_match = stage_loaded_q ? offered_tag_match_q : kept_tag_match_q;
  assign stage_mshr_match = stage_loaded_q ? offered_mshr_match_q : kept_mshr_match_q;
  assign stage_same_set = !stage_loaded_q || offered_same_set_q;
  assign stage_same_addr = !stage_loaded_q || offered_same_addr_q;
  assign stage_hold_addr = stage_loaded_q ? offered_hold_addr_q : kept_hold_addr_q;

  // LATE WRITES
  // Tags, line state and register addresses are written a cycle after the allocation, which keeps
  // the decision off the enables of every flop that holds them. The tag-stage compares are patched
  // with the writes of the previous decision, because they were made before those writes landed.
  logic                                     tag_write_q;
  logic        [LINE_W-1:0]                 tag_write_line_q;
  line_tag_t                                tag_write_tag_q;
  logic                                     mshr_write_q;
  logic        [MSHR_W-1:0]                 mshr_write_index_q;
  logic                                     mshr_write_refill_q;
  entry_addr_t                              mshr_write_addr_q;

  // JOINED LOOKUPS
  // A lookup that misses or finds its entry in a fill or a write-back leaves the tag stage and
  // waits here, one entry a client, because a slot and the learner each have at most one lookup in
  // the cache. When its transaction ends it goes to the expander or answer stream ahead of a
  // tag-stage hit. Owners of a write-back that ends in an error move to a re-read of the line.
  logic        [NUM_CLIENTS-1:0]              join_q;
  logic        [NUM_CLIENTS-1:0]              join_write_q;  // joined the write-back
  logic        [NUM_CLIENTS-1:0]              join_ready_q;  // transaction ended
  logic        [NUM_CLIENTS-1:0]              join_bad_q;
  logic        [NUM_CLIENTS-1:0][MSHR_W-1:0]  join_mshr_q;
  logic        [NUM_CLIENTS-1:0][LINE_W-1:0]  join_line_q;
  key_t        [NUM_CLIENTS-1:0]              join_key_q;
  tid_t        [NUM_CLIENTS-1:0]              join_tid_q;
  logic                                       learn_again_q;    // the learner's second fetch
  logic                                       learn_corrupt_q;  // its fill failed its checks

  // LIVENESS
  // A scheduler lookup is dropped wherever it waits once its slot is no longer live.
  function automatic logic is_live(tid_t tid, logic [NUM_SLOTS-1:0] live,
                                   logic [NUM_SLOTS-1:0][GEN_W-1:0] gen);
    logic result;
    result = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (tid.slot == SLOT_W'(slot)) begin
        result = live[slot] && gen[slot] == tid.gen;
      end
    end
    return result;
  endfunction

  logic [NUM_CLIENTS-1:0] join_live;
  logic [NUM_CLIENTS-1:0] join_waiting;  // live and served after this cycle

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      join_live[client] = client == CLIENT_LEARN ||
          is_live(join_tid_q[client], slot_live, slot_gen);
      join_waiting[client] = join_q[client] && join_live[client];
    end
  end

  // TAGS AS WRITTEN
  // The late writes are applied here for the address stage, the held address and the checker.
  line_tag_t [NUM_LINES-1:0] line_tag_view;

  always_comb begin
    line_tag_view = line_tag_q;
    if (tag_write_q) begin
      line_tag_view[tag_write_line_q] = tag_write_tag_q;
    end
  end

  entry_addr_t [NUM_MSHRS-1:0] mshr_addr_view;

  always_comb begin
    mshr_addr_view = mshr_addr_q;
    if (mshr_write_q) begin
      mshr_addr_view[mshr_write_index_q] = mshr_write_addr_q;
    end
  end

  line_state_e [NUM_LINES-1:0] line_state_view;

  always_comb begin
    line_state_view = line_state_q;
    if (tag_write_q) begin
      line_state_view[tag_write_line_q] = LINE_FILLING;
    end
  end

  // RE-READ AFTER A FAILED WRITE-BACK
  // Live owners of a write-back that ends in an error are served by a new fill of the same line.
  // The error response is taken only while a register is free, and no lookup allocates in that
  // cycle or the next, so the register is still free when the response reaches this stage.
  logic [NUM_CLIENTS-1:0] write_owner;
  logic                   refill;

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      write_owner[client] = join_waiting[client] && join_write_q[client] && !join_ready_q[client];
    end
  end

  assign refill = commit_done && commit_error && |write_owner;
  assign refill_room = !(&mshr_valid_q);
  assign hold_addr = {line_tag_view[hold_line_q], hold_line_q[LINE_W-1:WAY_W]};

  // REBUILD LINE
  // A corrupt fill that the learner's second fetch waits on keeps its line for the rebuild. The
  // owner test uses only flops, so it sits beside the set select of the fill end.
  logic fill_rebuild;

  assign fill_rebuild = fill_done && fill_done_corrupt && learn_again_q && join_q[CLIENT_LEARN] &&
      !join_ready_q[CLIENT_LEARN] && !join_write_q[CLIENT_LEARN] &&
      join_mshr_q[CLIENT_LEARN] == fill_done_mshr;

  // EVENTS OF THIS CYCLE
  // Decisions are made on the state as this cycle's events leave it.
  line_state_e [NUM_LINES-1:0]              line_state_event;
  logic        [NUM_MSHRS-1:0]              mshr_valid_event;
  logic                                     hold_event;
  logic                                     committing;

  always_comb begin
    line_state_event = line_state_view;
    mshr_valid_event = mshr_valid_q;
    if (fill_done) begin
      mshr_valid_event[fill_done_mshr] = 1'b0;
      line_state_event[fill_done_line] = !fill_done_bad ? LINE_VALID :
          fill_rebuild ? LINE_REBUILD : LINE_INVALID;
    end
    if (commit_done) begin
      line_state_event[hold_line_q] = !commit_error ? LINE_VALID : refill ? LINE_FILLING :
          LINE_INVALID;
    end
    hold_event = hold_q && !abandon && !commit_done;
    committing = (commit_busy && !commit_done) || commit_start;
  end

  // COMPARE
  logic [SET_W-1:0] set;
  line_tag_t        tag;
  logic [CACHE_WAYS-1:0] way_match;
  logic [NUM_MSHRS-1:0] mshr_match;
  logic             line_hit;
  logic             rebuild_hit;
  logic [CACHE_WAYS-1:0] rebuild_match;
  logic [WAY_W-1:0] hit_way;
  logic             fill_hit;
  logic [MSHR_W-1:0] fill_mshr;
  logic             mshr_free;
  logic [MSHR_W-1:0] free_mshr;

  assign set = stage_addr_q[SET_W-1:0];
  assign tag = stage_addr_q[$bits(entry_addr_t)-1:SET_W];

  // SET VIEW
  // The set is read through its registered one-hot decode, and the compares made in the address
  // stage are patched with the writes of the previous decision.
  line_state_e [CACHE_WAYS-1:0] way_state;
  logic        [CACHE_WAYS-1:0] way_pinned;
  logic        [CACHE_WAYS-1:0] tag_match;
  logic        [ NUM_MSHRS-1:0] addr_match;

  always_comb begin
    for (int way = 0; way < CACHE_WAYS; way++) begin
      logic [1:0] state_bits;
      state_bits = '0;
      for (int index = 0; index < CACHE_SETS; index++) begin
        state_bits = state_bits |
            ({2{stage_set_hot_q[index]}} & line_state_q[{SET_W'(index), WAY_W'(way)}]);
      end
      way_state[way] = line_state_e'(state_bits);
      if (tag_write_q && stage_same_set && tag_write_line_q[WAY_W-1:0] == WAY_W'(way)) begin
        way_state[way] = LINE_FILLING;
      end
      if (fill_done && stage_set_hot_q[fill_done_line[LINE_W-1:WAY_W]] &&
          fill_done_line[WAY_W-1:0] == WAY_W'(way)) begin
        way_state[way] = !fill_done_bad ? LINE_VALID : fill_rebuild ? LINE_REBUILD : LINE_INVALID;
      end
      if (commit_done && hold_way[way]) begin
        way_state[way] = !commit_error ? LINE_VALID : refill ? LINE_FILLING : LINE_INVALID;
      end

      tag_match[way] = stage_tag_match[way];
      if (tag_write_q && stage_same_set && tag_write_line_q[WAY_W-1:0] == WAY_W'(way)) begin
        tag_match[way] = stage_same_addr;
      end
    end

    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      addr_match[mshr] = stage_mshr_match[mshr];
      if (mshr_write_q && mshr_write_index_q == MSHR_W'(mshr)) begin
        addr_match[mshr] = mshr_write_refill_q ? stage_hold_addr : stage_same_addr;
      end
    end
  end

  // PINS
  // Each pin is matched against the stage's set instead of being decoded to every line, and a
  // filling way is taken from the patched state, so the pending tag write stays off the victim
  // choice. A waiting lookup pins the line it will read from the end of its fill until it is
  // served. A stale one keeps its pin for the cycle it is dropped in, which keeps liveness off
  // this path. While a fill runs its line is pinned as filling, so only its last cycle needs an
  // owner's pin.
  logic fill_owned;  // a waiting lookup owns the fill that ends
  logic [NUM_CLIENTS-1:0] join_holds_line;

  function automatic logic on_way(logic [CACHE_SETS-1:0] set_hot, logic [LINE_W-1:0] line,
                                  logic [WAY_W-1:0] way);
    return set_hot[line[LINE_W-1:WAY_W]] && line[WAY_W-1:0] == way;
  endfunction

  always_comb begin
    fill_owned = 1'b0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (join_q[client] && !join_ready_q[client] && !join_write_q[client] &&
          join_mshr_q[client] == fill_done_mshr) begin
        fill_owned = 1'b1;
      end
      join_holds_line[client] = join_q[client] && (join_ready_q[client] || join_write_q[client]) &&
          !join_bad_q[client];
    end

    for (int way = 0; way < CACHE_WAYS; way++) begin
      way_pinned[way] = way_state[way] == LINE_FILLING || way_state[way] == LINE_REBUILD ||
          (fill_done && !fill_done_bad && fill_owned &&
           on_way(stage_set_hot_q, fill_done_line, WAY_W'(way))) ||
          (expander_pin && on_way(stage_set_hot_q, expander_pin_line, WAY_W'(way))) ||
          (answer_pin && on_way(stage_set_hot_q, answer_pin_line, WAY_W'(way))) ||
          (hold_event && hold_way[way]);
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        way_pinned[way] = way_pinned[way] ||
            (join_holds_line[client] && on_way(stage_set_hot_q, join_line_q[client], WAY_W'(way)));
      end
    end
  end

  always_comb begin
    line_hit = 1'b0;
    rebuild_hit = 1'b0;
    hit_way  = '0;
    for (int way = 0; way < CACHE_WAYS; way++) begin
      way_match[way] = way_state[way] == LINE_VALID && tag_match[way];
      rebuild_match[way] = way_state[way] == LINE_REBUILD && tag_match[way];
      if (way_match[way]) begin
        line_hit = 1'b1;
      end
      if (rebuild_match[way]) begin
        rebuild_hit = 1'b1;
      end
      if (way_match[way] || rebuild_match[way]) begin
        hit_way = WAY_W'(way);
      end
    end
    fill_hit  = 1'b0;
    fill_mshr = '0;
    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      mshr_match[mshr] = mshr_valid_event[mshr] && addr_match[mshr];
      if (mshr_match[mshr]) begin
        fill_hit  = 1'b1;
        fill_mshr = MSHR_W'(mshr);
      end
    end
    // The held line's address has not changed for many cycles when a refill comes, so the
    // registered compare serves.
    if (refill && stage_hold_addr) begin
      fill_hit  = 1'b1;
      fill_mshr = free_mshr;
    end
  end

  // VICTIM AND FREE REGISTER
  logic             victim_found;
  logic [WAY_W-1:0] victim_way;
  logic [CACHE_WAYS-1:0] way_invalid;

  always_comb begin
    for (int way = 0; way < CACHE_WAYS; way++) begin
      way_invalid[way] = way_state[way] == LINE_INVALID;
    end
  end

  // Lowest free register
  always_comb begin
    mshr_free = 1'b0;
    free_mshr = '0;
    for (int mshr = NUM_MSHRS - 1; mshr >= 0; mshr--) begin
      if (!mshr_valid_event[mshr]) begin
        mshr_free = 1'b1;
        free_mshr = MSHR_W'(mshr);
      end
    end
  end

  // READY ORDER
  // A slot's record rises to ready at the end of its fill or on the OKAY of its write-back.
  // older_q[first][second] is set when the record of slot first became ready before that of slot
  // second, the lower slot counting as older on a tie. Both bits of a pair are written at every
  // rise of either record, so they disagree for every pair of ready records.
  logic [NUM_SLOTS-1:0]                ready_rise;
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] older_q;

  always_comb begin
    for (int client = 0; client < NUM_SLOTS; client++) begin
      ready_rise[client] = join_q[client] && !join_ready_q[client] &&
          ((!join_write_q[client] && fill_done && join_mshr_q[client] == fill_done_mshr) ||
           (join_write_q[client] && commit_done && !commit_error));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int first = 0; first < NUM_SLOTS; first++) begin
        for (int second = 0; second < NUM_SLOTS; second++) begin
          if (first != second && (ready_rise[first] || ready_rise[second])) begin
            older_q[first][second] <= ready_rise[first] ? ready_rise[second] && first < second : 1'b1;
          end
        end
      end
    end
  end

  // WAITING LOOKUPS SERVED
  // The oldest ready record of a slot goes to the expander.
  logic [NUM_SLOTS-1:0]      slot_ready;
  logic [NUM_SLOTS-1:0]      slot_oldest;
  logic                      expander_join;
  logic [SLOT_W-1:0]         expander_client;
  logic                      answer_join;

  always_comb begin
    for (int client = 0; client < NUM_SLOTS; client++) begin
      slot_ready[client] = join_waiting[client] && join_ready_q[client];
    end

    for (int client = 0; client < NUM_SLOTS; client++) begin
      slot_oldest[client] = slot_ready[client];
      for (int other = 0; other < NUM_SLOTS; other++) begin
        if (other != client && slot_ready[other] && older_q[other][client]) begin
          slot_oldest[client] = 1'b0;
        end
      end
    end

    expander_join = |slot_ready;
    expander_client = '0;
    for (int client = 0; client < NUM_SLOTS; client++) begin
      if (slot_oldest[client]) begin
        expander_client = SLOT_W'(client);
      end
    end
    answer_join = join_q[CLIENT_LEARN] && join_ready_q[CLIENT_LEARN];
  end

  logic expander_free;
  logic answer_free;
  logic join_to_expander;
  logic join_to_answer;

  assign join_to_expander = expander_idle && expander_join;
  assign join_to_answer = answer_idle && answer_join;
  assign expander_free = expander_idle && !expander_join;
  assign answer_free = answer_idle && !answer_join;

  // DECISION
  logic              is_prefetch;
  logic              is_learn;
  logic              stage_stale;
  logic              reader_free;
  logic              can_allocate;
  logic              leave;
  logic              allocate;
  logic              park;  // the lookup waits for a transaction
  logic              park_write;
  logic              touch;
  logic [WAY_W-1:0]  touch_way;
  logic              start;
  logic [LINE_W-1:0] hit_line;
  logic [CLIENT_W-1:0] stage_client;

  assign is_prefetch = stage_source_q == SOURCE_PREFETCH;
  assign is_learn = stage_source_q[1];  // SOURCE_LEARN or SOURCE_LEARN_AGAIN
  assign stage_stale = !is_prefetch && !is_learn && !is_live(stage_tid_q, slot_live, slot_gen);
  assign reader_free = is_learn ? answer_free : expander_free;
  assign can_allocate = victim_found && mshr_free && !refill && !response_error;
  assign hit_line = {set, hit_way};
  assign stage_client = is_learn ? CLIENT_W'(CLIENT_LEARN) : CLIENT_W'(stage_tid_q.slot);

  always_comb begin
    leave = 1'b0;
    allocate = 1'b0;
    park = 1'b0;
    park_write = 1'b0;
    touch = 1'b0;
    touch_way = hit_way;
    start = 1'b0;

    if (!stage_valid_q) begin
      leave = 1'b0;
    end else if (stage_stale) begin
      leave = 1'b1;
    end else if (is_prefetch) begin
      // A prefetch never waits: it hits, allocates or is dropped.
      leave = 1'b1;
      if (line_hit || rebuild_hit) begin
        touch = 1'b1;
      end else if (!fill_hit && can_allocate) begin
        allocate = 1'b1;
        touch = 1'b1;
        touch_way = victim_way;
      end
    end else if (fill_hit) begin
      park  = 1'b1;
      leave = 1'b1;
    end else if (rebuild_hit) begin
      // The rebuild is a write-back that has not started yet.
      park = 1'b1;
      park_write = 1'b1;
      leave = 1'b1;
      touch = 1'b1;
    end else if (line_hit) begin
      if (committing && hold_line_q == hit_line) begin
        park = 1'b1;
        park_write = 1'b1;
        leave = 1'b1;
        touch = 1'b1;
      end else if (reader_free) begin
        start = 1'b1;
        leave = 1'b1;
        touch = 1'b1;
      end
    end else if (can_allocate) begin
      allocate = 1'b1;
      park = 1'b1;
      leave = 1'b1;
      touch = 1'b1;
      touch_way = victim_way;
    end
  end

  // LRU ORDER
  bs_defect_lru u_lru (
      .clk         (clk),
      .rst_n       (rst_n),
      .set_hot     (stage_set_hot_q),
      .set         (set),
      .way_invalid (way_invalid),
      .way_pinned  (way_pinned),
      .touch       (touch),
      .touch_way   (touch_way),
      .victim_found(victim_found),
      .victim_way  (victim_way)
  );

  logic stage_load;

  assign stage_load = !stage_valid_q || leave;
  assign in_ready = stage_load;
  assign in_empty = !stage_valid_q;

  // UNIT STARTS
  always_comb begin
    expander_start = join_to_expander || (start && !is_learn);
    expander_bad = 1'b0;
    expander_line = hit_line;
    expander_key = stage_key_q;
    expander_tid = stage_tid_q;
    if (join_to_expander) begin
      expander_bad = join_bad_q[expander_client];
      expander_line = join_line_q[expander_client];
      expander_key = join_key_q[expander_client];
      expander_tid = join_tid_q[expander_client];
    end

    answer_start = join_to_answer || (start && is_learn);
    answer_bad = 1'b0;
    answer_corrupt = 1'b0;
    answer_line = hit_line;
    answer_key = stage_key_q;
    if (join_to_answer) begin
      answer_bad     = join_bad_q[CLIENT_LEARN];
      answer_corrupt = learn_corrupt_q;
      answer_line    = join_line_q[CLIENT_LEARN];
      answer_key     = join_key_q[CLIENT_LEARN];
    end
  end

  assign alloc_valid = allocate || refill;
  assign alloc_mshr = free_mshr;
  assign alloc_addr = refill ? hold_addr : stage_addr_q;
  assign alloc_line = refill ? hold_line_q : {set, victim_way};

  // Dropped prefetches and stale lookups count nowhere.
  assign count_miss = allocate || refill;
  assign count_hit = leave && !allocate && !stage_stale &&
      (!is_prefetch || line_hit || fill_hit || rebuild_hit);

  // STAGE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (stage_load) begin
      stage_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready && in_valid) begin
      stage_source_q <= in_source;
      stage_key_q <= in_key;
      stage_tid_q <= in_tid;
      stage_addr_q <= in_addr;
    end
  end

  // ADDRESS STAGE COMPARES
  // A lookup that stays in the tag stage carries its patched compares into the next cycle.
  logic        [     SET_W-1:0] in_set;
  line_tag_t                    in_tag;
  logic        [CACHE_WAYS-1:0] in_tag_match;
  logic        [ NUM_MSHRS-1:0] in_mshr_match;

  assign in_set = in_addr[SET_W-1:0];
  assign in_tag = in_addr[$bits(entry_addr_t)-1:SET_W];

  always_comb begin
    for (int way = 0; way < CACHE_WAYS; way++) begin
      if (tag_write_q && tag_write_line_q == {in_set, WAY_W'(way)}) begin
        in_tag_match[way] = tag_write_tag_q == in_tag;
      end else begin
        in_tag_match[way] = line_tag_q[{in_set, WAY_W'(way)}] == in_tag;
      end
    end
    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      in_mshr_match[mshr] = mshr_addr_view[mshr] == in_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready && in_valid) begin
      for (int index = 0; index < CACHE_SETS; index++) begin
        stage_set_hot_q[index] <= in_set == SET_W'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_loaded_q <= 1'b0;
    end else begin
      stage_loaded_q <= in_ready && in_valid;
    end
  end

  always_ff @(posedge clk) begin
    offered_tag_match_q <= in_tag_match;
    offered_mshr_match_q <= in_mshr_match;
    offered_same_set_q <= in_set == set;
    offered_same_addr_q <= in_addr == stage_addr_q;
    offered_hold_addr_q <= in_addr == hold_addr;
    kept_tag_match_q <= tag_match;
    kept_mshr_match_q <= addr_match;
    kept_hold_addr_q <= stage_addr_q == hold_addr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_write_q  <= 1'b0;
      mshr_write_q <= 1'b0;
    end else begin
      tag_write_q  <= allocate;
      mshr_write_q <= alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    tag_write_line_q <= {set, victim_way};
    tag_write_tag_q <= tag;
    mshr_write_index_q <= free_mshr;
    mshr_write_refill_q <= refill;
    mshr_write_addr_q <= alloc_addr;
  end

  // JOIN UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      join_q <= '0;
    end else begin
      join_q <= join_waiting;
      if (join_to_expander) begin
        join_q[expander_client] <= 1'b0;
      end
      if (join_to_answer) begin
        join_q[CLIENT_LEARN] <= 1'b0;
      end
      if (park) begin
        join_q[stage_client] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (join_q[client] && !join_ready_q[client]) begin
        if (!join_write_q[client] && fill_done && join_mshr_q[client] == fill_done_mshr) begin
          join_ready_q[client] <= 1'b1;
          join_bad_q[client]   <= fill_done_bad;
          join_line_q[client]  <= fill_done_line;
          if (client == CLIENT_LEARN) begin
            learn_corrupt_q <= fill_done_corrupt;
          end
        end
        if (join_write_q[client] && commit_done && !commit_error) begin
          join_ready_q[client] <= 1'b1;
        end
      end
      if (refill && write_owner[client]) begin
        join_write_q[client] <= 1'b0;
        join_mshr_q[client]  <= free_mshr;
      end
    end
    if (park) begin
      join_write_q[stage_client] <= park_write;
      join_ready_q[stage_client] <= 1'b0;
      join_bad_q[stage_client] <= 1'b0;
    end

    // The fields of the stage's client are written while its record is free, which keeps their
    // enables off the decision. A lookup that parks without a fill hit allocates, and a write-back
    // owner never reads its register.
    if (stage_valid_q && !join_waiting[stage_client]) begin
      join_mshr_q[stage_client] <= fill_hit ? fill_mshr : free_mshr;
      join_line_q[stage_client] <= hit_line;
      join_key_q[stage_client] <= stage_key_q;
      join_tid_q[stage_client] <= stage_tid_q;
      if (is_learn) begin
        learn_again_q <= stage_source_q == SOURCE_LEARN_AGAIN;
      end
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
    end else begin
      line_state_q <= line_state_event;
      mshr_valid_q <= mshr_valid_event;
      hold_q <= hold_event;

      if (alloc_valid) begin
        mshr_valid_q[free_mshr] <= 1'b1;
      end

      // A dropped entry leaves nothing to protect, so a bad answer holds no line. A corrupt answer
      // to the second fetch holds the rebuild line its fill left.
      if (answer_start && (!answer_bad || (answer_corrupt && learn_again_q))) begin
        hold_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_write_q) begin
      line_tag_q[tag_write_line_q] <= tag_write_tag_q;
    end
    if (mshr_write_q) begin
      mshr_addr_q[mshr_write_index_q] <= mshr_write_addr_q;
    end
    if (answer_start) begin
      hold_line_q <= answer_line;
    end
  end

  // The held line's way in the stage's set is registered, because the pins and the victim choice
  // that read it sit on the stage's load path. The way of a new answer is registered beside the
  // kept way and picked a cycle later by a copy of the answer start, which keeps that late,
  // heavily loaded select off these flops.
  function automatic logic [CACHE_WAYS-1:0] way_of(logic [LINE_W-1:0] line,
                                                   logic [SET_W-1:0] line_set);
    way_of = '0;
    if (line[LINE_W-1:WAY_W] == line_set) begin
      way_of[line[WAY_W-1:0]] = 1'b1;
    end
  endfunction

  logic                  answer_started_q;
  logic [CACHE_WAYS-1:0] answer_way_q;
  logic [CACHE_WAYS-1:0] kept_way_q;
  logic [CACHE_WAYS-1:0] hold_way_loaded;
  logic [CACHE_WAYS-1:0] answer_way_loaded;
  logic [CACHE_WAYS-1:0] answer_way_kept;

  assign hold_way          = answer_started_q ? answer_way_q : kept_way_q;
  assign hold_way_loaded   = way_of(hold_line_q, in_set);
  assign answer_way_loaded = way_of(answer_line, in_set);
  assign answer_way_kept   = way_of(answer_line, set);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_started_q <= 1'b0;
    end else begin
      answer_started_q <= answer_start;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready && in_valid) begin
      answer_way_q <= answer_way_loaded;
      kept_way_q   <= hold_way_loaded;
    end else begin
      answer_way_q <= answer_way_kept;
      kept_way_q   <= hold_way;
    end
  end

  assign hold = hold_q;
  assign hold_line = hold_line_q;

  // A waiting lookup that has not been served yet counts as a reader of the held line.
  always_comb begin
    hold_owned = 1'b0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (join_q[client] && join_ready_q[client] && !join_bad_q[client] &&
          join_line_q[client] == hold_line_q) begin
        hold_owned = 1'b1;
      end
    end
  end

endmodule
