package tb_cache_pkg;
  import bs_pkg::*;
  import bs_defect_pkg::*;

  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [ENTRY_BEATS-1:0][AXI_DATA_W-1:0] entry_t;
  typedef logic [Z-1:0] plane_t[NUM_COLS];

  typedef struct {
    int unsigned position;
    bit          stuck;
    int unsigned count;
    int unsigned age;
  } slot_t;

  typedef struct {
    bit          valid;
    int unsigned key;
    int unsigned overflow;
    int unsigned next_column;
    slot_t       slots[$];
  } entry_fields_t;

  // CRC-16/CCITT-FALSE, bit by bit over the bytes in address order
  function automatic logic [15:0] crc16(entry_t entry);
    /*verilator no_inline_task*/
    logic [15:0] crc = 16'hFFFF;
    for (int beat = 0; beat < ENTRY_BEATS; beat++) begin
      for (int byte_index = 0; byte_index < 16; byte_index++) begin
        logic [7:0] value = entry[beat][8*byte_index+:8];
        if (beat == 0 && byte_index >= 14) value = '0;
        for (int bit_index = 7; bit_index >= 0; bit_index--) begin
          bit feedback = crc[15] ^ value[bit_index];
          crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
        end
      end
    end
    return crc;
  endfunction

  // ENTRY ENCODE
  function automatic entry_t encode(entry_fields_t fields);
    /*verilator no_inline_task*/
    entry_t entry;
    foreach (entry[beat]) entry[beat] = '0;
    entry[0][29:0] = fields.key[29:0];
    entry[0][31] = fields.valid;
    entry[0][38:32] = 7'(fields.slots.size());
    entry[0][63:48] = 16'(fields.overflow);
    entry[0][71:64] = 8'(fields.next_column);
    foreach (fields.slots[index]) begin
      logic [31:0] word = '0;
      word[15:0] = 16'(fields.slots[index].position);
      word[16] = fields.slots[index].stuck;
      word[20:17] = 4'(fields.slots[index].count);
      word[24:21] = 4'(fields.slots[index].age);
      entry[1+index/4][32*(index%4)+:32] = word;
    end
    entry[0][127:112] = crc16(entry);
    return entry;
  endfunction

  // Random entry with distinct ascending positions.
  function automatic entry_fields_t random_fields(int unsigned key, int unsigned slot_count);
    /*verilator no_inline_task*/
    entry_fields_t fields;
    int unsigned   positions[$];
    fields.valid = 1'b1;
    fields.key = key;
    fields.overflow = $urandom_range(0, 3);
    fields.next_column = $urandom_range(0, NUM_COLS - 1);
    while (positions.size() < slot_count) begin
      int unsigned position = $urandom_range(0, CODE_BITS - 1);
      if (!(position inside {positions})) positions.push_back(position);
    end
    positions.sort();
    foreach (positions[index]) begin
      slot_t slot;
      slot.position = positions[index];
      slot.stuck = $urandom_range(0, 1);
      slot.count = $urandom_range(0, 15);
      slot.age = $urandom_range(0, 15);
      fields.slots.push_back(slot);
    end
    return fields;
  endfunction

  // LOOKUP OUTCOME
  // Bad when the valid bit is set and a check fails, absent when the valid bit is clear or the key
  // differs.
  function automatic bit entry_bad(entry_t entry);
    /*verilator no_inline_task*/
    int unsigned count;
    int unsigned previous;
    if (!entry[0][31]) return 1'b0;
    if (entry[0][127:112] != crc16(entry)) return 1'b1;
    count = entry[0][38:32];
    if (count > ENTRY_SLOTS) return 1'b1;
    if (entry[0][71:64] >= NUM_COLS) return 1'b1;
    for (int index = 0; index < count; index++) begin
      int unsigned position = entry[1+index/4][32*(index%4)+:16];
      if (position >= CODE_BITS) return 1'b1;
      if (index > 0 && position <= previous) return 1'b1;
      previous = position;
    end
    return 1'b0;
  endfunction

  // A read error gives ENTRY_BAD instead, which the table alone cannot show.
  function automatic entry_outcome_e entry_outcome(entry_t entry, int unsigned key);
    /*verilator no_inline_task*/
    if (entry_bad(entry)) return ENTRY_CORRUPT;
    if (entry[0][31] && entry[0][29:0] == key[29:0]) return ENTRY_PRESENT;
    return ENTRY_ABSENT;
  endfunction

  function automatic void expected_plane(entry_t entry, int unsigned threshold,
                                         output plane_t plane, output bit any_promoted);
    /*verilator no_inline_task*/
    int unsigned count = entry[0][38:32];
    foreach (plane[column]) plane[column] = '0;
    any_promoted = 1'b0;
    for (int index = 0; index < count; index++) begin
      int unsigned position = entry[1+index/4][32*(index%4)+:16];
      int unsigned hits = entry[1+index/4][32*(index%4)+17+:4];
      if (hits >= threshold) begin
        plane[position/Z][position%Z] = 1'b1;
        any_promoted = 1'b1;
      end
    end
  endfunction

  function automatic mask_outcome_e mask_outcome(entry_t entry, int unsigned key,
                                                 int unsigned threshold);
    /*verilator no_inline_task*/
    plane_t plane;
    bit     any_promoted;
    case (entry_outcome(
        entry, key
    ))
      ENTRY_BAD, ENTRY_CORRUPT: return MASK_BAD;
      ENTRY_ABSENT: return MASK_NONE;
      default: begin
        expected_plane(entry, threshold, plane, any_promoted);
        return any_promoted ? MASK_BUILT : MASK_NONE;
      end
    endcase
  endfunction

  // TABLE ADDRESS
  function automatic logic [39:0] table_address(logic [39:0] base, int unsigned size_log2,
                                                int unsigned key);
    /*verilator no_inline_task*/
    logic [29:0] hash30 = key[29:0] ^ (key[29:0] >> 10) ^ (key[29:0] >> 20);
    longint unsigned index = hash30[19:0];
    longint unsigned entry;
    if (size_log2 < 20) index = index & ((64'd1 << size_log2) - 1);
    entry = (longint'(base) >> 9) + index;
    return 40'(entry << 9);
  endfunction

endpackage
