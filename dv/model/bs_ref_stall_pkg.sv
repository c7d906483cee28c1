package bs_ref_stall_pkg;
  import bs_pkg::*;

  // Decoder hazard stalls of one frame that starts while the decoder is idle, by the hazard
  // timing of the specification. Cycles count from the accepted start, whose first edge is at
  // the head of the queue four cycles later.
  function automatic longint unsigned isolated_frame_stalls(
      matrix_entry_t image[MAX_EDGES], int unsigned end_pass, int unsigned limit);
    int unsigned     column[NUM_LAYERS][$];
    int unsigned     layer = 0;
    longint          free_from[NUM_COLS];  // first cycle an edge of the column may issue
    bit              record_write[longint];
    longint          head = 4;  // cycle the next edge is at the head
    longint          previous_last = -1000;
    longint          previous_size = 0;
    longint          first_issue = 0;
    longint          record_ready = 0;
    longint          deadline = -1;  // last cycle a pass after the ending pass may start
    longint          issue[$];
    longint          earliest;
    longint          stalls = 0;
    int unsigned     last_pass = NUM_LAYERS * limit - 1;
    bit              early = end_pass < last_pass;
    bit              learned = 1'b0;

    // layers of the image
    for (int e = 0; e < MAX_EDGES && layer < NUM_LAYERS; e++) begin
      column[layer].push_back(image[e].column);
      if (image[e].last) layer++;
    end
    foreach (free_from[c]) free_from[c] = 0;

    for (int unsigned t = 0; t <= last_pass; t++) begin
      int unsigned k = t % NUM_LAYERS;
      longint      size = column[k].size();

      // record of a pass of iteration 1 or later, read in four cycles the RAM is not written
      if (t >= NUM_LAYERS) begin
        longint      read = first_issue + 3;
        int unsigned reads = 0;
        while (reads < 4) begin
          if (!record_write.exists(read)) reads++;
          read++;
        end
        record_ready = read;
      end

      issue.delete();
      for (int p = 0; p < size; p++) begin
        earliest = (head > free_from[column[k][p]]) ? head : free_from[column[k][p]];
        if (p + 1 == size && earliest < previous_last + previous_size)
          earliest = previous_last + previous_size;
        if (p == 0 && t >= NUM_LAYERS && earliest < record_ready) earliest = record_ready;

        // After the ending pass only passes that start by the deadline are issued. The frame
        // stops in the cycle after it, which is not counted.
        if (p == 0 && deadline >= 0 && earliest > deadline) begin
          if (deadline + 1 > head) stalls += deadline + 1 - head;
          return longint'(stalls);
        end
        stalls += earliest - head;
        issue.push_back(earliest);
        head = earliest + 1;
      end

      // marks, record write and the end of the pass
      for (int p = 0; p < size; p++) free_from[column[k][p]] = issue[size-1] + 12 + longint'(p);
      for (longint w = 9; w <= 12; w++) record_write[issue[size-1]+w] = 1'b1;
      first_issue = issue[0];
      previous_last = issue[size-1];
      previous_size = size;
      if (!learned && k == NUM_LAYERS - 1) begin
        head = previous_last + 3;
        learned = 1'b1;
      end
      if (early && t == end_pass) deadline = previous_last + size + 11;
    end
    return longint'(stalls);
  endfunction

endpackage
