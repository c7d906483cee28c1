// Slot record of the job scheduler, shared with its checker.
package bs_sched_pkg;
  import bs_pkg::*;

  localparam int unsigned READ_COUNT_W = 2;
  localparam logic [READ_COUNT_W-1:0] LEARN_MIN_READS = 2'd2;  // D needs two reads

  typedef enum logic [3:0] {
    SLOT_FREE        = 4'd0,
    SLOT_SENSE_WAIT  = 4'd1,   // wants a sense request
    SLOT_SENSE_HELD  = 4'd2,   // request on the port, or accepted a cycle ago
    SLOT_READING     = 4'd3,
    SLOT_READY       = 4'd4,   // read done, waiting for the decoder
    SLOT_DECODING    = 4'd5,
    SLOT_DRAIN_WAIT  = 4'd6,   // waiting for the formatter
    SLOT_DRAINING    = 4'd7,
    SLOT_COMPLETE    = 4'd8,   // packet sent and learner done, completion entry not yet pushed
    SLOT_MASK_WAIT   = 4'd9,   // mask step due, defect result or ready queue outstanding
    SLOT_LEARN_WAIT  = 4'd10,  // data packet sent, waiting for the learner
    SLOT_LEARNING    = 4'd11
  } slot_state_e;

  typedef struct packed {
    slot_state_e             state;
    job_t                    job;
    step_e                   step;
    logic [GEN_W-1:0]        gen;
    logic                    first_read;  // the read on its way is the first of the job
    status_e                 status;
    logic [ITER_W-1:0]       iterations;  // of the last decode
    logic                    crc_failed;
    drain_op_e               drain_op;
    read_mode_e              read_mode;  // of the latest read
    logic [READ_COUNT_W-1:0] reads;  // reads ended, saturating
    logic                    defect_due;  // lookup or prefetch waiting for the defect port
    logic                    defect_prefetch;  // the waiting request is a prefetch
    logic                    live;  // lookup sent, result not yet taken
    logic                    mask_known;  // result of the live lookup taken
    logic                    mask_built;
    logic                    use_mask;  // the next or last decode uses the mask
    logic                    defect_bad;  // as the completion reports it
    logic                    defect_bad_seen;  // MASK_BAD taken, maybe too late for the packet
    logic                    learned;
  } slot_t;

endpackage
