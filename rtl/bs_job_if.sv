// Job queue head, completion push and engine occupancy between registers and scheduler.
interface bs_job_if;
  import bs_pkg::*;

  // JOB QUEUE HEAD
  logic job_valid;
  logic job_ready;
  job_t job;

  // COMPLETION PUSH
  logic cpl_valid;
  logic cpl_ready;
  cpl_t cpl;

  // OCCUPANCY
  logic slots_busy;  // a job holds a slot
  logic sense_flushed;  // reset flush of the sense port has finished

  modport regs(
      output job_valid,
      output job,
      input job_ready,
      input cpl_valid,
      input cpl,
      output cpl_ready,
      input slots_busy,
      input sense_flushed
  );
  modport scheduler(
      input job_valid,
      input job,
      output job_ready,
      output cpl_valid,
      output cpl,
      input cpl_ready,
      output slots_busy,
      output sense_flushed
  );
endinterface
