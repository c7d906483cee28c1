// Slot record of the job scheduler, shared with its checker.
package bs_sched_pkg;
  import bs_pkg::*;

  typedef enum logic [3:0] {
    SLOT_FREE        = 4'd0,
    SLOT_SENSE_WAIT  = 4'd1,  // wants a sense request
    SLOT_SENSE_HELD  = 4'd2,  // request on the port, not yet accepted
    SLOT_READING     = 4'd3,
    SLOT_READY       = 4'd4,  // read done, waiting for the decoder
    SLOT_DECODING    = 4'd5,
    SLOT_DRAIN_WAIT  = 4'd6,  // waiting for the formatter
    SLOT_DRAINING    = 4'd7,
    SLOT_COMPLETE    = 4'd8   // packet sent, completion entry not yet pushed
  } slot_state_e;

  typedef struct packed {
    slot_state_e       state;
    job_t              job;
    step_e             step;
    logic [GEN_W-1:0]  gen;
    logic              first_read;  // the read on its way is the first of the job
    status_e           status;
    logic [ITER_W-1:0] iterations;  // of the last decode
    logic              crc_failed;
    drain_op_e         drain_op;
  } slot_t;

endpackage
