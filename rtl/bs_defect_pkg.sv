// Defect-table entry format and defect-map cache geometry.
`ifndef BS_CACHE_WAYS
`define BS_CACHE_WAYS 4
`endif
`ifndef BS_CACHE_SETS
`define BS_CACHE_SETS 16
`endif
`ifndef BS_NUM_MSHRS
`define BS_NUM_MSHRS 8
`endif

package bs_defect_pkg;
  import bs_pkg::*;

  // DRAM PORT
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 3;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // ENTRY GEOMETRY
  localparam int unsigned ENTRY_BEATS = 17;  // header and 16 slot beats
  localparam int unsigned ENTRY_SLOTS = 64;
  localparam int unsigned SLOTS_PER_BEAT = 4;
  localparam int unsigned ENTRY_STRIDE_LOG2 = 9;  // 512 bytes
  localparam int unsigned BEAT_INDEX_W = 5;
  localparam int unsigned ENTRY_SLOT_W = 6;
  localparam int unsigned SLOT_COUNT_W = 7;  // 0 to 64
  localparam int unsigned OVERFLOW_W = 16;
  localparam int unsigned HIT_COUNT_W = 4;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned DEFECT_SIZE_W = 5;
  localparam int unsigned HASH_W = 20;

  // CACHE GEOMETRY
  // Reduced only for formal, through the defines above.
  localparam int unsigned CACHE_WAYS = `BS_CACHE_WAYS;
  localparam int unsigned CACHE_SETS = `BS_CACHE_SETS;
  localparam int unsigned NUM_MSHRS = `BS_NUM_MSHRS;
  localparam int unsigned WAY_W = $clog2(CACHE_WAYS);
  localparam int unsigned SET_W = $clog2(CACHE_SETS);
  localparam int unsigned MSHR_W = $clog2(NUM_MSHRS);
  localparam int unsigned LINE_W = WAY_W + SET_W;
  // Lines are tagged by the entry's DRAM address above the set bits.
  localparam int unsigned LINE_TAG_W = AXI_ADDR_W - ENTRY_STRIDE_LOG2 - SET_W;

  typedef logic [AXI_ADDR_W-ENTRY_STRIDE_LOG2-1:0] entry_addr_t;  // address bits 39:9

  // ENTRY BEATS
  typedef struct packed {
    logic [15:0]             crc;  // CRC-16/CCITT-FALSE, taken as zero while computed
    logic [39:0]             reserved_high;
    logic [7:0]              next_column;
    logic [OVERFLOW_W-1:0]   overflow;
    logic [8:0]              reserved_mid;
    logic [SLOT_COUNT_W-1:0] count;
    logic                    valid;
    logic                    reserved_low;
    logic [KEY_W-1:0]        key;
  } entry_header_t;

  typedef struct packed {
    logic [6:0]             reserved;
    logic [AGE_W-1:0]       age;
    logic [HIT_COUNT_W-1:0] count;
    logic                   stuck;  // value the cell reads
    logic [POSITION_W-1:0]  position;
  } defect_slot_t;

  typedef defect_slot_t [SLOTS_PER_BEAT-1:0] slot_beat_t;

  // LOOKUP OUTCOMES
  // To the scheduler, once the M plane of a live lookup is complete.
  typedef enum logic [1:0] {
    MASK_NONE  = 2'd0,  // no entry for the key, or no promoted position
    MASK_BUILT = 2'd1,  // M plane written with at least one promoted position
    MASK_BAD   = 2'd2   // entry dropped by its checks, or DRAM answered an error
  } mask_outcome_e;

  // To the learner.
  typedef enum logic [1:0] {
    ENTRY_ABSENT  = 2'd0,  // header invalid or holds another key
    ENTRY_PRESENT = 2'd1,
    ENTRY_BAD     = 2'd2,  // a read beat was not OKAY
    ENTRY_CORRUPT = 2'd3   // every beat OKAY, the entry failed its checks
  } entry_outcome_e;

  // CRC-16 UPDATE
  // CRC-16/CCITT-FALSE over one 128-bit beat, byte 0 first and each byte MSB first. The update is
  // linear, so it is split into a register part and a data part whose columns are worked out at
  // elaboration.
  localparam int unsigned CRC16_W = 16;
  localparam logic [CRC16_W-1:0] CRC16_POLY = 16'h1021;
  localparam logic [CRC16_W-1:0] CRC16_INITIAL = '1;

  typedef logic [CRC16_W-1:0][CRC16_W-1:0] crc16_state_matrix_t;  // [result bit][register bit]
  typedef logic [CRC16_W-1:0][AXI_DATA_W-1:0] crc16_data_matrix_t;  // [result bit][data bit]

  function automatic logic [CRC16_W-1:0] crc16_serial(logic [CRC16_W-1:0] state,
                                                      logic [AXI_DATA_W-1:0] data);
    logic feedback;
    for (int byte_index = 0; byte_index < AXI_DATA_W / 8; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        feedback = state[CRC16_W-1] ^ data[8*byte_index+bit_index];
        state = (state << 1) ^ (feedback ? CRC16_POLY : '0);
      end
    end
    return state;
  endfunction

  function automatic crc16_state_matrix_t crc16_state_matrix();
    crc16_state_matrix_t matrix;
    logic [CRC16_W-1:0] column;
    for (int input_bit = 0; input_bit < CRC16_W; input_bit++) begin
      column = crc16_serial(CRC16_W'(1) << input_bit, '0);
      for (int result_bit = 0; result_bit < CRC16_W; result_bit++) begin
        matrix[result_bit][input_bit] = column[result_bit];
      end
    end
    return matrix;
  endfunction

  function automatic crc16_data_matrix_t crc16_data_matrix();
    crc16_data_matrix_t matrix;
    logic [CRC16_W-1:0] column;
    for (int input_bit = 0; input_bit < AXI_DATA_W; input_bit++) begin
      column = crc16_serial('0, AXI_DATA_W'(1) << input_bit);
      for (int result_bit = 0; result_bit < CRC16_W; result_bit++) begin
        matrix[result_bit][input_bit] = column[result_bit];
      end
    end
    return matrix;
  endfunction

  localparam crc16_state_matrix_t CRC16_STATE_MATRIX = crc16_state_matrix();
  localparam crc16_data_matrix_t CRC16_DATA_MATRIX = crc16_data_matrix();

  // TABLE INDEX
  function automatic logic [HASH_W-1:0] key_hash(logic [KEY_W-1:0] key);
    return HASH_W'(key ^ (key >> 10) ^ (key >> 20));
  endfunction

  function automatic entry_addr_t entry_addr(
      logic [AXI_ADDR_W-1:0] base, logic [DEFECT_SIZE_W-1:0] size_log2, logic [KEY_W-1:0] key);
    logic [HASH_W-1:0] index_mask;
    logic [HASH_W-1:0] index;
    index_mask = (size_log2 >= DEFECT_SIZE_W'(HASH_W)) ? '1 : ~({HASH_W{1'b1}} << size_log2);
    index = key_hash(key) & index_mask;
    return entry_addr_t'(base >> ENTRY_STRIDE_LOG2) + entry_addr_t'(index);
  endfunction

endpackage
