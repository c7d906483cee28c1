// Formal harness of the order in which the defect cache's tag stage serves waiting fill owners.
module bs_defect_serve_formal
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    // The expander's figures, cut only for the cover runs
    parameter int unsigned EXPAND_CYCLES = 230,
    parameter int unsigned LOAD_CYCLES   = ENTRY_BEATS + 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            in_valid,
    input logic [                     1:0] in_source,
    input key_t                            in_key,
    input tid_t                            in_tid,
    input entry_addr_t                     in_addr,
    input logic [           NUM_SLOTS-1:0] slot_live,
    input logic [NUM_SLOTS-1:0][GEN_W-1:0] slot_gen,
    input logic                            fill_done,
    input logic [              MSHR_W-1:0] fill_done_mshr,
    input logic                            fill_done_bad,
    input logic                            fill_done_corrupt,
    input logic [              LINE_W-1:0] fill_done_line,
    input logic                            expander_finish,
    input logic                            read_refuse,
    input logic                            expander_pin_offer,
    input logic [              LINE_W-1:0] expander_pin_line,
    input logic                            answer_idle,
    input logic                            answer_pin,
    input logic [              LINE_W-1:0] answer_pin_line,
    input logic                            abandon,
    input logic                            commit_start,
    input logic                            commit_busy,
    input logic                            commit_done,
    input logic                            commit_error,
    input logic                            response_error
);

  localparam logic [1:0] SOURCE_SCHED = 2'd0;
  localparam int unsigned NUM_CLIENTS = NUM_SLOTS + 1;

  // DESIGN
  // The cache registers the live bits and generations before its stages.
  logic [NUM_SLOTS-1:0]            slot_live_q;
  logic [NUM_SLOTS-1:0][GEN_W-1:0] slot_gen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_live_q <= '0;
    end else begin
      slot_live_q <= slot_live;
    end
    slot_gen_q <= slot_gen;
  end

  logic              in_ready;
  logic              in_empty;
  logic              alloc_valid;
  logic [MSHR_W-1:0] alloc_mshr;
  entry_addr_t       alloc_addr;
  logic [LINE_W-1:0] alloc_line;
  logic              expander_idle;
  logic              expander_pin;
  logic              expander_start;
  logic              expander_bad;
  logic [LINE_W-1:0] expander_line;
  key_t              expander_key;
  tid_t              expander_tid;
  logic              answer_start;
  logic              answer_bad;
  logic              answer_corrupt;
  logic [LINE_W-1:0] answer_line;
  key_t              answer_key;
  logic              refill_room;
  logic              hold;
  logic [LINE_W-1:0] hold_line;
  entry_addr_t       hold_addr;
  logic              hold_owned;
  logic              count_hit;
  logic              count_miss;

  bs_defect_tags u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_empty         (in_empty),
      .in_source        (in_source),
      .in_key           (in_key),
      .in_tid           (in_tid),
      .in_addr          (in_addr),
      .slot_live        (slot_live_q),
      .slot_gen         (slot_gen_q),
      .alloc_valid      (alloc_valid),
      .alloc_mshr       (alloc_mshr),
      .alloc_addr       (alloc_addr),
      .alloc_line       (alloc_line),
      .fill_done        (fill_done),
      .fill_done_mshr   (fill_done_mshr),
      .fill_done_bad    (fill_done_bad),
      .fill_done_corrupt(fill_done_corrupt),
      .fill_done_line   (fill_done_line),
      .expander_idle    (expander_idle),
      .expander_pin     (expander_pin),
      .expander_pin_line(expander_pin_line),
      .expander_start   (expander_start),
      .expander_bad     (expander_bad),
      .expander_line    (expander_line),
      .expander_key     (expander_key),
      .expander_tid     (expander_tid),
      .answer_idle      (answer_idle),
      .answer_pin       (answer_pin),
      .answer_pin_line  (answer_pin_line),
      .answer_start     (answer_start),
      .answer_bad       (answer_bad),
      .answer_corrupt   (answer_corrupt),
      .answer_line      (answer_line),
      .answer_key       (answer_key),
      .abandon          (abandon),
      .commit_start     (commit_start),
      .commit_busy      (commit_busy),
      .commit_done      (commit_done),
      .commit_error     (commit_error),
      .response_error   (response_error),
      .refill_room      (refill_room),
      .hold             (hold),
      .hold_line        (hold_line),
      .hold_addr        (hold_addr),
      .hold_owned       (hold_owned),
      .count_hit        (count_hit),
      .count_miss       (count_miss)
  );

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

  // EXPANDER CONTRACT
  // The expander is replaced by what the mask_expander proof gives. It is busy for at most 230
  // counted cycles after a start, a cycle whose line read is refused not counted, and once its
  // lookup has been seen not live, only while it loads. It reports in its last busy cycle exactly
  // when its lookup was live in every busy cycle. Refusals, pins and the end of a run are free
  // within these rules.
  localparam int unsigned ELAPSED_W = 9;

  logic                 busy_q;
  logic [ELAPSED_W-1:0] elapsed_q;
  tid_t                 run_tid_q;
  logic                 dropped_q;  // the run's lookup was seen not live
  logic                 run_live;
  logic                 refused;
  logic                 result_valid;
  tid_t                 result_tid;

  assign run_live = is_live(run_tid_q, slot_live, slot_gen);
  assign refused = busy_q && read_refuse;
  assign expander_idle = !busy_q;
  assign expander_pin = busy_q && expander_pin_offer;
  assign result_valid = busy_q && expander_finish && run_live && !dropped_q;
  assign result_tid = run_tid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      busy_q <= !expander_finish;
    end else begin
      busy_q <= expander_start;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !busy_q) begin
      elapsed_q <= ELAPSED_W'(1);
      dropped_q <= 1'b0;
    end else begin
      if (!refused && elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      if (!run_live) begin
        dropped_q <= 1'b1;
      end
    end
    if (!busy_q) begin
      run_tid_q <= expander_tid;
    end
  end

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // ENVIRONMENT
  // Slots are in range. A scheduler lookup never enters the tag stage while a lookup with its tid
  // is in the stage, a join record or the expander, because a slot has one lookup at a time and
  // its generation takes 64 requests to wrap. Fills, write-backs, the answer stream and the live
  // bits are free.
  logic entering;

  assign entering = in_valid && in_ready && in_source == SOURCE_SCHED;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (32'(in_tid.slot) < NUM_SLOTS);
    if (rst_n) begin
      assume (!busy_q || 32'(elapsed_q) <= EXPAND_CYCLES);
      assume (!(busy_q && dropped_q) || 32'(elapsed_q) <= LOAD_CYCLES);
      if (entering) begin
        assume (!(u_tags.stage_valid_q && u_tags.stage_source_q == SOURCE_SCHED &&
                  u_tags.stage_tid_q == in_tid));
        assume (!(busy_q && run_tid_q == in_tid));
        for (int client = 0; client < NUM_SLOTS; client++) begin
          assume (!(u_tags.join_q[client] && u_tags.join_tid_q[client] == in_tid));
        end
      end
    end
  end

  // LOOKUP RECORDS
  // Lemmas: a record belongs to its own slot, and no tid is held twice by the stage, the records
  // and the expander.
  logic stage_sched;

  assign stage_sched = u_tags.stage_valid_q && u_tags.stage_source_q == SOURCE_SCHED;

  always_comb begin
    if (rst_n && started_q) begin
      assert (32'(u_tags.stage_tid_q.slot) < NUM_SLOTS || !u_tags.stage_valid_q ||
              u_tags.stage_source_q[1]);
      assert (!(stage_sched && busy_q && run_tid_q == u_tags.stage_tid_q));
      for (int client = 0; client < NUM_SLOTS; client++) begin
        assert (!u_tags.join_q[client] || u_tags.join_tid_q[client].slot == SLOT_W'(client));
        assert (!(u_tags.join_q[client] && stage_sched &&
                  u_tags.join_tid_q[client] == u_tags.stage_tid_q));
        assert (!(u_tags.join_q[client] && busy_q && u_tags.join_tid_q[client] == run_tid_q));
        // A run that has stayed live leaves no ready record of its slot waiting.
        assert (!(busy_q && !dropped_q && run_tid_q.slot == SLOT_W'(client) &&
                  u_tags.join_waiting[client] && u_tags.join_ready_q[client]));
      end
      assert (!busy_q || elapsed_q != '0);
    end
  end

  // SERVING ORDER
  // Lemmas: of two ready records exactly one is older, and the order of ready records has no
  // cycle, so one of them is the oldest.
  logic [NUM_SLOTS-1:0] ready;

  function automatic logic is_older(int unsigned first, int unsigned second);
    return u_tags.older_q[first][second];
  endfunction

  always_comb begin
    for (int client = 0; client < NUM_SLOTS; client++) begin
      ready[client] = u_tags.join_waiting[client] && u_tags.join_ready_q[client];
    end
    if (rst_n && started_q) begin
      for (int first = 0; first < NUM_SLOTS; first++) begin
        for (int second = 0; second < NUM_SLOTS; second++) begin
          if (first != second) begin
            assert (!(ready[first] && ready[second]) ||
                    is_older(first, second) != is_older(second, first));
          end
          for (int third = 0; third < NUM_SLOTS; third++) begin
            if (first != second && second != third && third != first) begin
              assert (!(ready[first] && ready[second] && ready[third] && is_older(first, second) &&
                        is_older(second, third) && is_older(third, first)));
            end
          end
        end
      end
    end
  end

  // PROPERTIES
  // Mirrors mask_result_bound of bs_defect_cache_checker from the end of the fill. A lookup is
  // timed when its fill ends while the stage holds it live and its slot is live. A refused line
  // read is not counted, and every other cycle is.
  localparam int unsigned FILL_END_CYCLES = 4;
  localparam int unsigned EXPANSION_PERIOD = EXPAND_CYCLES + 1;
  localparam int unsigned MASK_RESULT_CYCLES = FILL_END_CYCLES + LOAD_CYCLES +
      NUM_SLOTS * EXPANSION_PERIOD;

  localparam int unsigned CHARGE_W = 10;

  if (EXPAND_CYCLES == 230 && MASK_RESULT_CYCLES != 717) begin : g_figure
    $error("bound of %0d cycles, the specification gives 717", MASK_RESULT_CYCLES);
  end

  logic [NUM_CLIENTS-1:0] owner_ready;

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      owner_ready[client] = u_tags.join_q[client] && !u_tags.join_ready_q[client] &&
          ((!u_tags.join_write_q[client] && fill_done &&
            u_tags.join_mshr_q[client] == fill_done_mshr) ||
           (u_tags.join_write_q[client] && commit_done && !commit_error));
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_bound
    logic                 timing_q;
    logic [    GEN_W-1:0] gen_q;
    logic [ CHARGE_W-1:0] charge_q;
    logic                 own_q;  // the expander runs this lookup
    logic                 fill_owner;
    logic                 live;
    logic                 served;
    tid_t                 own_tid;

    assign own_tid = '{slot: SLOT_W'(slot), gen: gen_q};
    assign fill_owner = owner_ready[slot] && !u_tags.join_write_q[slot] &&
        u_tags.join_waiting[slot] && is_live(u_tags.join_tid_q[slot], slot_live, slot_gen);
    assign live = slot_live[slot] && slot_gen[slot] == gen_q;
    assign served = result_valid && result_tid.slot == SLOT_W'(slot);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        timing_q <= 1'b0;
      end else if (fill_owner) begin
        timing_q <= 1'b1;
        gen_q <= u_tags.join_tid_q[slot].gen;
        charge_q <= CHARGE_W'(FILL_END_CYCLES + 1);
        own_q <= 1'b0;
      end else if (timing_q) begin
        if (served || !live) begin
          timing_q <= 1'b0;
        end
        if (!refused && charge_q != '1) begin
          charge_q <= charge_q + 1'b1;
        end
        if (expander_start && expander_tid == own_tid) begin
          own_q <= 1'b1;
        end
      end
    end

    // Lemmas: the work left ahead of a waiting owner, its place, and its own run.
    int unsigned ahead;
    int unsigned run_left;

    always_comb begin
      ahead = 0;
      for (int client = 0; client < NUM_SLOTS; client++) begin
        if (client != slot && ready[client] && is_older(client, slot)) begin
          ahead = ahead + 1;
        end
      end
      run_left = !busy_q ? 0 : dropped_q ? LOAD_CYCLES + 1 - 32'(elapsed_q) :
          EXPANSION_PERIOD - 32'(elapsed_q);
    end

    always_comb begin
      if (rst_n && started_q && timing_q) begin
        if (!own_q) begin
          assert (u_tags.join_q[slot] && u_tags.join_ready_q[slot] && !u_tags.join_write_q[slot] &&
                  u_tags.join_tid_q[slot] == own_tid && slot_live_q[slot] &&
                  slot_gen_q[slot] == gen_q);
          assert (32'(charge_q) + run_left + EXPANSION_PERIOD * ahead + EXPAND_CYCLES <=
                  MASK_RESULT_CYCLES);
        end else begin
          assert (busy_q && !dropped_q && run_tid_q == own_tid);
          assert (32'(charge_q) + EXPAND_CYCLES <= MASK_RESULT_CYCLES + 32'(elapsed_q));
        end
        // mask_result_bound
        assert (!live || 32'(charge_q) <= MASK_RESULT_CYCLES);
      end
    end

    // The highest slot can meet the whole bound, and a higher slot that became ready first can
    // go ahead of the lowest.
    if (slot == NUM_SLOTS - 1) begin : g_reach
      always_comb begin
        if (rst_n && started_q && timing_q) begin
          cover (served && 32'(charge_q) == MASK_RESULT_CYCLES);
        end
      end
    end
    if (slot == 0) begin : g_order
      always_comb begin
        if (rst_n && started_q && timing_q && !own_q) begin
          cover (expander_start && expander_tid.slot != SLOT_W'(slot));
        end
      end
    end
  end

endmodule
