// Reference model of one learner update, written from the defect map rules.
package tb_learner_model_pkg;
  import bs_pkg::*;
  import bs_defect_pkg::*;

  localparam int MAX_SLOTS = 64;
  localparam int MAX_CANDIDATES = 2 * MAX_SLOTS;

  typedef logic [127:0] beat_t;
  typedef beat_t entry_beats_t[ENTRY_BEATS];
  typedef logic [Z-1:0] plane_t[NUM_COLS];

  typedef struct {
    int position;
    bit stuck;
    int count;
    int age;
  } model_slot_t;

  typedef struct {
    int          key;
    int          count;
    int          overflow;
    int          next_column;
    model_slot_t slots[MAX_SLOTS];
  } model_entry_t;

  typedef struct {
    plane_t h;
    plane_t s1;
    plane_t s2;
    plane_t d;
    plane_t x;
  } model_planes_t;

  typedef struct {
    llr_tables_t tables;
    int          reliability;
    int          promote;
    int          age_limit;
  } model_cfg_t;

  // Static methods, so that the simulators call the model instead of copying it into every caller.
  class learner_model;

    // CRC-16/CCITT-FALSE over the entry bytes in address order
    static function logic [15:0] entry_crc(entry_beats_t beats);
      logic [15:0] crc;
      logic [7:0] data;
      crc = 16'hFFFF;
      for (int beat = 0; beat < ENTRY_BEATS; beat++) begin
        for (int byte_index = 0; byte_index < 16; byte_index++) begin
          data = beats[beat][8*byte_index+:8];
          if (beat == 0 && byte_index >= 14) data = 8'h00;
          for (int bit_index = 7; bit_index >= 0; bit_index--) begin
            if (crc[15] ^ data[bit_index]) crc = (crc << 1) ^ 16'h1021;
            else crc = crc << 1;
          end
        end
      end
      return crc;
    endfunction

    // ENTRY FORMAT
    static function entry_beats_t pack_entry(model_entry_t entry);
      entry_beats_t beats;
      for (int beat = 0; beat < ENTRY_BEATS; beat++) beats[beat] = '0;
      beats[0][29:0] = entry.key[29:0];
      beats[0][31] = 1'b1;
      beats[0][38:32] = 7'(entry.count);
      beats[0][63:48] = 16'(entry.overflow);
      beats[0][71:64] = 8'(entry.next_column);
      for (int index = 0; index < entry.count; index++) begin
        int base;
        base = 32 * (index % 4);
        beats[1+index/4][base+:16] = 16'(entry.slots[index].position);
        beats[1+index/4][base+16] = entry.slots[index].stuck;
        beats[1+index/4][base+17+:4] = 4'(entry.slots[index].count);
        beats[1+index/4][base+21+:4] = 4'(entry.slots[index].age);
      end
      beats[0][127:112] = entry_crc(beats);
      return beats;
    endfunction

    static function model_entry_t unpack_entry(entry_beats_t beats);
      model_entry_t entry;
      entry.key = int'(beats[0][29:0]);
      entry.count = int'(beats[0][38:32]);
      entry.overflow = int'(beats[0][63:48]);
      entry.next_column = int'(beats[0][71:64]);
      for (int index = 0; index < MAX_SLOTS; index++) begin
        int base;
        base = 32 * (index % 4);
        entry.slots[index].position = int'(beats[1+index/4][base+:16]);
        entry.slots[index].stuck = beats[1+index/4][base+16];
        entry.slots[index].count = int'(beats[1+index/4][base+17+:4]);
        entry.slots[index].age = int'(beats[1+index/4][base+21+:4]);
      end
      return entry;
    endfunction

    // EVIDENCE
    static function int magnitude(llr_t value);
      int signed_value;
      signed_value = int'(value);
      return signed_value < 0 ? -signed_value : signed_value;
    endfunction

    static function bit is_evidence(bit h, bit s1, bit s2, bit d, bit x, read_mode_e mode,
                                    page_type_e page_type, model_cfg_t cfg);
      int value_magnitude;
      if (d) return 0;
      if (h == x) return 0;
      case (mode)
        READ_SOFT3: value_magnitude = magnitude(cfg.tables[page_type].soft3[{h, s1, s2}]);
        READ_SOFT2: value_magnitude = magnitude(cfg.tables[page_type].soft2[{h, s1}]);
        default: return 1;
      endcase
      return value_magnitude >= cfg.reliability;
    endfunction

    // Higher ranks first: promoted, count, lower age, earlier in this job's scan order.
    static function bit ranks_above(model_slot_t first, model_slot_t second, int promote,
                                    int first_column);
      bit first_promoted;
      bit second_promoted;
      first_promoted = first.count >= promote;
      second_promoted = second.count >= promote;
      if (first_promoted != second_promoted) return first_promoted;
      if (first.count != second.count) return first.count > second.count;
      if (first.age != second.age) return first.age < second.age;
      return scan_rank(first.position, first_column) < scan_rank(second.position, first_column);
    endfunction

    static function int scan_rank(int position, int first_column);
      return (position - int'(Z) * first_column + int'(CODE_BITS)) % int'(CODE_BITS);
    endfunction

    // UPDATE
    // Returns 1 with the new entry when the update is written, 0 when it is abandoned. A rebuild
    // starts from an empty entry like an absent one, and is written even without a slot.
    static function bit update_entry(bit present, model_entry_t old_entry, int key,
                                     model_planes_t planes, read_mode_e mode, page_type_e page_type,
                                     model_cfg_t cfg, output model_entry_t new_entry,
                                     input bit rebuild = 1'b0);
      model_slot_t kept[MAX_CANDIDATES];
      model_slot_t added[MAX_SLOTS];
      model_slot_t swap;
      int kept_count;
      int added_count;
      int first_column;
      int overflow;
      int old_count;
      bit in_entry;
      int dropped;
      plane_t evidence;

      for (int column = 0; column < NUM_COLS; column++) begin
        for (int lane = 0; lane < Z; lane++) begin
          evidence[column][lane] = is_evidence(
              planes.h[column][lane],
              planes.s1[column][lane],
              planes.s2[column][lane],
              planes.d[column][lane],
              planes.x[column][lane],
              mode,
              page_type,
              cfg
          );
        end
      end

      old_count = present ? old_entry.count : 0;
      first_column = present ? old_entry.next_column : 0;
      overflow = present ? old_entry.overflow : 0;

      // old slots
      kept_count = 0;
      for (int index = 0; index < old_count; index++) begin
        model_slot_t slot;
        int column;
        int lane;
        slot = old_entry.slots[index];
        column = slot.position / Z;
        lane = slot.position % Z;
        if (evidence[column][lane]) begin
          if (planes.h[column][lane] == slot.stuck) begin
            slot.count = slot.count == 15 ? 15 : slot.count + 1;
          end else begin
            slot.stuck = planes.h[column][lane];
            slot.count = 1;
          end
          slot.age = 0;
        end else if (slot.count < cfg.promote) begin
          slot.age = slot.age == 15 ? 15 : slot.age + 1;
          if (slot.age >= cfg.age_limit) continue;
        end
        kept[kept_count] = slot;
        kept_count++;
      end

      // new positions in scan order
      added_count = 0;
      for (int step = 0; step < NUM_COLS && added_count < MAX_SLOTS; step++) begin
        int column;
        column = (first_column + step) % NUM_COLS;
        for (int lane = 0; lane < Z && added_count < MAX_SLOTS; lane++) begin
          int position;
          position = column * Z + lane;
          if (!evidence[column][lane]) continue;
          in_entry = 0;
          for (int index = 0; index < old_count; index++) begin
            if (old_entry.slots[index].position == position) in_entry = 1;
          end
          if (in_entry) continue;
          added[added_count].position = position;
          added[added_count].stuck = planes.h[column][lane];
          added[added_count].count = 1;
          added[added_count].age = 0;
          added_count++;
        end
      end

      if (!present && !rebuild && added_count == 0) return 0;

      for (int index = 0; index < added_count; index++) begin
        kept[kept_count] = added[index];
        kept_count++;
      end

      // selection
      dropped = 0;
      if (kept_count > MAX_SLOTS) begin
        for (int outer = 0; outer < kept_count; outer++) begin
          for (int inner = 0; inner + 1 < kept_count - outer; inner++) begin
            if (ranks_above(kept[inner+1], kept[inner], cfg.promote, first_column)) begin
              swap = kept[inner];
              kept[inner] = kept[inner+1];
              kept[inner+1] = swap;
            end
          end
        end
        dropped = kept_count - MAX_SLOTS;
        kept_count = MAX_SLOTS;
      end

      // ascending order
      for (int outer = 0; outer < kept_count; outer++) begin
        for (int inner = 0; inner + 1 < kept_count - outer; inner++) begin
          if (kept[inner+1].position < kept[inner].position) begin
            swap = kept[inner];
            kept[inner] = kept[inner+1];
            kept[inner+1] = swap;
          end
        end
      end

      new_entry.key = key;
      new_entry.count = kept_count;
      new_entry.overflow = overflow + dropped > 65535 ? 65535 : overflow + dropped;
      new_entry.next_column = (first_column + 1) % NUM_COLS;
      for (int index = 0; index < MAX_SLOTS; index++) begin
        if (index < kept_count) begin
          new_entry.slots[index] = kept[index];
        end else begin
          new_entry.slots[index] = '{position: 0, stuck: 0, count: 0, age: 0};
        end
      end
      return 1;
    endfunction

  endclass

endpackage
