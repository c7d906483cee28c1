// Defect lookups of the scheduler and their outcomes.
interface bs_defect_if;
  import bs_pkg::*;
  import bs_defect_pkg::*;

  // LOOKUP
  logic                            lookup_valid;
  logic                            lookup_ready;
  key_t                            lookup_key;
  logic                            lookup_prefetch;  // fill the cache only, no result
  tid_t                            lookup_tid;

  // RESULT
  logic                            result_valid;  // one cycle, never held off
  tid_t                            result_tid;
  mask_outcome_e                   result_outcome;

  // LIVE LOOKUPS
  // A slot whose bit is set waits for the result of the lookup tagged with its generation. The M
  // plane of a slot is written only while its lookup is live.
  logic [NUM_SLOTS-1:0]            slot_live;
  logic [NUM_SLOTS-1:0][GEN_W-1:0] slot_gen;

  modport scheduler(
      output lookup_valid,
      output lookup_key,
      output lookup_prefetch,
      output lookup_tid,
      input lookup_ready,
      input result_valid,
      input result_tid,
      input result_outcome,
      output slot_live,
      output slot_gen
  );
  modport cache(
      input lookup_valid,
      input lookup_key,
      input lookup_prefetch,
      input lookup_tid,
      output lookup_ready,
      output result_valid,
      output result_tid,
      output result_outcome,
      input slot_live,
      input slot_gen
  );
endinterface
