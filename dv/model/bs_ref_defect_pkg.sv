package bs_ref_defect_pkg;
  import bs_pkg::*;
  import bs_dec_model_pkg::*;

  localparam int unsigned ENTRY_BEATS = 17;
  localparam int unsigned ENTRY_BYTES = 16 * ENTRY_BEATS;
  localparam int unsigned ENTRY_SLOTS = 64;
  localparam int unsigned ENTRY_STRIDE = 512;
  localparam int unsigned TABLE_SIZE_MAX = 20;
  localparam int unsigned CACHE_SETS = 16;
  localparam logic [31:0] RESET_LEARN_CFG = 32'h0008_0304;
  localparam logic [4:0] RESET_DEFECT_SIZE = 5'd10;

  typedef logic [127:0] entry_beat_t;
  typedef entry_beat_t entry_beats_t[ENTRY_BEATS];
  typedef logic [39:0] dram_addr_t;

  typedef struct {
    logic [15:0] position;
    bit          stuck;
    int unsigned hits;
    int unsigned age;
  } defect_slot_t;

  // Header fields as stored. count is the raw 7-bit field, so a bad count can be built.
  typedef struct {
    logic [KEY_W-1:0] key;
    bit               valid;
    int unsigned      count;
    int unsigned      overflow;
    int unsigned      next_column;
    defect_slot_t     slots[ENTRY_SLOTS];
  } defect_entry_t;

  typedef enum int {
    ENTRY_OK,
    ENTRY_BAD_CRC,
    ENTRY_BAD_COUNT,
    ENTRY_BAD_ORDER,
    ENTRY_BAD_RANGE,
    ENTRY_BAD_COLUMN,
    ENTRY_BAD_RESPONSE
  } entry_check_e;

  typedef enum int {
    LOOKUP_ABSENT,
    LOOKUP_PRESENT,
    LOOKUP_BAD
  } lookup_e;

  typedef enum int {
    RESULT_NONE,
    RESULT_BUILT,
    RESULT_BAD
  } mask_result_e;

  // CRC-16/CCITT-FALSE
  function automatic logic [15:0] crc16_byte(logic [15:0] crc, logic [7:0] value);
    crc ^= {value, 8'h00};
    for (int k = 0; k < 8; k++) crc = crc[15] ? (crc << 1) ^ 16'h1021 : crc << 1;
    return crc;
  endfunction

  // The CRC and the entry functions below are called from hundreds of places in the top-level
  // tests, so each is compiled once by Verilator instead of inlined at every call.
  function automatic logic [15:0] entry_crc(entry_beats_t beats);
    /*verilator no_inline_task*/
    logic [15:0] crc = 16'hFFFF;
    logic [7:0]  value;
    for (int b = 0; b < ENTRY_BEATS; b++) begin
      for (int i = 0; i < 16; i++) begin
        value = (b == 0 && i >= 14) ? 8'h00 : beats[b][8*i+:8];
        crc = crc16_byte(crc, value);
      end
    end
    return crc;
  endfunction

  // The catalogue check value of the algorithm, over the ASCII digits 1 to 9.
  function automatic bit crc16_self_test();
    string       text = "123456789";
    logic [15:0] crc = 16'hFFFF;
    for (int i = 0; i < text.len(); i++) crc = crc16_byte(crc, text[i]);
    return crc == 16'h29B1;
  endfunction

  // ENCODE AND DECODE
  function automatic defect_entry_t empty_entry(logic [KEY_W-1:0] key);
    /*verilator no_inline_task*/
    defect_entry_t entry;
    entry.key = key;
    entry.valid = 1'b1;
    entry.count = 0;
    entry.overflow = 0;
    entry.next_column = 0;
    foreach (entry.slots[s]) begin
      entry.slots[s].position = '0;
      entry.slots[s].stuck = 1'b0;
      entry.slots[s].hits = 0;
      entry.slots[s].age = 0;
    end
    return entry;
  endfunction

  function automatic void add_slot(ref defect_entry_t entry, input int unsigned position,
                                   input bit stuck, input int unsigned hits,
                                   input int unsigned age = 0);
    if (entry.count >= ENTRY_SLOTS) return;
    entry.slots[entry.count].position = 16'(position);
    entry.slots[entry.count].stuck = stuck;
    entry.slots[entry.count].hits = hits;
    entry.slots[entry.count].age = age;
    entry.count++;
  endfunction

  // Beats with the CRC field filled in, unless keep_crc asks for crc_value as given.
  function automatic void encode_entry(input defect_entry_t entry, output entry_beats_t beats,
                                       input bit keep_crc = 1'b0,
                                       input logic [15:0] crc_value = '0);
    /*verilator no_inline_task*/
    foreach (beats[b]) beats[b] = '0;
    beats[0][29:0] = entry.key;
    beats[0][31] = entry.valid;
    beats[0][38:32] = 7'(entry.count);
    beats[0][63:48] = 16'(entry.overflow);
    beats[0][71:64] = 8'(entry.next_column);
    for (int s = 0; s < ENTRY_SLOTS; s++) begin
      beats[1+s/4][32*(s%4)+:32] = {
        7'h0,
        4'(entry.slots[s].age),
        4'(entry.slots[s].hits),
        entry.slots[s].stuck,
        entry.slots[s].position
      };
    end
    beats[0][127:112] = keep_crc ? crc_value : entry_crc(beats);
  endfunction

  function automatic defect_entry_t decode_entry(entry_beats_t beats);
    /*verilator no_inline_task*/
    defect_entry_t entry;
    logic [31:0]   word;
    entry.key = beats[0][29:0];
    entry.valid = beats[0][31];
    entry.count = beats[0][38:32];
    entry.overflow = beats[0][63:48];
    entry.next_column = beats[0][71:64];
    for (int s = 0; s < ENTRY_SLOTS; s++) begin
      word = beats[1+s/4][32*(s%4)+:32];
      entry.slots[s].position = word[15:0];
      entry.slots[s].stuck = word[16];
      entry.slots[s].hits = word[20:17];
      entry.slots[s].age = word[24:21];
    end
    return entry;
  endfunction

  // TABLE INDEX
  function automatic logic [29:0] key_hash(logic [KEY_W-1:0] key);
    return key ^ (key >> 10) ^ (key >> 20);
  endfunction

  function automatic int unsigned entry_index(logic [KEY_W-1:0] key, int unsigned size_log2);
    int unsigned bits = (size_log2 > TABLE_SIZE_MAX) ? TABLE_SIZE_MAX : size_log2;
    return int'(key_hash(key) & ((30'd1 << bits) - 30'd1));
  endfunction

  function automatic dram_addr_t entry_address(dram_addr_t base, int unsigned size_log2,
                                               logic [KEY_W-1:0] key);
    dram_addr_t aligned = {base[39:9], 9'h000};
    return aligned + dram_addr_t'(entry_index(key, size_log2)) * ENTRY_STRIDE;
  endfunction

  function automatic int unsigned cache_set(dram_addr_t addr);
    return addr[12:9];
  endfunction

  // LOOKUP OUTCOME
  function automatic entry_check_e check_entry(entry_beats_t beats);
    defect_entry_t entry = decode_entry(beats);
    if (entry_crc(beats) != beats[0][127:112]) return ENTRY_BAD_CRC;
    if (entry.count > ENTRY_SLOTS) return ENTRY_BAD_COUNT;
    for (int s = 0; s < int'(entry.count); s++) begin
      if (entry.slots[s].position >= CODE_BITS) return ENTRY_BAD_RANGE;
      if (s > 0 && entry.slots[s].position <= entry.slots[s-1].position) return ENTRY_BAD_ORDER;
    end
    if (entry.next_column >= NUM_COLS) return ENTRY_BAD_COLUMN;
    return ENTRY_OK;
  endfunction

  // A fill is bad, and counts in DEFECT_BAD, when a beat was not OKAY or the header is valid and
  // fails a check. The key does not matter here.
  function automatic bit fill_bad(entry_beats_t beats, bit response_error);
    if (response_error) return 1'b1;
    if (!beats[0][31]) return 1'b0;
    return check_entry(beats) != ENTRY_OK;
  endfunction

  function automatic lookup_e lookup(entry_beats_t beats, bit response_error,
                                     logic [KEY_W-1:0] key);
    if (fill_bad(beats, response_error)) return LOOKUP_BAD;
    if (!beats[0][31] || beats[0][29:0] != key) return LOOKUP_ABSENT;
    return LOOKUP_PRESENT;
  endfunction

  // PROMOTED POSITIONS AND THE M PLANE
  function automatic void promoted_positions(input entry_beats_t beats, input int unsigned promote,
                                             output int unsigned positions[$]);
    defect_entry_t entry = decode_entry(beats);
    positions.delete();
    for (int s = 0; s < int'(entry.count) && s < ENTRY_SLOTS; s++) begin
      if (entry.slots[s].hits >= promote) positions.push_back(entry.slots[s].position);
    end
  endfunction

  function automatic void m_plane(input int unsigned positions[$], output plane_t plane);
    foreach (plane[c]) plane[c] = '0;
    foreach (positions[i]) plane[positions[i]/Z][positions[i]%Z] = 1'b1;
  endfunction

  function automatic mask_result_e mask_result(entry_beats_t beats, bit response_error,
                                               logic [KEY_W-1:0] key, int unsigned promote);
    int unsigned positions[$];
    case (lookup(
        beats, response_error, key
    ))
      LOOKUP_BAD:    return RESULT_BAD;
      LOOKUP_ABSENT: return RESULT_NONE;
      default: begin
        promoted_positions(beats, promote, positions);
        return (positions.size() > 0) ? RESULT_BUILT : RESULT_NONE;
      end
    endcase
  endfunction

endpackage
