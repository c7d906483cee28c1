// Handshake, line-state and mask rules of the defect-map cache.
module bs_defect_cache_checker
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned NUM_LINES   = CACHE_WAYS * CACHE_SETS,
    parameter int unsigned NUM_CLIENTS = NUM_SLOTS + 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    // DRAM port
    input logic                                     arvalid,
    input logic                                     arready,
    input logic [            AXI_ID_W-1:0]          arid,
    input logic [          AXI_ADDR_W-1:0]          araddr,
    input logic [                     7:0]          arlen,
    input logic [                     2:0]          arsize,
    input logic [                     1:0]          arburst,
    input logic [                     3:0]          arcache,
    input logic [                     2:0]          arprot,
    input logic                                     rvalid,
    input logic                                     rready,
    input logic [            AXI_ID_W-1:0]          rid,
    input logic [          AXI_DATA_W-1:0]          rdata,
    input logic [                     1:0]          rresp,
    input logic                                     rlast,
    input logic                                     awvalid,
    input logic                                     awready,
    input logic [            AXI_ID_W-1:0]          awid,
    input logic [          AXI_ADDR_W-1:0]          awaddr,
    input logic [                     7:0]          awlen,
    input logic [                     2:0]          awsize,
    input logic [                     1:0]          awburst,
    input logic [                     3:0]          awcache,
    input logic [                     2:0]          awprot,
    input logic                                     wvalid,
    input logic                                     wready,
    input logic [          AXI_DATA_W-1:0]          wdata,
    input logic [          AXI_STRB_W-1:0]          wstrb,
    input logic                                     wlast,
    input logic                                     bvalid,
    input logic                                     bready,
    input logic [            AXI_ID_W-1:0]          bid,
    input logic [                     1:0]          bresp,
    // scheduler lookups
    input logic                                     lookup_valid,
    input logic                                     lookup_ready,
    input key_t                                     lookup_key,
    input logic                                     lookup_prefetch,
    input tid_t                                     lookup_tid,
    input logic                                     result_valid,
    input tid_t                                     result_tid,
    input mask_outcome_e                            result_outcome,
    input logic [           NUM_SLOTS-1:0]          slot_live,
    input logic [NUM_SLOTS-1:0][GEN_W-1:0]          slot_gen,
    // learner port
    input logic                                     learn_lookup_valid,
    input logic                                     learn_lookup_ready,
    input key_t                                     learn_lookup_key,
    input logic                                     learn_lookup_again,
    input logic                                     answer_valid,
    input entry_outcome_e                           answer_outcome,
    input logic                                     beat_valid,
    input logic [        BEAT_INDEX_W-1:0]          beat_index,
    input logic                                     commit_valid,
    input logic                                     commit_ready,
    input logic [          AXI_DATA_W-1:0]          commit_data,
    input logic                                     commit_last,
    input logic                                     commit_done,
    input logic                                     commit_error,
    input logic                                     abandon,
    // M plane
    input logic                                     mask_en,
    input logic                                     mask_we,
    input logic [              SLOT_W-1:0]          mask_slot,
    input logic [               COL_W-1:0]          mask_addr,
    input logic                                     expander_start,
    input logic                                     expander_bad,
    input logic [              LINE_W-1:0]          expander_line,
    input logic                                     commit_busy,
    input tid_t                                     expander_tid,     // lookup being expanded
    input logic                                     expander_stale,
    input tid_t                                     start_tid,        // lookup the start takes
    input logic                                     expander_read,    // line read requested
    input logic                                     expander_granted,
    // line state, miss-status registers and pins
    input logic [           NUM_LINES-1:0][1:0]     line_state,
    input logic [           NUM_LINES-1:0][LINE_TAG_W-1:0] line_tag,
    input logic [           NUM_MSHRS-1:0]          mshr_valid,
    input entry_addr_t [    NUM_MSHRS-1:0]          mshr_addr,
    input logic                                     fill_done,
    input logic                                     fill_done_bad,
    input logic                                     fill_done_corrupt,
    input logic                                     fill_rebuild,     // the fill leaves a rebuild line
    input logic [              MSHR_W-1:0]          fill_done_mshr,
    input logic [              LINE_W-1:0]          fill_done_line,
    input logic                                     expander_pin,
    input logic [              LINE_W-1:0]          expander_pin_line,
    input logic                                     answer_pin,
    input logic [              LINE_W-1:0]          answer_pin_line,
    input logic                                     answer_start,
    input logic                                     answer_bad,
    input logic [              LINE_W-1:0]          answer_line,
    input logic                                     alloc_valid,
    input logic [              LINE_W-1:0]          alloc_line,
    input logic                                     alloc_refill,     // re-read of the held line
    input logic                                     hold,
    input logic [              LINE_W-1:0]          hold_line,
    input entry_addr_t                              hold_addr,
    // lookups waiting for a fill or a write-back
    input logic [         NUM_CLIENTS-1:0]          join_valid,
    input logic [         NUM_CLIENTS-1:0]          join_write,
    input logic [         NUM_CLIENTS-1:0]          join_ready,
    input logic [         NUM_CLIENTS-1:0]          join_bad,
    input logic [         NUM_CLIENTS-1:0][MSHR_W-1:0] join_mshr,
    input logic [         NUM_CLIENTS-1:0][LINE_W-1:0] join_line,
    input logic [         NUM_CLIENTS-1:0]          write_owner       // live write-back owner
);

  // Rules that span cycles take reset from the sampled values as well as from disable iff, which
  // sees the current value. On the last edge of a reset the sampled rst_n is low while a release in
  // the same time step has already raised the current one, so an attempt there is not disabled. The
  // sampled rst_n in the antecedent keeps such an edge from starting an attempt, and in the
  // consequent it excuses a drop or a change at the first edge of a reset. A rule that compares
  // with the previous cycle also needs that cycle out of reset.

  // RESET
  no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid && !rready && !bready)
  else $error("DRAM port active while reset is low");

  no_lookup_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !lookup_ready && !learn_lookup_ready && !result_valid && !answer_valid && !beat_valid &&
      !commit_ready && !commit_done && !mask_en)
  else $error("cache port active while reset is low");

  // AXI HANDSHAKES
  logic [AXI_ID_W+AXI_ADDR_W+19:0] ar_payload;
  logic [AXI_ID_W+AXI_ADDR_W+19:0] aw_payload;
  logic [AXI_DATA_W+AXI_STRB_W:0]  w_payload;
  logic [AXI_ID_W+AXI_DATA_W+2:0]  r_payload;
  logic [AXI_ID_W+1:0]             b_payload;

  assign ar_payload = {arid, araddr, arlen, arsize, arburst, arcache, arprot};
  assign aw_payload = {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
  assign w_payload = {wdata, wstrb, wlast};
  assign r_payload = {rid, rdata, rresp, rlast};
  assign b_payload = {bid, bresp};

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && arvalid && !arready |=> !rst_n || (arvalid && $stable(
      ar_payload
  )))
  else $error("AR dropped or changed before ready");

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && awvalid && !awready |=> !rst_n || (awvalid && $stable(
      aw_payload
  )))
  else $error("AW dropped or changed before ready");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wvalid && !wready |=> !rst_n || (wvalid && $stable(
      w_payload
  )))
  else $error("W dropped or changed before ready");

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rvalid && !rready |=> !rst_n || (rvalid && $stable(
      r_payload
  )))
  else $error("R dropped or changed before ready");

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bvalid && !bready |=> !rst_n || (bvalid && $stable(
      b_payload
  )))
  else $error("B dropped or changed before ready");

  ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arlen == 8'(ENTRY_BEATS - 1) && arsize == AXI_SIZE_16 &&
      arburst == AXI_BURST_INCR && arcache == AXI_CACHE_MODIFIABLE && arprot == '0 &&
      araddr[ENTRY_STRIDE_LOG2-1:0] == '0)
  else $error("AR fields");

  aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == '0 && awlen == 8'(ENTRY_BEATS - 1) && awsize == AXI_SIZE_16 &&
      awburst == AXI_BURST_INCR && awcache == AXI_CACHE_MODIFIABLE && awprot == '0 &&
      awaddr[ENTRY_STRIDE_LOG2-1:0] == '0)
  else $error("AW fields");

  w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1)
  else $error("partial write strobe");

  // IDS IN FLIGHT
  // A read is in flight from its AR handshake until its last R beat.
  logic [NUM_MSHRS-1:0] read_in_flight_q;
  logic                 write_in_flight_q;
  logic [4:0]           write_beats_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_in_flight_q  <= '0;
      write_in_flight_q <= 1'b0;
      write_beats_q     <= '0;
    end else begin
      if (rvalid && rready && rlast) begin
        read_in_flight_q[rid] <= 1'b0;
      end
      if (arvalid && arready) begin
        read_in_flight_q[arid] <= 1'b1;
      end
      if (awvalid && awready) begin
        write_in_flight_q <= 1'b1;
      end
      if (bvalid && bready) begin
        write_in_flight_q <= 1'b0;
      end
      if (wvalid && wready) begin
        write_beats_q <= wlast ? '0 : write_beats_q + 1'b1;
      end
    end
  end

  read_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !read_in_flight_q[arid])
  else $error("ARID %0d reused while its read is in flight", arid);

  one_write :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !write_in_flight_q)
  else $error("second write while one is outstanding");

  w_last_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid |-> wlast == (write_beats_q == 5'(ENTRY_BEATS - 1)))
  else $error("WLAST not on beat 16");

  // SCHEDULER LOOKUPS
  // A prefetch that the address stage cannot take in its cycle is dropped by the scheduler.
  lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lookup_valid && !lookup_ready && !lookup_prefetch |=> !rst_n ||
      (lookup_valid && $stable(
      {lookup_key, lookup_prefetch, lookup_tid}
  )))
  else $error("lookup dropped or changed before ready");

  // A slot has at most one live lookup. Its result comes while the slot is live, and once the slot
  // is not live the lookup is dropped with no result.
  logic [NUM_SLOTS-1:0]            outstanding_q;
  logic [NUM_SLOTS-1:0][GEN_W-1:0] outstanding_gen_q;
  logic                            take_lookup;

  assign take_lookup = lookup_valid && lookup_ready && !lookup_prefetch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q & slot_live;
      if (result_valid) begin
        outstanding_q[result_tid.slot] <= 1'b0;
      end
      if (take_lookup) begin
        outstanding_q[lookup_tid.slot] <= 1'b1;
        outstanding_gen_q[lookup_tid.slot] <= lookup_tid.gen;
      end
    end
  end

  one_lookup_a_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_lookup |-> 32'(lookup_tid.slot) < NUM_SLOTS && !outstanding_q[lookup_tid.slot])
  else $error("second lookup of slot %0d before its result", lookup_tid.slot);

  result_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> 32'(result_tid.slot) < NUM_SLOTS && outstanding_q[result_tid.slot] &&
      outstanding_gen_q[result_tid.slot] == result_tid.gen)
  else $error("result %0d/%0d with no such lookup outstanding", result_tid.slot, result_tid.gen);

  result_only_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> slot_live[result_tid.slot] && slot_gen[result_tid.slot] == result_tid.gen)
  else $error("result %0d/%0d for a stale lookup", result_tid.slot, result_tid.gen);

  result_outcome_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result_outcome inside {MASK_NONE, MASK_BUILT, MASK_BAD})
  else $error("result outcome out of range");

  // LEARNER PORT
  // One learner transaction at a time: lookup, answer, beats, then a commit or an abandon.
  logic       learn_wait_answer_q;
  logic       learn_beats_q;
  logic [4:0] learn_next_beat_q;
  logic       learn_commit_end_q;  // commit beats done, waiting for the response

  learn_lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && learn_lookup_valid && !learn_lookup_ready |=> !rst_n ||
      (learn_lookup_valid && $stable(
      learn_lookup_key
  )))
  else $error("learner lookup dropped or changed before ready");

  commit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && commit_valid && !commit_ready |=> !rst_n ||
      (commit_valid && $stable(
      {commit_data, commit_last}
  )))
  else $error("commit beat dropped or changed before ready");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      learn_wait_answer_q <= 1'b0;
      learn_beats_q <= 1'b0;
      learn_next_beat_q <= '0;
      learn_commit_end_q <= 1'b0;
    end else begin
      if (learn_lookup_valid && learn_lookup_ready) begin
        learn_wait_answer_q <= 1'b1;
      end
      if (answer_valid) begin
        learn_wait_answer_q <= 1'b0;
        learn_beats_q <= answer_outcome == ENTRY_PRESENT;
        learn_next_beat_q <= '0;
      end
      if (beat_valid) begin
        learn_next_beat_q <= learn_next_beat_q + 1'b1;
        if (learn_next_beat_q == 5'(ENTRY_BEATS - 1)) begin
          learn_beats_q <= 1'b0;
        end
      end
      if (commit_valid && commit_ready && commit_last) begin
        learn_commit_end_q <= 1'b1;
      end
      if (commit_done) begin
        learn_commit_end_q <= 1'b0;
      end
    end
  end

  answer_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |-> learn_wait_answer_q)
  else $error("answer with no learner lookup");

  beats_after_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> learn_beats_q && beat_index == learn_next_beat_q)
  else $error("entry beat %0d out of order or without a present answer", beat_index);

  commit_only_held :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ready |-> hold)
  else $error("commit taken without a held line");

  done_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> learn_commit_end_q)
  else $error("commit_done before the last commit beat");

  abandon_not_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) abandon |-> !learn_commit_end_q)
  else $error("abandon after the commit beats");

  // LEARNER ANSWER AFTER ITS FILL
  // The learner's answer is timed from the R handshake of the last beat of the fill it waits on,
  // also when it joined that fill after the beat. The answer stream serves only the learner, so
  // nothing queues ahead of it.
  localparam int unsigned LEARN_ANSWER_CYCLES = 9;
  localparam int unsigned CLIENT_LEARN = NUM_SLOTS;

  logic [NUM_MSHRS-1:0]      burst_done_q;  // last beat taken, fill not yet ended
  logic [NUM_MSHRS-1:0][4:0] burst_beats_q;  // beats taken, the 17th is the last whatever RLAST says
  logic [NUM_MSHRS-1:0][3:0] burst_age_q;  // cycles since that beat, saturating
  logic                      learn_timed_q;
  logic [3:0]                learn_age_q;
  logic                      learn_on_fill;
  logic [MSHR_W-1:0]         learn_mshr;
  logic                      learn_timed;
  logic [3:0]                learn_age;

  assign learn_mshr = join_mshr[CLIENT_LEARN];
  assign learn_on_fill = join_valid[CLIENT_LEARN] && !join_write[CLIENT_LEARN] &&
      !join_ready[CLIENT_LEARN];
  assign learn_timed = (learn_on_fill && burst_done_q[learn_mshr]) || learn_timed_q;
  assign learn_age = learn_on_fill && burst_done_q[learn_mshr] ? burst_age_q[learn_mshr] :
      learn_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_done_q  <= '0;
      burst_beats_q <= '0;
      learn_timed_q <= 1'b0;
    end else begin
      for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        if (burst_age_q[mshr] != '1) begin
          burst_age_q[mshr] <= burst_age_q[mshr] + 1'b1;
        end
      end
      if (arvalid && arready && 32'(arid) < NUM_MSHRS) begin
        burst_beats_q[MSHR_W'(arid)] <= '0;
      end
      if (rvalid && rready && 32'(rid) < NUM_MSHRS) begin
        burst_beats_q[MSHR_W'(rid)] <= burst_beats_q[MSHR_W'(rid)] + 1'b1;
        if (32'(burst_beats_q[MSHR_W'(rid)]) == ENTRY_BEATS - 1) begin
          burst_done_q[MSHR_W'(rid)] <= 1'b1;
          burst_age_q[MSHR_W'(rid)]  <= 4'd1;
        end
      end
      if (fill_done) begin
        burst_done_q[fill_done_mshr] <= 1'b0;
      end
      learn_timed_q <= learn_wait_answer_q && !answer_valid && learn_timed;
      learn_age_q   <= learn_age == '1 ? learn_age : learn_age + 1'b1;
    end
  end

  learn_answer_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      learn_wait_answer_q && learn_timed && 32'(learn_age) >= LEARN_ANSWER_CYCLES |-> answer_valid)
  else $error("learner answer %0d cycles after the last beat of its fill", learn_age);

  // MISS-STATUS REGISTERS AND LINES
  localparam logic [1:0] LINE_FILLING = 2'd1;
  localparam logic [1:0] LINE_VALID = 2'd2;
  localparam logic [1:0] LINE_REBUILD = 2'd3;

  logic [NUM_LINES-1:0] line_valid;
  logic [NUM_LINES-1:0] line_filling;
  logic [NUM_LINES-1:0] line_rebuild;

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      line_valid[line]   = line_state[line] == LINE_VALID;
      line_filling[line] = line_state[line] == LINE_FILLING;
      line_rebuild[line] = line_state[line] == LINE_REBUILD;
    end
  end

  for (genvar first = 0; first < NUM_MSHRS; first++) begin : g_mshr
    for (genvar second = first + 1; second < NUM_MSHRS; second++) begin : g_other
      mshr_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          mshr_valid[first] && mshr_valid[second] |-> mshr_addr[first] != mshr_addr[second])
      else $error("address in registers %0d and %0d", first, second);
    end
  end

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    entry_addr_t line_addr;

    assign line_addr = {line_tag[line], line[LINE_W-1:WAY_W]};

    for (genvar other = line + 1; other < NUM_LINES; other++) begin : g_other
      if (other[LINE_W-1:WAY_W] == line[LINE_W-1:WAY_W]) begin : g_same_set
        line_unique :
        assert property (@(posedge clk) disable iff (!rst_n)
            line_state[line] != '0 && line_state[other] != '0 |-> line_tag[line] != line_tag[other])
        else $error("address in lines %0d and %0d", line, other);
      end
    end

    for (genvar mshr = 0; mshr < NUM_MSHRS; mshr++) begin : g_mshr
      line_not_in_flight :
      assert property (@(posedge clk) disable iff (!rst_n)
          (line_valid[line] || line_rebuild[line]) && mshr_valid[mshr] |->
          line_addr != mshr_addr[mshr])
      else $error("address of valid line %0d also in register %0d", line, mshr);
    end
  end

  // REBUILD LINE
  // A rebuild line comes only from a fill whose every beat was OKAY and whose entry failed its
  // checks, while the learner's second fetch waited on it. It is never read for a mask or an
  // answer, never replaced and never abandoned, and it leaves only at the write response.
  localparam int unsigned LEARN_CLIENT = NUM_SLOTS;

  logic [NUM_MSHRS-1:0] error_beat_q;  // a beat of the register's burst was not OKAY
  logic                 learn_again_q;  // the learner's lookup in the cache is a second fetch

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_beat_q  <= '0;
      learn_again_q <= 1'b0;
    end else begin
      if (arvalid && arready && 32'(arid) < NUM_MSHRS) begin
        error_beat_q[MSHR_W'(arid)] <= 1'b0;
      end
      if (rvalid && rready && rresp != AXI_RESP_OKAY && 32'(rid) < NUM_MSHRS) begin
        error_beat_q[MSHR_W'(rid)] <= 1'b1;
      end
      if (learn_lookup_valid && learn_lookup_ready) begin
        learn_again_q <= learn_lookup_again;
      end
    end
  end

  corrupt_only_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_done && fill_done_corrupt |-> fill_done_bad && !error_beat_q[fill_done_mshr])
  else $error("fill of register %0d reported corrupt after an error beat", fill_done_mshr);

  rebuild_after_second_corrupt :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_rebuild |-> fill_done && fill_done_corrupt && learn_again_q &&
      join_valid[LEARN_CLIENT] && !join_write[LEARN_CLIENT] && !join_ready[LEARN_CLIENT] &&
      join_mshr[LEARN_CLIENT] == fill_done_mshr)
  else $error("rebuild line without a corrupt second fetch of the learner");

  rebuild_from_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_done && fill_done_corrupt && learn_again_q && join_valid[LEARN_CLIENT] &&
      !join_write[LEARN_CLIENT] && !join_ready[LEARN_CLIENT] &&
      join_mshr[LEARN_CLIENT] == fill_done_mshr |-> fill_rebuild)
  else $error("corrupt second fetch of the learner left no rebuild line");

  // An OKAY response to the rebuild makes its line valid in the cycle it arrives, so a lookup
  // decided in that cycle may start on the line while its state still reads rebuild.
  expander_not_corrupt :
  assert property (@(posedge clk) disable iff (!rst_n)
      expander_start && !expander_bad |->
      (!line_rebuild[expander_line] ||
       (hold && commit_done && !commit_error && hold_line == expander_line)) &&
      !(fill_done && fill_done_bad && fill_done_line == expander_line))
  else $error("expander started on the corrupt line %0d", expander_line);

  answer_not_corrupt :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_start && !answer_bad |-> !line_rebuild[answer_line] &&
      !(fill_done && fill_done_bad && fill_done_line == answer_line))
  else $error("answer stream started on the corrupt line %0d", answer_line);

  rebuild_not_abandoned :
  assert property (@(posedge clk) disable iff (!rst_n) abandon && hold |-> !line_rebuild[hold_line])
  else $error("rebuild line %0d abandoned", hold_line);

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_rebuild
    rebuild_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        line_rebuild[line] && hold |-> hold_line == LINE_W'(line))
    else $error("rebuild line %0d while the learner holds line %0d", line, hold_line);

    rebuild_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && line_rebuild[line] && !(commit_done && hold_line == LINE_W'(line)) |=>
        !rst_n || line_rebuild[line])
    else $error("rebuild line %0d left before its write response", line);
  end

  // A replaced line is not filling, unless its fill ends in this cycle, and no reader holds it.
  // The learner's line and the lines of waiting owners are checked below.
  pinned_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_refill |->
      (!line_filling[alloc_line] || (fill_done && fill_done_line == alloc_line)) &&
      !line_rebuild[alloc_line] &&
      !(expander_pin && expander_pin_line == alloc_line) &&
      !(answer_pin && answer_pin_line == alloc_line))
  else $error("pinned line %0d replaced", alloc_line);

  // The learner's pin ends in the cycle of its write response or its abandon, but the hold bit
  // falls a cycle later.
  held_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_refill && hold && !commit_done && !abandon |-> alloc_line != hold_line)
  else $error("the learner's line replaced");

  // WRITE-BACK OWNERS
  // Checked on the owner records rather than on the pin vector, which is what they protect.
  refill_of_held_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_refill |-> alloc_valid && commit_done && commit_error && alloc_line == hold_line)
  else $error("re-read of line %0d outside a failed write-back", alloc_line);

  // The tag stage matches a re-read against the held address as it stood a cycle earlier.
  refill_address_settled :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && alloc_refill |-> $past(
      rst_n
  ) && $stable(
      hold_addr
  ))
  else $error("held address changed in the cycle before its re-read");

  error_response_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid && bready && bresp != AXI_RESP_OKAY |-> !(&mshr_valid))
  else $error("error response taken with every register busy");

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client
    entry_addr_t owner_addr;

    assign owner_addr = {line_tag[join_line[client]], join_line[client][LINE_W-1:WAY_W]};

    owner_line_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid && !alloc_refill && join_valid[client] && !join_bad[client] &&
        (join_ready[client] || join_write[client]) |-> alloc_line != join_line[client])
    else $error("line %0d replaced before its owner %0d was served", alloc_line, client);

    fill_owner_line_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid && !alloc_refill && join_valid[client] && !join_ready[client] &&
        !join_write[client] && fill_done && !fill_done_bad && join_mshr[client] == fill_done_mshr
        |-> alloc_line != fill_done_line)
    else $error("line %0d replaced as the fill of its owner %0d ended", alloc_line, client);

    failed_owner_reread :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && commit_done && commit_error && write_owner[client] |=> !rst_n ||
        (join_valid[client] && !join_write[client] && !join_ready[client] &&
        mshr_valid[join_mshr[client]] && mshr_addr[join_mshr[client]] == owner_addr &&
        line_filling[join_line[client]]))
    else $error("owner %0d of a failed write-back not moved to a re-read", client);

    commit_after_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_valid && commit_ready && !commit_busy && join_valid[client] &&
        join_ready[client] && !join_bad[client] |-> join_line[client] != hold_line)
    else $error("commit of line %0d before its owner %0d was served", hold_line, client);
  end

  no_read_under_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      expander_start && !expander_bad && hold && commit_busy && !commit_done |->
      expander_line != hold_line)
  else $error("expander started on line %0d while it is committed", expander_line);

  // M PLANE
  // Every expansion writes columns 0 to 143 in order, and only while its lookup is live.
  logic [COL_W:0] mask_writes_q;

  always_ff @(posedge clk) begin
    if (!rst_n || expander_start) begin
      mask_writes_q <= '0;
    end else if (mask_en) begin
      mask_writes_q <= mask_writes_q + 1'b1;
    end
  end

  mask_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_en |-> slot_live[mask_slot] && slot_gen[mask_slot] == expander_tid.gen &&
      mask_slot == expander_tid.slot && mask_we)
  else $error("M plane of slot %0d written while its lookup is not live", mask_slot);

  mask_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_en |-> COL_W'(mask_writes_q) == mask_addr && mask_writes_q < (COL_W + 1)'(NUM_COLS))
  else $error("M column %0d written as word %0d", mask_addr, mask_writes_q);

  mask_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_outcome == MASK_BUILT && !expander_stale |->
      mask_writes_q == (COL_W + 1)'(NUM_COLS))
  else $error("MASK_BUILT after %0d M words", mask_writes_q);

  // MASK RESULT BOUND
  // A live fill owner gets its result within the bound, counted from the R handshake of the
  // fill's last beat. A cycle in which the expander's line read is refused is not counted.
  localparam int MASK_RESULT_CYCLES = 717;
  localparam int FILL_END_CYCLES = 4;

  logic [NUM_CLIENTS-1:0] owner_ready;  // a waiting lookup's transaction ends
  logic                   read_refused;

  assign read_refused = expander_read && !expander_granted;

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      owner_ready[client] = join_valid[client] && !join_ready[client] &&
          ((!join_write[client] && fill_done && join_mshr[client] == fill_done_mshr) ||
           (join_write[client] && commit_done && !commit_error));
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_mask_bound
    logic             timing_q;
    logic [GEN_W-1:0] gen_q;
    int               charged_q;
    logic             fill_owner;
    logic             served;

    assign fill_owner = owner_ready[slot] && !join_write[slot] && slot_live[slot];
    assign served = result_valid && result_tid.slot == SLOT_W'(slot);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        timing_q <= 1'b0;
      end else if (fill_owner) begin
        timing_q <= 1'b1;
        gen_q <= slot_gen[slot];
        charged_q <= FILL_END_CYCLES + 1;
      end else if (timing_q) begin
        if (served || !slot_live[slot] || slot_gen[slot] != gen_q) begin
          timing_q <= 1'b0;
        end
        if (!read_refused) begin
          charged_q <= charged_q + 1;
        end
      end
    end

    mask_result_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        timing_q && slot_live[slot] && slot_gen[slot] == gen_q |-> charged_q <= MASK_RESULT_CYCLES)
    else $error("slot %0d waits %0d cycles for its mask result", slot, charged_q);
  end

endmodule
