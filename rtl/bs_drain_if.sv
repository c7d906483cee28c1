// Commands to the output formatter and their completion.
interface bs_drain_if;
  import bs_pkg::*;


  logic              cmd_valid;
  logic              cmd_ready;
  drain_op_e         cmd_op;
  logic [SLOT_W-1:0] cmd_slot;
  cpl_t              cmd_cpl;  // status beat contents
  key_t              cmd_key;

  logic              done_valid;  // one cycle, never held off
  logic [SLOT_W-1:0] done_slot;
  logic              done_crc_ok;  // CRC check result

  modport scheduler(
      output cmd_valid,
      output cmd_op,
      output cmd_slot,
      output cmd_cpl,
      output cmd_key,
      input cmd_ready,
      input done_valid,
      input done_slot,
      input done_crc_ok
  );
  modport formatter(
      input cmd_valid,
      input cmd_op,
      input cmd_slot,
      input cmd_cpl,
      input cmd_key,
      output cmd_ready,
      output done_valid,
      output done_slot,
      output done_crc_ok
  );
endinterface
