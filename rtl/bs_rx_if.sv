// Arming of sense receive per slot, the end of each read and the identifiers still owed.
interface bs_rx_if;
  import bs_pkg::*;

  // ARM
  logic              arm_valid;  // one cycle, never held off
  logic [SLOT_W-1:0] arm_slot;
  logic [GEN_W-1:0]  arm_gen;
  read_mode_e        arm_mode;
  logic              arm_first;  // first read of the job

  // READ END
  logic              done_valid;  // one cycle, never held off
  logic [SLOT_W-1:0] done_slot;
  status_e           done_status;  // OK, TRUNCATED, OVERRUN or TIMEOUT
  logic              done_erased;  // first read only

  // OWED IDENTIFIERS
  logic [NUM_SLOTS-1:0][(1 << GEN_W)-1:0] owed;  // timed out before the first beat, packet due

  modport scheduler(
      output arm_valid,
      output arm_slot,
      output arm_gen,
      output arm_mode,
      output arm_first,
      input done_valid,
      input done_slot,
      input done_status,
      input done_erased,
      input owed
  );
  modport receiver(
      input arm_valid,
      input arm_slot,
      input arm_gen,
      input arm_mode,
      input arm_first,
      output done_valid,
      output done_slot,
      output done_status,
      output done_erased,
      output owed
  );
endinterface
