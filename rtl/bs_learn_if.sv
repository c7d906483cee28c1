// Entry access of the stuck-cell learner through the defect-map cache.
interface bs_learn_if;
  import bs_pkg::*;
  import bs_defect_pkg::*;

  // LOOKUP
  // The line is pinned from the accepted lookup until the commit's write response or the abandon.
  logic                        lookup_valid;
  logic                        lookup_ready;
  key_t                        lookup_key;
  logic                        lookup_again;  // second fetch after a corrupt answer

  // ANSWER
  logic                        answer_valid;  // one cycle, never held off
  entry_outcome_e              answer_outcome;
  logic                        beat_valid;  // beats 0 to 16 of a present entry, after the answer
  logic [BEAT_INDEX_W-1:0]     beat_index;
  logic [AXI_DATA_W-1:0]       beat_data;

  // COMMIT
  logic                        commit_valid;  // beats 0 to 16 in order, CRC-16 filled in
  logic                        commit_ready;
  logic [AXI_DATA_W-1:0]       commit_data;
  logic                        commit_last;
  logic                        commit_done;  // one cycle, at the write response
  logic                        commit_error;  // the write response was not OKAY

  // ABANDON
  logic                        abandon;  // one cycle, releases the pin, nothing written

  modport learner(
      output lookup_valid,
      output lookup_key,
      output lookup_again,
      input lookup_ready,
      input answer_valid,
      input answer_outcome,
      input beat_valid,
      input beat_index,
      input beat_data,
      output commit_valid,
      output commit_data,
      output commit_last,
      input commit_ready,
      input commit_done,
      input commit_error,
      output abandon
  );
  modport cache(
      input lookup_valid,
      input lookup_key,
      input lookup_again,
      output lookup_ready,
      output answer_valid,
      output answer_outcome,
      output beat_valid,
      output beat_index,
      output beat_data,
      input commit_valid,
      input commit_data,
      input commit_last,
      output commit_ready,
      output commit_done,
      output commit_error,
      input abandon
  );
endinterface
