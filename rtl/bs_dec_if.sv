// Frame dispatch to the decoder and its result.
interface bs_dec_if;
  import bs_pkg::*;

  // DISPATCH
  logic              start_valid;
  logic              start_ready;
  logic [SLOT_W-1:0] start_slot;
  read_mode_e        start_mode;
  page_type_e        start_page_type;
  logic              start_use_mask;
  logic [ITER_W-1:0] start_iter_limit;

  // RESULT
  logic              done_valid;  // one cycle, never held off
  logic [SLOT_W-1:0] done_slot;
  logic              done_success;
  logic [ITER_W-1:0] done_iterations;

  modport scheduler(
      output start_valid,
      output start_slot,
      output start_mode,
      output start_page_type,
      output start_use_mask,
      output start_iter_limit,
      input start_ready,
      input done_valid,
      input done_slot,
      input done_success,
      input done_iterations
  );
  modport decoder(
      input start_valid,
      input start_slot,
      input start_mode,
      input start_page_type,
      input start_use_mask,
      input start_iter_limit,
      output start_ready,
      output done_valid,
      output done_slot,
      output done_success,
      output done_iterations
  );
endinterface
