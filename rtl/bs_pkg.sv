// Shared widths, fields and codes of the read-recovery engine.
`ifndef BS_Z
`define BS_Z 256
`endif

package bs_pkg;

  // CODE GEOMETRY
  // Z is reduced for layout, formal and the reduced-size testbenches.
  localparam int unsigned Z = `BS_Z;  // circulant size and lane count
  localparam int unsigned NUM_LAYERS = 16;
  localparam int unsigned NUM_COLS = 144;
  localparam int unsigned INFO_COLS = 128;
  localparam int unsigned MAX_EDGES = 640;
  localparam int unsigned MIN_LAYER_EDGES = 8;
  localparam int unsigned MAX_LAYER_EDGES = 48;
  localparam int unsigned MAX_COLUMN_WEIGHT = 4;  // layers a column may appear in
  localparam int unsigned CODE_BITS = NUM_COLS * Z;
  localparam int unsigned INFO_BITS = INFO_COLS * Z;

  localparam int unsigned COL_W = 8;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned EDGE_W = 10;
  localparam int unsigned LAYER_W = 4;
  localparam int unsigned EDGE_POS_W = 6;  // edge position inside a layer
  localparam int unsigned POSITION_W = 16;  // bit position inside a codeword

  // NUMBER FORMATS
  localparam int unsigned LLR_W = 4;
  localparam int unsigned APP_W = 6;
  localparam int unsigned MAG_W = 3;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned ITER_W = 6;
  localparam int signed LLR_MAX = 7;
  localparam int signed APP_MAX = 31;
  localparam int unsigned MAG_MAX = 7;  // four saturated messages stay below APP_MAX

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [APP_W-1:0] app_t;
  typedef logic [MAG_W-1:0] mag_t;

  // MATRIX ENTRY
  typedef struct packed {
    logic               last;  // last edge of its layer
    logic [SHIFT_W-1:0] shift;
    logic [COL_W-1:0]   column;
  } matrix_entry_t;

  localparam int unsigned MATRIX_ENTRY_W = $bits(matrix_entry_t);

  // SLOTS AND PLANES
  localparam int unsigned NUM_SLOTS = 3;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned GEN_W = 6;
  localparam int unsigned TID_W = SLOT_W + GEN_W;
  localparam int unsigned SLOT_RD_LAT = 2;  // address to read data, in cycles
  localparam int unsigned MATRIX_RD_LAT = 2;

  typedef enum logic [2:0] {
    PLANE_H  = 3'd0,
    PLANE_S1 = 3'd1,
    PLANE_S2 = 3'd2,
    PLANE_D  = 3'd3,
    PLANE_M  = 3'd4,
    PLANE_X  = 3'd5
  } plane_e;

  localparam int unsigned NUM_PLANES = 6;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
  } tid_t;

  // JOBS
  localparam int unsigned TAG_W = 8;
  localparam int unsigned KEY_W = 30;
  localparam int unsigned JOB_QUEUE_DEPTH = 16;
  localparam int unsigned CPL_QUEUE_DEPTH = 16;

  typedef enum logic [1:0] {
    PAGE_LOWER  = 2'd0,
    PAGE_MIDDLE = 2'd1,
    PAGE_UPPER  = 2'd2,
    PAGE_TOP    = 2'd3
  } page_type_e;

  typedef enum logic [1:0] {
    STEP_HARD  = 2'd0,
    STEP_SOFT2 = 2'd1,
    STEP_SOFT3 = 2'd2,
    STEP_MASK  = 2'd3
  } step_e;

  typedef enum logic [1:0] {
    READ_HARD  = 2'd0,
    READ_SOFT2 = 2'd1,
    READ_SOFT3 = 2'd2
  } read_mode_e;

  typedef struct packed {
    logic [3:0]  die;
    logic [11:0] block;
    logic [11:0] page;
    logic [1:0]  codeword;
  } key_t;

  typedef struct packed {
    key_t             key;
    logic [TAG_W-1:0] tag;
    page_type_e       page_type;
    step_e            first_step;
    step_e            last_step;
    logic             learn;
  } job_t;

  // STATUS CODES
  typedef enum logic [3:0] {
    STATUS_OK            = 4'd0,
    STATUS_ERASED        = 4'd1,
    STATUS_UNCORRECTABLE = 4'd2,
    STATUS_TRUNCATED     = 4'd3,
    STATUS_OVERRUN       = 4'd4,
    STATUS_TIMEOUT       = 4'd5
  } status_e;

  typedef struct packed {
    logic defect_bad;  // entry failed its checks or DRAM answered an error
    logic learned;  // learner updated the entry
    logic crc_failed;  // a decode met the syndrome rule but failed the CRC-32
    logic mask_applied;
  } cpl_flags_t;

  typedef struct packed {
    logic [7:0]        reserved;
    cpl_flags_t        flags;
    logic [ITER_W-1:0] iterations;
    step_e             step;
    status_e           status;
    logic [TAG_W-1:0]  tag;
  } cpl_t;

  // DRAIN COMMANDS
  typedef enum logic [1:0] {
    DRAIN_CRC_CHECK   = 2'd0,
    DRAIN_SEND_DATA   = 2'd1,
    DRAIN_SEND_ERASED = 2'd2,
    DRAIN_SEND_STATUS = 2'd3
  } drain_op_e;

  // SENSE STREAM
  localparam int unsigned BEAT_W = 128;
  localparam int unsigned BEATS_PER_COL = 2;  // at a reduced Z the first holds the lanes
  localparam int unsigned BEATS_PER_PLANE = NUM_COLS * BEATS_PER_COL;

  // OUTPUT STREAM
  localparam int unsigned USER_BYTES = INFO_BITS / 8 - 4;  // 4,092 at Z = 256, then the CRC-32
  localparam int unsigned DATA_BEATS = INFO_BITS / BEAT_W;

  // LLR TABLES
  typedef struct packed {
    llr_t [7:0] soft3;  // index {H, S1, S2}
    llr_t [3:0] soft2;  // index {H, S1}
    llr_t [1:0] hard;  // index H
  } llr_table_t;

  typedef llr_table_t [3:0] llr_tables_t;  // by page type

  // CONFIGURATION
  localparam int unsigned TIMEOUT_W = 24;
  localparam int unsigned ZERO_COUNT_W = 16;

  typedef struct packed {
    llr_tables_t                llr_tables;
    logic [3:0][ITER_W-1:0]     iter_limit;  // by step
    logic [OFFSET_W-1:0]        offset;
    logic                       early_term;
    logic [ZERO_COUNT_W-1:0]    erased_threshold;
    logic [TIMEOUT_W-1:0]       sense_timeout;
    logic [3:0]                 reliability;
    logic [3:0]                 promote_threshold;
    logic [3:0]                 age_limit;
    logic [39:0]                defect_base;
    logic [4:0]                 defect_size_log2;
  } cfg_t;

  // STATISTICS
  typedef enum logic [4:0] {
    STAT_JOBS_DONE      = 5'd0,
    STAT_DECODES        = 5'd1,
    STAT_DECODE_FAILS   = 5'd2,
    STAT_CRC_FAILS      = 5'd3,
    STAT_ITERATIONS     = 5'd4,
    STAT_STALL_CYCLES   = 5'd5,
    STAT_ERASED         = 5'd6,
    STAT_TRUNCATED      = 5'd7,
    STAT_OVERRUN        = 5'd8,
    STAT_TIMEOUT        = 5'd9,
    STAT_TID_DROPS      = 5'd10,
    STAT_DEFECT_BAD     = 5'd11,
    STAT_DEFECT_HITS    = 5'd12,
    STAT_DEFECT_MISSES  = 5'd13,
    STAT_LEARN_COMMITS  = 5'd14,
    STAT_LEARN_ERRORS   = 5'd15,
    STAT_DEFECT_REBUILDS = 5'd16
  } stat_e;

  localparam int unsigned NUM_STATS = 17;

endpackage
