package tb_decoder_pkg;
  import bs_pkg::*;
  import bs_dec_model_pkg::*;

  // RANDOM NUMBERS

  // The testbench draws from its own generator, so both simulators see the same stimulus.
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E3779B97F4A7C15 + 64'h2545F4914F6CDD1D;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545F4914F6CDD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'((next() >> 16) % limit);
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    // true with a probability of ppm parts per million
    function bit chance(int unsigned ppm);
      return below(1000000) < ppm;
    endfunction

    function logic [Z-1:0] word();
      logic [Z-1:0] result;
      for (int i = 0; i < Z; i += 64) result[i+:64] = next();
      return result;
    endfunction

    function void fill(ref plane_t plane);
      for (int c = 0; c < NUM_COLS; c++) plane[c] = word();
    endfunction
  endclass

  // FRAMES

  class tb_word;
    plane_t bits;
  endclass

  class tb_frame;
    int unsigned id;
    string       label;
    int unsigned slot;
    read_mode_e  mode;
    page_type_e  page_type;
    bit          use_mask;
    int unsigned limit;
    plane_t      codeword;
    plane_t      h;
    plane_t      s1;
    plane_t      s2;
    plane_t      m;
    bit          want_codeword;  // on success X must equal the transmitted word
    bit          want_success;

    // expected result from the model
    bit          success;
    int unsigned iterations;
    int unsigned end_pass;
    bit          early;  // ended by early termination before the limit
    bit          next_pass_flip;
    plane_t      x;
    int unsigned decision_column[$];  // expected X writes in order
    logic [Z-1:0] decision_word[$];

    function logic [NUM_PLANES-1:0] planes_used();
      logic [NUM_PLANES-1:0] used;
      used = '0;
      used[PLANE_H] = 1'b1;
      if (mode != READ_HARD) used[PLANE_S1] = 1'b1;
      if (mode == READ_SOFT3) used[PLANE_S2] = 1'b1;
      if (use_mask) used[PLANE_M] = 1'b1;
      return used;
    endfunction

    function void clear_planes();
      for (int c = 0; c < NUM_COLS; c++) begin
        h[c]  = '0;
        s1[c] = '0;
        s2[c] = '0;
        m[c]  = '0;
      end
    endfunction

    function string describe();
      return $sformatf(
          "frame %0d (%s) slot %0d mode %s page %0d mask %0d limit %0d",
          id,
          label,
          slot,
          mode.name(),
          page_type,
          use_mask,
          limit
      );
    endfunction

    // H is the codeword with errors at error_ppm. Soft bits lean to reliable (zero) on correct
    // bits and to unreliable on wrong ones, which suits the reset tables. M is cleared.
    function void channel(tb_rng rng, int unsigned error_ppm);
      logic [Z-1:0] error;
      for (int c = 0; c < NUM_COLS; c++) begin
        for (int j = 0; j < Z; j++) begin
          error[j] = rng.chance(error_ppm);
          if (error[j]) begin
            s1[c][j] = rng.chance(700000);
            s2[c][j] = rng.chance(600000);
          end else begin
            s1[c][j] = rng.chance(150000);
            s2[c][j] = rng.chance(300000);
          end
        end
        h[c] = codeword[c] ^ error;
        m[c] = '0;
      end
    endfunction

    function void scatter_mask(tb_rng rng, int unsigned ppm);
      for (int c = 0; c < NUM_COLS; c++) begin
        for (int j = 0; j < Z; j++) m[c][j] = rng.chance(ppm);
      end
    endfunction

    function void copy_codeword(tb_word word);
      codeword = word.bits;
    endfunction

    function void constant_codeword(bit value);
      for (int c = 0; c < NUM_COLS; c++) codeword[c] = {Z{value}};
    endfunction

    // Runs the model with the configuration in force and records its results.
    function void evaluate(bs_dec_model model);
      model.decode_planes(h, s1, s2, m, mode, page_type, use_mask, limit);
      success        = model.success;
      iterations     = model.iterations;
      end_pass       = model.end_pass;
      early          = model.end_pass != NUM_LAYERS * limit - 1;
      next_pass_flip = model.next_pass_flip;
      x              = model.x;
      decision_column = model.decision_column;
      decision_word   = model.decision_word;
    endfunction
  endclass

  // SLOT MEMORY

  // Planes of every slot, kept in a class so that whole-plane copies are compiled once.
  class tb_slot_memory;
    plane_t                mem[NUM_SLOTS][NUM_PLANES];
    logic [NUM_PLANES-1:0] filled[NUM_SLOTS];  // planes the test wrote for the slot's frame
    bit                    active[NUM_SLOTS];  // frame loaded and its result not yet reported
    bit                    x_written[NUM_SLOTS][NUM_COLS];
    tb_frame               frame_of[NUM_SLOTS];
    int unsigned           x_writes[NUM_SLOTS];  // X writes of the slot's frame so far
    bit                    x_order_failed[NUM_SLOTS];
    tb_rng                 rng;

    function new(longint unsigned seed);
      rng = new(seed);
      release_all();
    endfunction

    // Fills the planes of a frame and scrambles the rest, so any use of them is visible.
    function void load_frame(tb_frame frame);
      logic [NUM_PLANES-1:0] used;
      int unsigned           slot;
      slot = frame.slot;
      used = frame.planes_used();
      mem[slot][PLANE_H] = frame.h;
      if (used[PLANE_S1]) mem[slot][PLANE_S1] = frame.s1;
      else rng.fill(mem[slot][PLANE_S1]);
      if (used[PLANE_S2]) mem[slot][PLANE_S2] = frame.s2;
      else rng.fill(mem[slot][PLANE_S2]);
      if (used[PLANE_M]) mem[slot][PLANE_M] = frame.m;
      else rng.fill(mem[slot][PLANE_M]);
      rng.fill(mem[slot][PLANE_D]);
      rng.fill(mem[slot][PLANE_X]);
      filled[slot] = used;
      active[slot] = 1'b1;
      frame_of[slot] = frame;
      x_writes[slot] = 0;
      x_order_failed[slot] = 1'b0;
      for (int c = 0; c < NUM_COLS; c++) x_written[slot][c] = 1'b0;
    endfunction

    function void release_slot(int unsigned slot);
      active[slot] = 1'b0;
      filled[slot] = '0;
    endfunction

    function void release_all();
      for (int s = 0; s < NUM_SLOTS; s++) release_slot(s);
    endfunction

    function plane_t x_plane(int unsigned slot);
      return mem[slot][PLANE_X];
    endfunction

    function logic [Z-1:0] read(int unsigned slot, int unsigned plane, int unsigned column);
      return mem[slot][plane][column];
    endfunction

    // Every APP write comes with an X write, so the n-th X write of a frame must be the n-th
    // edge write-back of the model. Returns a message for the first write that is not.
    function string write_x(int unsigned slot, int unsigned column, logic [Z-1:0] value);
      tb_frame frame;
      string   message;
      int unsigned index;
      mem[slot][PLANE_X][column] = value;
      x_written[slot][column]    = 1'b1;
      frame   = frame_of[slot];
      index   = x_writes[slot]++;
      message = "";
      if (frame == null || x_order_failed[slot]) return message;
      if (index >= frame.decision_column.size()) begin
        message = $sformatf(
            "%s: X write %0d to column %0d, after the last write-back of its end pass %0d",
            frame.describe(),
            index,
            column,
            frame.end_pass
        );
      end else if (column != frame.decision_column[index]) begin
        message = $sformatf(
            "%s: X write %0d goes to column %0d, the model writes back column %0d",
            frame.describe(),
            index,
            column,
            frame.decision_column[index]
        );
      end else if (value !== frame.decision_word[index]) begin
        message = $sformatf(
            "%s: X write %0d to column %0d differs from the model in %0d lanes",
            frame.describe(),
            index,
            column,
            $countones(
                value ^ frame.decision_word[index]
            )
        );
      end
      if (message != "") x_order_failed[slot] = 1'b1;
      return message;
    endfunction

    // X writes still missing when the result of the slot's frame is reported
    function int unsigned x_writes_missing(int unsigned slot);
      if (frame_of[slot] == null || x_order_failed[slot]) return 0;
      if (x_writes[slot] >= frame_of[slot].decision_column.size()) return 0;
      return frame_of[slot].decision_column.size() - x_writes[slot];
    endfunction
  endclass

  // HEX FILES

  // Reads words of 144 lines each (64 hex digits, lane 255 first) until the end of the file.
  function automatic int read_words(string path, ref tb_word words[$]);
    int           handle;
    int           line_count;
    string        line;
    logic [Z-1:0] value;
    tb_word       word;

    handle = $fopen(path, "r");
    if (handle == 0) return -1;
    line_count = 0;
    while (!$feof(
        handle
    )) begin
      line = "";
      if ($fgets(line, handle) == 0) break;
      if (line.len() < 2 || (line[0] == "/" && line[1] == "/")) continue;
      if ($sscanf(line, "%h", value) != 1) continue;
      if (line_count % NUM_COLS == 0) begin
        word = new();
        words.push_back(word);
      end
      word.bits[line_count%NUM_COLS] = value;
      line_count++;
    end
    $fclose(handle);
    if (line_count % NUM_COLS != 0) return -1;
    return line_count / NUM_COLS;
  endfunction

  // Reads the next 144 block lines of an open file into a plane. Returns 0 at the end of the file.
  function automatic bit read_plane(int handle, ref plane_t plane);
    string        line;
    logic [Z-1:0] value;
    int           column;
    column = 0;
    while (column < NUM_COLS) begin
      line = "";
      if ($fgets(line, handle) == 0) return 1'b0;
      if (line.len() < 2 || (line[0] == "/" && line[1] == "/")) continue;
      if ($sscanf(line, "%h", value) != 1) continue;
      plane[column] = value;
      column++;
    end
    return 1'b1;
  endfunction

  // Reads the matrix image into entries, "//" lines are comments.
  function automatic bit read_image(string path, ref matrix_entry_t entries[$]);
    int          handle;
    string       line;
    logic [31:0] value;
    handle = $fopen(path, "r");
    if (handle == 0) return 1'b0;
    while (!$feof(
        handle
    )) begin
      line = "";
      if ($fgets(line, handle) == 0) break;
      if (line.len() >= 2 && line[0] == "/" && line[1] == "/") continue;
      if ($sscanf(line, "%h", value) == 1) entries.push_back(matrix_entry_t'(value));
    end
    $fclose(handle);
    return 1'b1;
  endfunction

  // Reads the 12 table lines (line 3 page type + mode) into the configuration form.
  function automatic bit read_tables(string path, ref llr_tables_t tables);
    int          handle;
    string       line;
    logic [31:0] value;
    int          count;
    handle = $fopen(path, "r");
    if (handle == 0) return 1'b0;
    count = 0;
    while (!$feof(
        handle
    ) && count < 12) begin
      line = "";
      if ($fgets(line, handle) == 0) break;
      if (line.len() >= 2 && line[0] == "/" && line[1] == "/") continue;
      if ($sscanf(line, "%h", value) != 1) continue;
      case (count % 3)
        0:       tables[count/3].hard = value[7:0];
        1:       tables[count/3].soft2 = value[15:0];
        default: tables[count/3].soft3 = value;
      endcase
      count++;
    end
    $fclose(handle);
    return count == 12;
  endfunction

  // TABLES

  // Table sets by kind: 0 reset values, 1 random with the sign of H, 2 random of any sign,
  // 3 maximum magnitude, 4 all zero.
  class tb_tables;
    static function llr_t entry(tb_rng rng, bit negative, bit any_sign);
      int value;
      value = int'(rng.range(0, LLR_MAX));
      if (any_sign) begin
        if (rng.below(2) == 1) value = -value;
      end else if (negative) begin
        value = -value;
      end
      return llr_t'(value);
    endfunction

    static function llr_t pick(tb_rng rng, int unsigned kind, bit negative);
      case (kind)
        3:       return llr_t'(negative ? -LLR_MAX : LLR_MAX);
        4:       return llr_t'(0);
        default: return entry(rng, negative, kind == 2);
      endcase
    endfunction

    static function llr_tables_t make(tb_rng rng, int unsigned kind);
      llr_tables_t tables;
      tables = bs_dec_model::default_tables();
      if (kind == 0) return tables;
      for (int page = 0; page < 4; page++) begin
        for (int i = 0; i < 2; i++) tables[page].hard[i] = pick(rng, kind, i[0]);
        for (int i = 0; i < 4; i++) tables[page].soft2[i] = pick(rng, kind, i[1]);
        for (int i = 0; i < 8; i++) tables[page].soft3[i] = pick(rng, kind, i[2]);
      end
      return tables;
    endfunction
  endclass

  // MATRIX SCHEDULES

  // Builds a valid image of the same code that makes the pipeline wait. Layers are put in an
  // order where neighbours share many columns (the team's order shares none), then edges inside
  // each layer are reordered so that the columns shared with the previous layer come first and
  // those shared with the next layer come last.
  function automatic void hazard_schedule(matrix_entry_t image[$], ref matrix_entry_t result[$]);
    int unsigned   first[NUM_LAYERS];
    int unsigned   size[NUM_LAYERS];
    bit            in_layer[NUM_LAYERS][NUM_COLS];
    int unsigned   order[NUM_LAYERS];
    bit            placed[NUM_LAYERS];
    bit            in_order[NUM_LAYERS][NUM_COLS];
    int unsigned   layer;
    int unsigned   count;
    int unsigned   best;
    int            best_shared;
    int            shared;
    int unsigned   source;
    int unsigned   previous;
    int unsigned   next;
    matrix_entry_t head[$];
    matrix_entry_t middle[$];
    matrix_entry_t tail[$];
    matrix_entry_t entry;

    layer = 0;
    count = 0;
    foreach (in_layer[k, c]) in_layer[k][c] = 1'b0;
    foreach (image[e]) begin
      if (layer == NUM_LAYERS) break;
      if (count == 0) first[layer] = e;
      count++;
      in_layer[layer][image[e].column] = 1'b1;
      if (image[e].last) begin
        size[layer] = count;
        layer++;
        count = 0;
      end
    end

    // layer order, greedy on shared columns
    foreach (placed[k]) placed[k] = 1'b0;
    order[0]  = 0;
    placed[0] = 1'b1;
    for (int position = 1; position < NUM_LAYERS; position++) begin
      best        = 0;
      best_shared = -1;
      for (int k = 0; k < NUM_LAYERS; k++) begin
        if (placed[k]) continue;
        shared = 0;
        for (int c = 0; c < NUM_COLS; c++)
        shared += in_layer[k][c] && in_layer[order[position-1]][c];
        if (shared > best_shared) begin
          best        = k;
          best_shared = shared;
        end
      end
      order[position] = best;
      placed[best]    = 1'b1;
    end
    foreach (in_order[k, c]) in_order[k][c] = in_layer[order[k]][c];

    // edge order inside each layer
    result.delete();
    for (int k = 0; k < NUM_LAYERS; k++) begin
      source   = order[k];
      previous = (k + NUM_LAYERS - 1) % NUM_LAYERS;
      next     = (k + 1) % NUM_LAYERS;
      head.delete();
      middle.delete();
      tail.delete();
      for (int p = 0; p < size[source]; p++) begin
        entry = image[first[source]+p];
        entry.last = 1'b0;
        if (in_order[previous][entry.column]) head.push_back(entry);
        else if (in_order[next][entry.column]) tail.push_back(entry);
        else middle.push_back(entry);
      end
      // the column written last by layer k is the first one read by layer k+1
      tail.sort() with (item.column);
      head.sort() with (in_order[next][item.column] ? 1000 - item.column : 500 - item.column);
      foreach (head[i]) result.push_back(head[i]);
      foreach (middle[i]) result.push_back(middle[i]);
      foreach (tail[i]) result.push_back(tail[i]);
      result[result.size()-1].last = 1'b1;
    end
  endfunction

  // A valid matrix image of random layer sizes, for the all-zero codeword only. Style 0
  // alternates layers of 8 and 48 edges, style 1 fills all 640 entries, style 2 draws sizes. A
  // weight limit trims the layers to that many edges a column and deals the columns out in turn,
  // as the matrix check of the register block requires.
  function automatic void random_matrix(tb_rng rng, int unsigned style, ref matrix_entry_t image[$],
                                        input int unsigned weight_limit = 0);
    int unsigned   size[NUM_LAYERS];
    int unsigned   total;
    int unsigned   columns[NUM_COLS];
    int unsigned   swap;
    int unsigned   pick;
    int unsigned   column;
    bit            taken[NUM_LAYERS][NUM_COLS];
    int unsigned   layer_columns[NUM_LAYERS][$];
    matrix_entry_t entry;

    // layer sizes, at least 144 edges so every column fits
    total = 0;
    for (int k = 0; k < NUM_LAYERS; k++) begin
      case (style)
        0:       size[k] = (k % 2) ? MAX_LAYER_EDGES : MIN_LAYER_EDGES;
        1:       size[k] = MAX_EDGES / NUM_LAYERS;
        default: size[k] = rng.range(MIN_LAYER_EDGES, MAX_LAYER_EDGES);
      endcase
      total += size[k];
    end
    for (int k = 0; total < NUM_COLS; k = (k + 1) % NUM_LAYERS) begin
      if (size[k] < MAX_LAYER_EDGES) begin
        size[k]++;
        total++;
      end
    end
    if (weight_limit != 0) begin
      for (int k = 0; total > NUM_COLS * weight_limit; k = (k + 1) % NUM_LAYERS) begin
        if (size[k] > MIN_LAYER_EDGES) begin
          size[k]--;
          total--;
        end
      end
    end

    // every column once, spread over the layers, then random columns to fill them
    foreach (columns[c]) columns[c] = c;
    for (int c = NUM_COLS - 1; c > 0; c--) begin
      pick          = rng.below(c + 1);
      swap          = columns[c];
      columns[c]    = columns[pick];
      columns[pick] = swap;
    end
    foreach (taken[k, c]) taken[k][c] = 1'b0;
    if (weight_limit != 0) begin
      for (int k = 0, c = 0; k < NUM_LAYERS; k++) begin
        while (layer_columns[k].size() < size[k]) begin
          layer_columns[k].push_back(columns[c]);
          c = (c + 1) % NUM_COLS;
        end
      end
    end else begin
      for (int c = 0, k = 0; c < NUM_COLS; k = (k + 1) % NUM_LAYERS) begin
        if (layer_columns[k].size() < size[k]) begin
          layer_columns[k].push_back(columns[c]);
          taken[k][columns[c]] = 1'b1;
          c++;
        end
      end
    end
    for (int k = 0; k < NUM_LAYERS; k++) begin
      while (layer_columns[k].size() < size[k]) begin
        column = rng.below(NUM_COLS);
        if (!taken[k][column]) begin
          layer_columns[k].push_back(column);
          taken[k][column] = 1'b1;
        end
      end
      for (int p = layer_columns[k].size() - 1; p > 0; p--) begin
        pick                = rng.below(p + 1);
        swap                = layer_columns[k][p];
        layer_columns[k][p] = layer_columns[k][pick];
        layer_columns[k][pick] = swap;
      end
    end

    image.delete();
    for (int k = 0; k < NUM_LAYERS; k++) begin
      foreach (layer_columns[k][p]) begin
        entry.column = COL_W'(layer_columns[k][p]);
        entry.shift  = SHIFT_W'(rng.below(Z));
        entry.last   = p == layer_columns[k].size() - 1;
        image.push_back(entry);
      end
    end
  endfunction

endpackage
