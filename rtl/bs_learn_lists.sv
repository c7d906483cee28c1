// Old and new slot lists of the learner and their ordered merge into the new entry.
module bs_learn_lists
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned SLOTS      = ENTRY_SLOTS,  // reduced only for formal
    parameter int unsigned COUNT_W    = $clog2(SLOTS + 1),
    parameter int unsigned INDEX_W    = $clog2(SLOTS),
    parameter int unsigned SORT_KEY_W = 1 + HIT_COUNT_W + AGE_W + 1 + POSITION_W
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic [3:0]                                   promote_threshold,
    input  logic [3:0]                                   age_limit,
    input  logic [ENTRY_BEATS-2:0]                       capture_select,  // bit 0 for slot beat 1
    input  logic [AXI_DATA_W-1:0]                        capture_data,
    input  logic                                         init,           // pulse before the scan
    input  logic [COUNT_W-1:0]                           init_count,
    input  logic [COL_W-1:0]                             first_column,
    input  logic                                         probe_valid,
    input  logic [INDEX_W-1:0]                           probe_index,
    input  logic                                         probe_h,
    input  logic                                         probe_evidence,
    input  logic                                         found_valid,
    input  logic [POSITION_W-1:0]                        found_position,
    input  logic                                         found_h,
    input  logic                                         found_wrapped,
    output logic [SLOTS-1:0][POSITION_W-1:0]             old_position,
    output logic                                         new_full,
    output logic [COUNT_W-1:0]                           new_count,
    output logic [COUNT_W-1:0]                           alive_count,
    output logic [2*SLOTS-1:0]                           candidate_valid,
    output logic [2*SLOTS-1:0][SORT_KEY_W-1:0]           candidate_key,
    input  logic [2*SLOTS-1:0]                           keep,
    input  logic                                         merge_start,
    output logic                                         merge_busy,
    output defect_slot_t [SLOTS-1:0]                     merged_slot,
    output logic [COUNT_W-1:0]                           merged_count
);

  localparam int unsigned LANE_W = $clog2(Z);
  localparam logic [HIT_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  typedef struct packed {
    logic [POSITION_W-1:0] position;
    logic                  stuck;
    logic                  wrapped;  // column below c0
  } new_slot_t;

  function automatic defect_slot_t slot_of(logic [POSITION_W-1:0] position, logic stuck,
                                           logic [HIT_COUNT_W-1:0] count, logic [AGE_W-1:0] age);
    defect_slot_t result;
    result          = '0;
    result.position = position;
    result.stuck    = stuck;
    result.count    = count;
    result.age      = age;
    return result;
  endfunction

  // OLD LIST
  defect_slot_t [SLOTS-1:0] old_slot_q;
  logic         [SLOTS-1:0] alive_q;
  logic         [SLOTS-1:0] promoted_q;
  logic         [SLOTS-1:0] old_wrapped_q;
  logic        [COUNT_W-1:0] alive_count_q;
  logic        [POSITION_W-1:0]   probed_position;
  logic                           probed_stuck;
  logic       [HIT_COUNT_W-1:0]   probed_count;
  logic             [AGE_W-1:0]   probed_age;
  defect_slot_t                   updated;
  logic                           aged_out;
  logic         [SLOTS-1:0] old_keep_q;
  logic        [COUNT_W-1:0] old_left_q;
  logic                           old_shift;

  // Probe update
  always_comb begin
    probed_position = old_slot_q[probe_index].position;
    probed_stuck = old_slot_q[probe_index].stuck;
    probed_count = old_slot_q[probe_index].count;
    probed_age = old_slot_q[probe_index].age;
    updated = slot_of(probed_position, probed_stuck, probed_count, probed_age);
    aged_out = 1'b0;
    if (probe_evidence) begin
      updated.age = '0;
      if (probe_h == probed_stuck) begin
        updated.count = (probed_count == COUNT_MAX) ? COUNT_MAX : probed_count + 1'b1;
      end else begin
        updated.stuck = probe_h;
        updated.count = HIT_COUNT_W'(1);
      end
    end else if (probed_count < promote_threshold) begin
      updated.age = (probed_age == AGE_MAX) ? AGE_MAX : probed_age + 1'b1;
      aged_out = updated.age >= age_limit;
    end
  end

  slot_beat_t capture_slots;

  assign capture_slots = capture_data;

  always_ff @(posedge clk) begin
    if (capture_select != '0) begin
      for (int beat = 0; beat < ENTRY_BEATS - 1; beat++) begin
        if (capture_select[beat]) begin
          for (int lane = 0; lane < SLOTS_PER_BEAT; lane++) begin
            if (SLOTS_PER_BEAT * beat + lane < SLOTS) begin
              old_slot_q[SLOTS_PER_BEAT*beat+lane] <= capture_slots[lane];
            end
          end
        end
      end
    end else if (probe_valid) begin
      old_slot_q[probe_index] <= updated;
    end else if (old_shift) begin
      for (int index = 0; index < SLOTS - 1; index++) begin
        old_slot_q[index] <= old_slot_q[index+1];
      end
      old_slot_q[SLOTS-1] <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      for (int index = 0; index < SLOTS; index++) begin
        alive_q[index] <= index < 32'(init_count);
      end
      alive_count_q <= init_count;
    end else if (probe_valid) begin
      alive_q[probe_index]    <= !aged_out;
      promoted_q[probe_index] <= updated.count >= promote_threshold;
      alive_count_q           <= alive_count_q - COUNT_W'(aged_out);
    end
  end

  // Scan order of the old slots is fixed once the header and slots are in, so it is registered at
  // init and kept off the search's bit select.
  always_ff @(posedge clk) begin
    if (init) begin
      for (int index = 0; index < SLOTS; index++) begin
        old_wrapped_q[index] <= old_slot_q[index].position[LANE_W+:COL_W] < first_column;
      end
    end
  end

  for (genvar index = 0; index < SLOTS; index++) begin : g_old_position
    assign old_position[index] = old_slot_q[index].position;
  end

  assign alive_count = alive_count_q;

  // NEW LIST
  // The scan finds positions from c0 upward and then wraps to column 0, so a wrapped position goes
  // in front of every unwrapped one and the list stays ascending.
  new_slot_t [SLOTS-1:0] new_slot_q;
  logic     [COUNT_W-1:0] new_count_q;
  logic     [COUNT_W-1:0] wrapped_count_q;
  logic     [COUNT_W-1:0] insert_at;
  logic                        insert;
  logic      [SLOTS-1:0] new_keep_q;
  logic     [COUNT_W-1:0] new_left_q;
  logic                        new_shift;

  assign new_full = 32'(new_count_q) >= SLOTS;
  assign insert = found_valid && !new_full;
  assign insert_at = found_wrapped ? wrapped_count_q : new_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      new_count_q     <= '0;
      wrapped_count_q <= '0;
    end else if (insert) begin
      new_count_q     <= new_count_q + 1'b1;
      wrapped_count_q <= wrapped_count_q + COUNT_W'(found_wrapped);
    end
  end

  always_ff @(posedge clk) begin
    if (insert) begin
      if (insert_at == '0) begin
        new_slot_q[0] <= '{position: found_position, stuck: found_h, wrapped: found_wrapped};
      end
      for (int index = 1; index < SLOTS; index++) begin
        if (index == 32'(insert_at)) begin
          new_slot_q[index] <= '{
              position: found_position,
              stuck: found_h,
              wrapped: found_wrapped
          };
        end else if (index > 32'(insert_at)) begin
          new_slot_q[index] <= new_slot_q[index-1];
        end
      end
    end else if (new_shift) begin
      for (int index = 0; index < SLOTS - 1; index++) begin
        new_slot_q[index] <= new_slot_q[index+1];
      end
      new_slot_q[SLOTS-1] <= '0;
    end
  end

  assign new_count = new_count_q;

  // CANDIDATE KEYS
  // Higher keys win: promoted, then count, then lower age, then earlier in scan order from c0.
  logic new_promoted;

  assign new_promoted = promote_threshold <= 4'd1;

  always_comb begin
    for (int index = 0; index < SLOTS; index++) begin
      candidate_valid[index] = alive_q[index];
      candidate_key[index] = {
        promoted_q[index],
        old_slot_q[index].count,
        ~old_slot_q[index].age,
        ~old_wrapped_q[index],
        ~old_slot_q[index].position
      };
      candidate_valid[SLOTS+index] = index < 32'(new_count_q);
      candidate_key[SLOTS+index] = {
        new_promoted, HIT_COUNT_W'(1), ~AGE_W'(0), ~new_slot_q[index].wrapped, ~new_slot_q[index].position
      };
    end
  end

  // MERGE
  // Both lists are ascending and disjoint. Every cycle drops an unkept head or moves the lower
  // kept head to the merged list.
  logic                            merge_active_q;
  defect_slot_t [SLOTS-1:0]  merged_slot_q;
  logic         [COUNT_W-1:0] merged_count_q;
  logic                            old_ready;
  logic                            new_ready;
  logic                            old_drop;
  logic                            new_drop;
  logic                            take_old;
  logic                            take_new;
  defect_slot_t                    taken_slot;
  logic                            old_lower_q;  // old head below new head

  assign old_ready = merge_active_q && old_left_q != '0;
  assign new_ready = merge_active_q && new_left_q != '0;
  assign old_drop = old_ready && !old_keep_q[0];
  assign new_drop = new_ready && !new_keep_q[0];
  assign take_old = !old_drop && !new_drop && old_ready && (!new_ready || old_lower_q);
  assign take_new = !old_drop && !new_drop && new_ready && !take_old;
  assign old_shift = old_drop || take_old;
  assign new_shift = new_drop || take_new;
  assign taken_slot = take_old ? slot_of(old_slot_q[0].position, old_slot_q[0].stuck,
      old_slot_q[0].count, old_slot_q[0].age) :
      slot_of(new_slot_q[0].position, new_slot_q[0].stuck, HIT_COUNT_W'(1), '0);

  // HEAD ORDER
  // The order of every pair of heads the next cycle can hold is found ahead, so the shift decision
  // does not wait on a 16-bit compare before it fans out to both lists.
  logic [1:0][1:0] head_lower;  // [old shifted][new shifted]

  always_comb begin
    for (int old_step = 0; old_step < 2; old_step++) begin
      for (int new_step = 0; new_step < 2; new_step++) begin
        head_lower[old_step][new_step] =
            old_slot_q[old_step].position < new_slot_q[new_step].position;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (merge_start) begin
      old_lower_q <= head_lower[0][0];
    end else begin
      old_lower_q <= head_lower[old_shift][new_shift];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_active_q <= 1'b0;
    end else if (merge_start) begin
      merge_active_q <= 1'b1;
    end else if (!old_ready && !new_ready) begin
      merge_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_start) begin
      old_keep_q <= keep[SLOTS-1:0];
      new_keep_q <= keep[2*SLOTS-1:SLOTS];
      old_left_q <= init_count;
      new_left_q <= new_count_q;
    end else begin
      if (old_shift) begin
        old_keep_q <= old_keep_q >> 1;
        old_left_q <= old_left_q - 1'b1;
      end
      if (new_shift) begin
        new_keep_q <= new_keep_q >> 1;
        new_left_q <= new_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (merge_start) begin
      merged_slot_q  <= '0;
      merged_count_q <= '0;
    end else if (take_old || take_new) begin
      merged_slot_q[merged_count_q[INDEX_W-1:0]] <= taken_slot;
      merged_count_q <= merged_count_q + 1'b1;
    end
  end

  assign merge_busy = merge_active_q;
  assign merged_slot = merged_slot_q;
  assign merged_count = merged_count_q;

endmodule
