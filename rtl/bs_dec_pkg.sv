// Sizes and pipeline records shared by the decoder's sub-modules.
package bs_dec_pkg;
  import bs_pkg::*;

  // SIZES
  localparam int unsigned PASS_W = ITER_W + LAYER_W;  // layer pass number, iteration above layer
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_W = $clog2(QUARTERS);
  localparam int unsigned QUARTER_LANES = Z / QUARTERS;
  localparam int unsigned ROTATE_W = $clog2(Z);
  localparam int unsigned Q_FIFO_DEPTH = 128;
  localparam int unsigned Q_LEVEL_W = $clog2(Q_FIFO_DEPTH) + 1;
  localparam int unsigned OR_GROUP = 16;  // lanes in the first level of a lane reduction
  localparam int unsigned OR_GROUPS = (Z + OR_GROUP - 1) / OR_GROUP;
  localparam int unsigned COPY_LANES = 16;  // lanes served by one copy of a wide control flop
  localparam int unsigned COPIES = (Z + COPY_LANES - 1) / COPY_LANES;

  // CHANNEL ENTRY
  // APP magnitude of each channel LLR magnitude on the first touch
  localparam int unsigned CHANNEL_LAST = 7;  // largest channel LLR magnitude
  localparam int unsigned CHANNEL_APP[CHANNEL_LAST+1] = '{0, 1, 2, 3, 5, 7, 10, 14};

  // CHECK-NODE RECORDS
  typedef struct packed {
    logic [EDGE_POS_W-1:0] idx;
    mag_t                  min2;
    mag_t                  min1;
  } record_t;

  typedef struct packed {
    logic    sign;  // sign product of the layer
    record_t record;
  } check_t;

  localparam int unsigned RECORD_W = $bits(check_t);  // the record RAM keeps the sign product

  // EDGE FIELDS KEPT TO THE WRITE-BACK
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              tag;  // toggles from frame to frame
    logic              first;  // pass 0 of the frame
    logic              iteration_start;
    logic              limit;  // pass 16 limit - 1, where the frame ends in any case
    logic [ITER_W-1:0] iterations;  // iteration count if the frame ends in this pass
  } pass_info_t;

  typedef struct packed {
    logic [COL_W-1:0]      column;
    logic [SHIFT_W-1:0]    shift;
    logic [EDGE_W-1:0]     number;
    logic [EDGE_POS_W-1:0] position;
    logic                  last;
    pass_info_t            pass;
  } edge_meta_t;

  // FRONT-END FIELDS
  typedef struct packed {
    edge_meta_t         meta;
    logic [LAYER_W-1:0] layer;
    logic               first_touch;
    logic               old_iteration;  // iteration 1 or later
    logic               record_ahead;  // the pass after this one reads its record
    read_mode_e         mode;
    page_type_e         page_type;
    logic               use_mask;
  } edge_front_t;

  // Q FIFO WORD
  typedef struct packed {
    logic hd;  // hard decision of the value read
    app_t q;
  } q_lane_t;

  typedef struct packed {
    edge_meta_t        meta;
    q_lane_t [Z-1:0]   lanes;
  } q_word_t;

endpackage
