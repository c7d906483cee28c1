package bs_dec_model_pkg;
  import bs_pkg::*;

  // One plane or decoded word of a slot, word c holds block column c, bit j holds lane j
  typedef logic [Z-1:0] plane_t[NUM_COLS];

  // APP magnitude of a channel LLR magnitude on the first touch
  localparam int unsigned CHANNEL_APP[8] = '{0, 1, 2, 3, 5, 7, 10, 14};
  localparam int unsigned CHECK_MAGNITUDE_MAX = 7;  // saturation of |Q| at the check node

  // Bit-exact model of the layered offset min-sum decoder and its LLR mapper.
  //
  // Use:
  //   model = new();
  //   model.load_matrix(path) or model.set_matrix(entries)   matrix image in schedule order
  //   model.set_offset(n), set_early_term(b), set_tables(t)   the cfg_t fields the decoder uses
  //   model.map_planes(h, s1, s2, m, mode, page_type, use_mask)
  //     or model.set_llr(column, lane, value) for every bit   channel LLRs of one frame
  //   model.decode(limit)                                     runs the frame
  //   then read success, iterations, end_pass, x and the trace queues.
  //
  // With keep_decisions set, decode() also lists every edge write-back of passes 0 to end_pass
  // in order, with the column's hard decisions after that pass, which is what an X write made
  // with each APP write carries.
  //
  // decode_planes() does the mapping and the decode in one call. syndrome_weight() and
  // syndrome_zero() take any word and use the loaded matrix. A failed load or a matrix that
  // breaks the commit rules sets matrix_ok to 0 and leaves the reason in matrix_error.
  class bs_dec_model;

    // MATRIX
    bit              matrix_ok;
    string           matrix_error;
    int unsigned     edges;
    int unsigned     edge_column[MAX_EDGES];
    int unsigned     edge_shift[MAX_EDGES];
    int unsigned     layer_first[NUM_LAYERS];
    int unsigned     layer_size[NUM_LAYERS];

    // CONFIGURATION
    int unsigned     offset;
    bit              early_term;
    llr_tables_t     tables;

    // FRAME STATE
    byte             llr[NUM_COLS][Z];
    byte             app[NUM_COLS][Z];
    byte unsigned    rec_min1[NUM_LAYERS][Z];
    byte unsigned    rec_min2[NUM_LAYERS][Z];
    byte unsigned    rec_idx[NUM_LAYERS][Z];
    bit              rec_sign[NUM_LAYERS][Z];  // sign product S of the pass
    bit              sgn[MAX_EDGES][Z];
    bit              touched[NUM_COLS];

    // RESULT OF THE LAST DECODE
    bit              success;
    int unsigned     iterations;  // end_pass / 16 + 1
    int unsigned     end_pass;  // last layer pass t of the frame
    plane_t          x;  // hard decisions after the last pass
    bit              trace_parity[$];  // per pass, 1 when some row had odd parity
    bit              trace_flip[$];  // per pass, 1 when some write flipped a hard decision
    int unsigned     trace_odd_rows[$];  // per pass, rows with odd parity
    int unsigned     trace_flips[$];  // per pass, writes that flipped
    bit              keep_decisions;  // fill the two queues below, off by default
    int unsigned     decision_column[$];  // per edge write-back in pass order, its column
    logic [Z-1:0]    decision_word[$];  // and the hard decisions of that column after the pass
    bit              next_pass_flip;  // the pass after end_pass would flip (state left as at the end)
    int unsigned     next_pass_flips;

    function new();
      matrix_ok    = 1'b0;
      matrix_error = "no matrix loaded";
      edges        = 0;
      offset       = 1;
      early_term   = 1'b1;
      tables       = default_tables();
      keep_decisions = 1'b0;
    endfunction

    // TABLES

    static function llr_tables_t default_tables();
      llr_tables_t result;
      for (int page = 0; page < 4; page++) begin
        result[page].hard  = 8'hC4;
        result[page].soft2 = 16'hEA26;
        result[page].soft3 = 32'hFDCB1345;
      end
      return result;
    endfunction

    // MATRIX LOAD

    // Entries after the one that closes the 16th layer are ignored, as in the commit check.
    function bit set_matrix(matrix_entry_t entries[$]);
      int unsigned layer;
      int unsigned count;
      bit          seen[NUM_COLS];
      bit          used[NUM_COLS];

      matrix_ok    = 1'b0;
      matrix_error = "";
      edges        = 0;
      layer        = 0;
      count        = 0;
      foreach (used[c]) used[c] = 1'b0;
      foreach (seen[c]) seen[c] = 1'b0;

      foreach (entries[e]) begin
        if (layer == NUM_LAYERS || e >= MAX_EDGES) break;
        if (int'(entries[e].column) >= NUM_COLS) begin
          matrix_error = $sformatf("entry %0d names column %0d", e, entries[e].column);
          return 1'b0;
        end
        if (seen[entries[e].column]) begin
          matrix_error =
              $sformatf("entry %0d repeats column %0d in layer %0d", e, entries[e].column, layer);
          return 1'b0;
        end
        seen[entries[e].column] = 1'b1;
        used[entries[e].column] = 1'b1;
        edge_column[e]          = int'(entries[e].column);
        edge_shift[e]           = int'(entries[e].shift);
        if (count == 0) layer_first[layer] = e;
        count++;
        edges++;
        if (entries[e].last) begin
          if (count < MIN_LAYER_EDGES || count > MAX_LAYER_EDGES) begin
            matrix_error = $sformatf("layer %0d has %0d edges", layer, count);
            return 1'b0;
          end
          layer_size[layer] = count;
          layer++;
          count = 0;
          foreach (seen[c]) seen[c] = 1'b0;
        end
      end

      if (layer < NUM_LAYERS) begin
        matrix_error = $sformatf("only %0d layers closed", layer);
        return 1'b0;
      end
      foreach (used[c]) begin
        if (!used[c]) begin
          matrix_error = $sformatf("column %0d is in no layer", c);
          return 1'b0;
        end
      end
      matrix_ok = 1'b1;
      return 1'b1;
    endfunction

    // Reads a matrix image: one entry a line as hex {last, shift, column}, "//" starts a comment.
    function bit load_matrix(string path);
      matrix_entry_t entries[$];
      int            handle;
      string         line;
      int            cut;
      logic [31:0]   value;

      handle = $fopen(path, "r");
      if (handle == 0) begin
        matrix_ok    = 1'b0;
        matrix_error = {"cannot open ", path};
        return 1'b0;
      end
      while (!$feof(
          handle
      )) begin
        line = "";
        if ($fgets(line, handle) == 0) break;
        cut = -1;
        for (int i = 0; i + 1 < line.len(); i++) begin
          if (line[i] == "/" && line[i+1] == "/") begin
            cut = i;
            break;
          end
        end
        if (cut >= 0) line = line.substr(0, cut - 1);
        if ($sscanf(line, "%h", value) == 1) entries.push_back(matrix_entry_t'(value));
      end
      $fclose(handle);
      return set_matrix(entries);
    endfunction

    function matrix_entry_t entry(int unsigned e);
      matrix_entry_t result;
      int unsigned   layer;
      result.column = COL_W'(edge_column[e]);
      result.shift  = SHIFT_W'(edge_shift[e]);
      result.last   = 1'b0;
      for (layer = 0; layer < NUM_LAYERS; layer++) begin
        if (e == layer_first[layer] + layer_size[layer] - 1) result.last = 1'b1;
      end
      return result;
    endfunction

    // CONFIGURATION

    function void set_offset(int unsigned value);
      offset = value;
    endfunction

    function void set_early_term(bit value);
      early_term = value;
    endfunction

    function void set_tables(llr_tables_t value);
      tables = value;
    endfunction

    // LLR MAPPER

    function int map_bit(bit h, bit s1, bit s2, bit m, read_mode_e mode, page_type_e page_type,
                         bit use_mask);
      llr_t value;
      if (use_mask && m) return 0;
      case (mode)
        READ_HARD:  value = tables[page_type].hard[h];
        READ_SOFT2: value = tables[page_type].soft2[{h, s1}];
        default:    value = tables[page_type].soft3[{h, s1, s2}];
      endcase
      return int'(value);
    endfunction

    function void map_planes(plane_t h, plane_t s1, plane_t s2, plane_t m, read_mode_e mode,
                             page_type_e page_type, bit use_mask);
      for (int c = 0; c < NUM_COLS; c++) begin
        for (int j = 0; j < Z; j++) begin
          llr[c][j] =
              byte'(map_bit(h[c][j], s1[c][j], s2[c][j], m[c][j], mode, page_type, use_mask));
        end
      end
    endfunction

    function void set_llr(int unsigned column, int unsigned lane, int value);
      llr[column][lane] = byte'(value);
    endfunction

    function int get_llr(int unsigned column, int unsigned lane);
      return int'(llr[column][lane]);
    endfunction

    // ARITHMETIC

    // APP value of a channel LLR on its first touch. A table entry of -8 enters as -7 would.
    static function int compand(int value);
      int unsigned magnitude;
      magnitude = (value < 0) ? -value : value;
      if (magnitude > 7) magnitude = 7;
      return (value < 0) ? -int'(CHANNEL_APP[magnitude]) : int'(CHANNEL_APP[magnitude]);
    endfunction

    static function int sat6(int value);
      if (value > APP_MAX) return APP_MAX;
      if (value < -APP_MAX) return -APP_MAX;
      return value;
    endfunction

    static function bit hd(int value);
      return value < 0;
    endfunction

    // The offset never takes a nonzero magnitude below 1.
    function int message(int unsigned magnitude, bit negative);
      int mag;
      if (magnitude > offset) mag = int'(magnitude - offset);
      else mag = (magnitude != 0) ? 1 : 0;
      return negative ? -mag : mag;
    endfunction

    // One layer pass t on the frame state. Returns the odd-parity rows and the flipped writes.
    function void run_pass(int unsigned t, bit record, output int unsigned odd_rows,
                           output int unsigned flips);
      int unsigned layer;
      int unsigned iteration;
      int unsigned first;
      int unsigned degree;
      int          column[MAX_LAYER_EDGES];
      int          shift[MAX_LAYER_EDGES];
      bit          fresh[MAX_LAYER_EDGES];
      int          lane[MAX_LAYER_EDGES];
      int          a[MAX_LAYER_EDGES];
      int          q[MAX_LAYER_EDGES];
      int unsigned min1;
      int unsigned min2;
      int unsigned idx;
      int unsigned magnitude;
      bit          parity;
      bit          sign_q;
      int          r_old;
      int          r_new;
      int          updated;
      bit          sign_r;
      bit          previous_hd;
      bit          nonzero;
      logic [Z-1:0] word;

      layer     = t % NUM_LAYERS;
      iteration = t / NUM_LAYERS;
      first     = layer_first[layer];
      degree    = layer_size[layer];
      odd_rows  = 0;
      flips     = 0;

      for (int p = 0; p < degree; p++) begin
        column[p] = edge_column[first+p];
        shift[p]  = edge_shift[first+p];
        fresh[p]  = (iteration == 0) && !touched[column[p]];
      end

      for (int r = 0; r < Z; r++) begin
        // check-node inputs
        min1   = CHECK_MAGNITUDE_MAX;
        min2   = CHECK_MAGNITUDE_MAX;
        idx    = 0;
        parity = 1'b0;
        sign_q = 1'b0;
        for (int p = 0; p < degree; p++) begin
          lane[p] = (r + shift[p]) % Z;
          a[p]    = fresh[p] ? compand(int'(llr[column[p]][lane[p]])) : int'(app[column[p]][lane[p]]);
          parity ^= hd(a[p]);
          if (iteration == 0) begin
            r_old = 0;
          end else begin
            r_old = message(
                (p == int'(rec_idx[layer][r])) ? int'(rec_min2[layer][r])
                            : int'(rec_min1[layer][r]),
                sgn[first+p][r]
            );
          end
          q[p] = sat6(a[p] - r_old);
          magnitude = (q[p] < 0) ? -q[p] : q[p];
          if (magnitude > CHECK_MAGNITUDE_MAX) magnitude = CHECK_MAGNITUDE_MAX;

          // self-correction: a message whose sign changed since the last iteration enters as 0
          if (iteration != 0) begin
            previous_hd = rec_sign[layer][r] ^ sgn[first+p][r];
            nonzero = (p == int'(rec_idx[layer][r])) ? rec_min1[layer][r] != 0 :
                rec_min2[layer][r] != 0;
            if (nonzero && hd(q[p]) != previous_hd) magnitude = 0;
          end
          if (magnitude < min1) begin
            min2 = min1;
            min1 = magnitude;
            idx  = p;
          end else if (magnitude < min2) begin
            min2 = magnitude;
          end
          sign_q ^= hd(q[p]);
        end
        if (parity) odd_rows++;

        // check-node outputs and write-back
        for (int p = 0; p < degree; p++) begin
          sign_r  = sign_q ^ hd(q[p]);
          r_new   = message((p == idx) ? min2 : min1, sign_r);
          updated = sat6(q[p] + r_new);
          if (hd(updated) != hd(a[p])) flips++;
          app[column[p]][lane[p]] = byte'(updated);
          sgn[first+p][r]         = sign_r;
        end
        rec_min1[layer][r] = byte'(min1);
        rec_min2[layer][r] = byte'(min2);
        rec_idx[layer][r]  = byte'(idx);
        rec_sign[layer][r] = sign_q;
      end

      for (int p = 0; p < degree; p++) begin
        touched[column[p]] = 1'b1;
        if (record) begin
          for (int j = 0; j < Z; j++) word[j] = hd(int'(app[column[p]][j]));
          decision_column.push_back(column[p]);
          decision_word.push_back(word);
        end
      end
    endfunction

    // DECODE

    // Runs one frame on the LLRs held in llr, with the iteration limit of the dispatch (1 to 63).
    function void decode(int unsigned limit);
      int unsigned odd_rows;
      int unsigned flips;
      int unsigned ok_run;
      int unsigned last_pass;
      int unsigned next_layer;
      byte         app_saved[NUM_COLS][Z];
      byte unsigned min1_saved[Z];
      byte unsigned min2_saved[Z];
      byte unsigned idx_saved[Z];
      bit          sign_saved[Z];
      bit          sgn_saved[MAX_LAYER_EDGES][Z];
      bit          touched_saved[NUM_COLS];

      trace_parity.delete();
      trace_flip.delete();
      trace_odd_rows.delete();
      trace_flips.delete();
      decision_column.delete();
      decision_word.delete();
      foreach (touched[c]) touched[c] = 1'b0;
      success  = 1'b0;
      ok_run   = 0;
      end_pass = 0;
      if (limit == 0) limit = 1;
      last_pass = NUM_LAYERS * limit - 1;

      // layer passes
      for (int unsigned t = 0; t <= last_pass; t++) begin
        run_pass(t, keep_decisions, odd_rows, flips);
        trace_odd_rows.push_back(odd_rows);
        trace_flips.push_back(flips);
        trace_parity.push_back(odd_rows != 0);
        trace_flip.push_back(flips != 0);
        ok_run = (odd_rows == 0 && flips == 0) ? ok_run + 1 : 0;
        end_pass = t;
        if (ok_run >= NUM_LAYERS && early_term) break;
      end
      success    = ok_run >= NUM_LAYERS;
      iterations = end_pass / NUM_LAYERS + 1;

      // decoded word
      for (int c = 0; c < NUM_COLS; c++) begin
        for (int j = 0; j < Z; j++) x[c][j] = hd(int'(app[c][j]));
      end

      // look one pass ahead, then put the state back
      next_layer = (end_pass + 1) % NUM_LAYERS;
      app_saved = app;
      touched_saved = touched;
      min1_saved = rec_min1[next_layer];
      min2_saved = rec_min2[next_layer];
      idx_saved = rec_idx[next_layer];
      sign_saved = rec_sign[next_layer];
      for (int p = 0; p < layer_size[next_layer]; p++)
      sgn_saved[p] = sgn[layer_first[next_layer]+p];
      run_pass(end_pass + 1, 1'b0, odd_rows, flips);
      next_pass_flips = flips;
      next_pass_flip = flips != 0;
      app = app_saved;
      touched = touched_saved;
      rec_min1[next_layer] = min1_saved;
      rec_min2[next_layer] = min2_saved;
      rec_idx[next_layer] = idx_saved;
      rec_sign[next_layer] = sign_saved;
      for (int p = 0; p < layer_size[next_layer]; p++)
      sgn[layer_first[next_layer]+p] = sgn_saved[p];
    endfunction

    function void decode_planes(plane_t h, plane_t s1, plane_t s2, plane_t m, read_mode_e mode,
                                page_type_e page_type, bit use_mask, int unsigned limit);
      map_planes(h, s1, s2, m, mode, page_type, use_mask);
      decode(limit);
    endfunction

    // Layer position (0 to 15) of the pass that ended the last frame.
    function int unsigned end_layer();
      return end_pass % NUM_LAYERS;
    endfunction

    // SYNDROME

    // Unsatisfied check rows of a word under the loaded matrix.
    function int unsigned syndrome_weight(plane_t word);
      int unsigned weight;
      logic [Z-1:0] rows;
      logic [Z-1:0] rotated;
      int unsigned s;
      weight = 0;
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        rows = '0;
        for (int p = 0; p < layer_size[layer]; p++) begin
          // row r takes lane (r + s) mod Z, so rotate right by s
          s = edge_shift[layer_first[layer]+p] % Z;
          rotated = (s == 0) ? word[edge_column[layer_first[layer]+p]]
              : ((word[edge_column[layer_first[layer]+p]] >> s)
                 | (word[edge_column[layer_first[layer]+p]] << (Z - s)));
          rows ^= rotated;
        end
        weight += $countones(rows);
      end
      return weight;
    endfunction

    function bit syndrome_zero(plane_t word);
      return syndrome_weight(word) == 0;
    endfunction

  endclass

endpackage
