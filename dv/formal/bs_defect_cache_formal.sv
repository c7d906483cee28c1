// Formal harness of the defect-map cache's lines and miss registers at a reduced geometry.
module bs_defect_cache_formal
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter bit SCHED_IDLE = 1'b0  // no scheduler lookups or prefetches
) (
    input logic                            clk,
    input logic                            rst_n,
    input cfg_t                            cfg,
    input logic                            lookup_valid,
    input key_t                            lookup_key,
    input logic                            lookup_prefetch,
    input tid_t                            lookup_tid,
    input logic [NUM_SLOTS-1:0]            slot_live,
    input logic [NUM_SLOTS-1:0][GEN_W-1:0] slot_gen,
    input logic                            arready,
    input logic                            rvalid,
    input logic [AXI_ID_W-1:0]             rid,
    input logic [AXI_DATA_W-1:0]           rdata,
    input logic [1:0]                      rresp,
    input logic                            awready,
    input logic                            wready,
    input logic                            bvalid,
    input logic [AXI_ID_W-1:0]             bid,
    input logic [1:0]                      bresp,
    input logic                            learn_start,
    input key_t                            learn_key,
    input logic                            learn_abandon,
    input logic                            learn_commit,
    input logic                            commit_offer,
    input logic [AXI_DATA_W-1:0]           commit_data
);

  localparam int unsigned NUM_LINES = CACHE_WAYS * CACHE_SETS;
  localparam int unsigned NUM_IDS = 2 ** AXI_ID_W;
  localparam logic [1:0] LINE_VALID = 2'd2;
  localparam logic [1:0] LINE_REBUILD = 2'd3;
  localparam int unsigned CLIENT_LEARN = NUM_SLOTS;
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(ENTRY_BEATS - 1);

  // DESIGN
  bs_defect_if lookup ();
  bs_learn_if learn ();
  bs_slot_if mask_port ();
  bs_axi_if axi ();

  logic [NUM_STATS-1:0] stat_event;
  logic                 rlast;

  assign lookup.lookup_valid    = lookup_valid && !SCHED_IDLE;
  assign lookup.lookup_key      = lookup_key;
  assign lookup.lookup_prefetch = lookup_prefetch;
  assign lookup.lookup_tid      = lookup_tid;
  assign lookup.slot_live       = slot_live;
  assign lookup.slot_gen        = slot_gen;
  assign mask_port.rdata        = '0;
  assign axi.arready            = arready;
  assign axi.rvalid             = rvalid;
  assign axi.rid                = rid;
  assign axi.rdata              = rdata;
  assign axi.rresp              = rresp;
  assign axi.rlast              = rlast;
  assign axi.awready            = awready;
  assign axi.wready             = wready;
  assign axi.bvalid             = bvalid;
  assign axi.bid                = bid;
  assign axi.bresp              = bresp;

  bs_defect_cache u_cache (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .lookup    (lookup),
      .learn     (learn),
      .mask_port (mask_port),
      .axi       (axi),
      .stat_event(stat_event)
  );

  // RESET
  logic started_q = 1'b0;
  logic out_of_reset_q;
  logic checking;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    out_of_reset_q <= rst_n;
  end

  assign checking = rst_n && out_of_reset_q;

  // LEARNER
  // One transaction at a time as the learner port allows: a lookup held until taken, the answer,
  // all seventeen beats of a present entry, then an abandon or the commit beats and their
  // response. A bad entry is only abandoned. Keys, commit data and the timing of each step are
  // free.
  typedef enum logic [2:0] {
    LEARN_IDLE,
    LEARN_LOOKUP,
    LEARN_ANSWER,
    LEARN_BEATS,
    LEARN_HELD,
    LEARN_COMMIT,
    LEARN_RESPONSE
  } learn_state_e;

  learn_state_e              learn_state_q;
  key_t                      learn_key_q;
  logic                      learn_bad_q;
  logic                      learn_again_q;    // a corrupt answer came, the lookup is repeated
  logic                      learn_rebuild_q;  // corrupt twice, the line is committed
  logic [BEAT_INDEX_W-1:0]   learn_beat_q;
  logic                      commit_wait_q;
  logic [AXI_DATA_W-1:0]     commit_data_q;

  assign learn.lookup_valid = learn_state_q == LEARN_LOOKUP;
  assign learn.lookup_key   = learn_key_q;
  assign learn.lookup_again = learn_again_q;
  assign learn.abandon      = learn_state_q == LEARN_HELD && learn_abandon && !learn_rebuild_q;
  assign learn.commit_valid = learn_state_q == LEARN_COMMIT && (commit_offer || commit_wait_q);
  assign learn.commit_data  = commit_wait_q ? commit_data_q : commit_data;
  assign learn.commit_last  = learn_beat_q == LAST_BEAT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      learn_state_q <= LEARN_IDLE;
      commit_wait_q <= 1'b0;
      learn_again_q <= 1'b0;
      learn_rebuild_q <= 1'b0;
    end else begin
      commit_wait_q <= learn.commit_valid && !learn.commit_ready;
      case (learn_state_q)
        LEARN_IDLE: begin
          if (learn_start) begin
            learn_state_q <= LEARN_LOOKUP;
            learn_again_q <= 1'b0;
            learn_rebuild_q <= 1'b0;
          end
        end
        LEARN_LOOKUP: begin
          if (learn.lookup_ready) begin
            learn_state_q <= LEARN_ANSWER;
          end
        end
        LEARN_ANSWER: begin
          if (learn.answer_valid) begin
            learn_state_q <= learn.answer_outcome == ENTRY_PRESENT ? LEARN_BEATS : LEARN_HELD;
            if (learn.answer_outcome == ENTRY_CORRUPT) begin
              if (learn_again_q) begin
                learn_rebuild_q <= 1'b1;
              end else begin
                learn_state_q <= LEARN_LOOKUP;
                learn_again_q <= 1'b1;
              end
            end
          end
        end
        LEARN_BEATS: begin
          if (learn.beat_valid && learn_beat_q == LAST_BEAT) begin
            learn_state_q <= LEARN_HELD;
          end
        end
        LEARN_HELD: begin
          if (learn_abandon && !learn_rebuild_q) begin
            learn_state_q <= LEARN_IDLE;
          end else if (learn_commit && !learn_bad_q) begin
            learn_state_q <= LEARN_COMMIT;
          end
        end
        LEARN_COMMIT: begin
          if (learn.commit_valid && learn.commit_ready && learn.commit_last) begin
            learn_state_q <= LEARN_RESPONSE;
          end
        end
        default: begin  // LEARN_RESPONSE
          if (learn.commit_done) begin
            learn_state_q <= LEARN_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    commit_data_q <= learn.commit_data;
    if (learn_state_q == LEARN_IDLE) begin
      learn_key_q <= learn_key;
    end
    if (learn.answer_valid) begin
      learn_bad_q <= learn.answer_outcome == ENTRY_BAD;
    end
    if (learn_state_q == LEARN_ANSWER || learn_state_q == LEARN_HELD) begin
      learn_beat_q <= '0;
    end else if (learn.beat_valid || (learn.commit_valid && learn.commit_ready)) begin
      learn_beat_q <= learn_beat_q + 1'b1;
    end
  end

  // DRAM WRITES
  // The slave answers the burst with ID 0 once its address and last data beat are taken, and
  // holds a response that waits.
  logic                aw_taken_q;
  logic                w_taken_q;
  logic                b_wait_q;
  logic [AXI_ID_W+1:0] b_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_taken_q <= 1'b0;
      w_taken_q  <= 1'b0;
    end else if (bvalid && axi.bready) begin
      aw_taken_q <= 1'b0;
      w_taken_q  <= 1'b0;
    end else begin
      if (axi.awvalid && awready) begin
        aw_taken_q <= 1'b1;
      end
      if (axi.wvalid && wready && axi.wlast) begin
        w_taken_q <= 1'b1;
      end
    end
    b_wait_q <= rst_n && bvalid && !axi.bready;
    b_beat_q <= {bid, bresp};
  end

  // DRAM READS
  // The same in-flight view as the checker's read_id_free, with a beat count per ID so that the
  // slave ends every burst on its seventeenth beat.
  logic [  NUM_IDS-1:0] read_in_flight_q;
  logic [BEAT_INDEX_W-1:0] read_beats_q[NUM_IDS];

  assign rlast = read_beats_q[rid] == BEAT_INDEX_W'(ENTRY_BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_in_flight_q <= '0;
      for (int index = 0; index < NUM_IDS; index++) begin
        read_beats_q[index] <= '0;
      end
    end else begin
      if (rvalid && axi.rready) begin
        read_beats_q[rid] <= rlast ? '0 : read_beats_q[rid] + 1'b1;
        if (rlast) begin
          read_in_flight_q[rid] <= 1'b0;
        end
      end
      if (axi.arvalid && arready) begin
        read_in_flight_q[axi.arid] <= 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // The configuration is locked while jobs run. The scheduler holds a lookup until it is taken
  // (lookup_held) and names slots in range. The read slave answers only reads in flight and holds
  // a beat that waits. Live bits and generations are free.
  cfg_t                                                    cfg_q;
  logic                                                    lookup_wait_q;
  logic [$bits({lookup_key, lookup_prefetch, lookup_tid})-1:0] lookup_q;
  logic                                                    r_wait_q;
  logic [AXI_ID_W+AXI_DATA_W+1:0]                          r_beat_q;

  always_ff @(posedge clk) begin
    cfg_q <= cfg;
    lookup_wait_q <= rst_n && lookup.lookup_valid && !lookup.lookup_ready;
    lookup_q <= {lookup_key, lookup_prefetch, lookup_tid};
    r_wait_q <= rst_n && rvalid && !axi.rready;
    r_beat_q <= {rid, axi.rdata, rresp};
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (cfg == cfg_q);
    end
    assume (32'(lookup_tid.slot) < NUM_SLOTS);
    if (rst_n) begin
      assume (!lookup_wait_q || (lookup_valid && {lookup_key, lookup_prefetch, lookup_tid} == lookup_q));
      assume (!rvalid || read_in_flight_q[rid]);
      assume (!r_wait_q || (rvalid && {rid, axi.rdata, rresp} == r_beat_q));
      assume (!bvalid || (aw_taken_q && w_taken_q && bid == '0));
      assume (!b_wait_q || (bvalid && {bid, bresp} == b_beat_q));
    end
  end

  // PROPERTIES
  // Mirrors mshr_unique, line_unique, line_not_in_flight, read_id_free, one_write and
  // learn_answer_after_fill of bs_defect_cache_checker, the last with the same counters.
  logic [NUM_LINES-1:0] line_valid;
  logic [NUM_LINES-1:0] line_rebuild;

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      line_valid[line] = u_cache.u_tags.line_state_view[line] == LINE_VALID;
      line_rebuild[line] = u_cache.u_tags.line_state_view[line] == LINE_REBUILD;
    end
  end

  // The learner's answer is timed from the last R beat of the fill it waits on.
  localparam int unsigned LEARN_ANSWER_CYCLES = 9;

  logic [NUM_MSHRS-1:0]          burst_done_q;
  logic [NUM_MSHRS-1:0][3:0]     burst_age_q;
  logic                          learn_timed_q;
  logic [3:0]                    learn_age_q;
  logic                          learn_on_fill;
  logic [MSHR_W-1:0]             learn_mshr;
  logic                          learn_timed;
  logic [3:0]                    learn_age;
  logic                          learn_waiting;

  assign learn_mshr = u_cache.u_tags.join_mshr_q[CLIENT_LEARN];
  assign learn_on_fill = u_cache.u_tags.join_q[CLIENT_LEARN] &&
      !u_cache.u_tags.join_write_q[CLIENT_LEARN] && !u_cache.u_tags.join_ready_q[CLIENT_LEARN];
  assign learn_waiting = learn_state_q == LEARN_ANSWER;
  assign learn_timed = learn_on_fill && burst_done_q[learn_mshr] ? 1'b1 : learn_timed_q;
  assign learn_age = learn_on_fill && burst_done_q[learn_mshr] ? burst_age_q[learn_mshr] :
      learn_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_done_q <= '0;
      learn_timed_q <= 1'b0;
    end else begin
      for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        if (burst_age_q[mshr] != '1) begin
          burst_age_q[mshr] <= burst_age_q[mshr] + 1'b1;
        end
      end
      if (rvalid && axi.rready && rlast) begin
        burst_done_q[MSHR_W'(rid)] <= 1'b1;
        burst_age_q[MSHR_W'(rid)]  <= 4'd1;
      end
      if (u_cache.fill_done) begin
        burst_done_q[u_cache.fill_done_mshr] <= 1'b0;
      end
      learn_timed_q <= learn_waiting && !learn.answer_valid && learn_timed;
      learn_age_q <= learn_age == '1 ? learn_age : learn_age + 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      for (int first = 0; first < NUM_MSHRS; first++) begin
        for (int second = first + 1; second < NUM_MSHRS; second++) begin
          // mshr_unique
          assert (!(u_cache.u_tags.mshr_valid_q[first] && u_cache.u_tags.mshr_valid_q[second]) ||
                  u_cache.u_tags.mshr_addr_view[first] != u_cache.u_tags.mshr_addr_view[second]);
        end
      end
      for (int line = 0; line < NUM_LINES; line++) begin
        for (int other = line + 1; other < NUM_LINES; other++) begin
          if ((line >> WAY_W) == (other >> WAY_W)) begin
            // line_unique
            assert (!(u_cache.u_tags.line_state_view[line] != '0 &&
                      u_cache.u_tags.line_state_view[other] != '0) ||
                    u_cache.u_tags.line_tag_view[line] != u_cache.u_tags.line_tag_view[other]);
          end
        end
        for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
          // line_not_in_flight
          assert (!((line_valid[line] || line_rebuild[line]) && u_cache.u_tags.mshr_valid_q[mshr]) ||
                  {u_cache.u_tags.line_tag_view[line], SET_W'(line >> WAY_W)} !=
                  u_cache.u_tags.mshr_addr_view[mshr]);
        end
      end
      // read_id_free
      assert (!axi.arvalid || !read_in_flight_q[axi.arid]);
      // one_write
      assert (!axi.awvalid || !aw_taken_q);
      // learn_answer_after_fill
      assert (!(learn_waiting && learn_timed && 32'(learn_age) >= LEARN_ANSWER_CYCLES) ||
              learn.answer_valid);
    end
  end

endmodule
