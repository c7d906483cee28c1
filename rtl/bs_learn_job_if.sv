// Learner runs requested by the scheduler.
interface bs_learn_job_if;
  import bs_pkg::*;

  // START
  logic              start_valid;
  logic              start_ready;
  logic [SLOT_W-1:0] start_slot;
  key_t              start_key;
  page_type_e        start_page_type;
  read_mode_e        start_mode;  // mode of the slot's latest read

  // DONE
  logic              done_valid;  // one cycle, never held off
  logic [SLOT_W-1:0] done_slot;
  logic              done_learned;  // entry written back with an OKAY response

  modport scheduler(
      output start_valid,
      output start_slot,
      output start_key,
      output start_page_type,
      output start_mode,
      input start_ready,
      input done_valid,
      input done_slot,
      input done_learned
  );
  modport learner(
      input start_valid,
      input start_slot,
      input start_key,
      input start_page_type,
      input start_mode,
      output start_ready,
      output done_valid,
      output done_slot,
      output done_learned
  );
endinterface
