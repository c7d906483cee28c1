// Sense requests to the flash channel controller and the reset flush.
interface bs_sense_req_if;
  import bs_pkg::*;

  logic       req_valid;
  logic       req_ready;
  tid_t       req_tid;
  key_t       req_key;
  page_type_e req_page_type;
  read_mode_e req_mode;

  logic       flush_req;
  logic       flush_ack;

  modport scheduler(
      output req_valid,
      output req_tid,
      output req_key,
      output req_page_type,
      output req_mode,
      output flush_req,
      input req_ready,
      input flush_ack
  );
  modport port(
      input req_valid,
      input req_tid,
      input req_key,
      input req_page_type,
      input req_mode,
      input flush_req,
      output req_ready,
      output flush_ack
  );
endinterface
