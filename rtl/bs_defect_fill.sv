// Read bursts of the miss-status registers, with the entry checks and CRC-16 run per register.
module bs_defect_fill
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned RAM_ADDR_W = 11
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // allocation
    input  logic                          alloc_valid,
    input  logic [            MSHR_W-1:0] alloc_mshr,
    input  entry_addr_t                   alloc_addr,
    input  logic [            LINE_W-1:0] alloc_line,
    // read address
    output logic                          arvalid,
    input  logic                          arready,
    output logic [          AXI_ID_W-1:0] arid,
    output logic [        AXI_ADDR_W-1:0] araddr,
    // read data
    input  logic                          rvalid,
    output logic                          rready,
    input  logic [          AXI_ID_W-1:0] rid,
    input  logic [        AXI_DATA_W-1:0] rdata,
    input  logic [                   1:0] rresp,
    input  logic                          rlast,
    // line RAM writes
    output logic                          ram_write,
    output logic [        RAM_ADDR_W-1:0] ram_addr,
    output logic [        AXI_DATA_W-1:0] ram_data,
    // fill end
    output logic                          done,
    output logic [            MSHR_W-1:0] done_mshr,
    output logic                          done_bad,
    output logic                          done_corrupt,  // dropped by its checks, every beat OKAY
    output logic [            LINE_W-1:0] done_line
);

  localparam int unsigned CRC_LSB = 112;
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(ENTRY_BEATS - 1);

  // REGISTER STATE
  logic        [NUM_MSHRS-1:0]                   active_q;
  logic        [NUM_MSHRS-1:0]                   ar_pending_q;
  logic        [NUM_MSHRS-1:0]                   ar_sent_q;
  logic        [NUM_MSHRS-1:0]                   all_received_q;
  entry_addr_t [NUM_MSHRS-1:0]                   addr_q;
  logic        [NUM_MSHRS-1:0][      LINE_W-1:0] line_q;
  logic        [NUM_MSHRS-1:0][BEAT_INDEX_W-1:0] beat_q;  // beats accepted
  logic        [NUM_MSHRS-1:0]                   bad_q;
  logic        [NUM_MSHRS-1:0]                   error_q;  // a beat not OKAY or RLAST misplaced
  logic        [NUM_MSHRS-1:0]                   header_valid_q;
  logic        [NUM_MSHRS-1:0][SLOT_COUNT_W-1:0] count_q;
  logic        [NUM_MSHRS-1:0][  POSITION_W-1:0] last_position_q;
  logic        [NUM_MSHRS-1:0][       CRC16_W-1:0] stored_crc_q;
  logic        [NUM_MSHRS-1:0][       CRC16_W-1:0] crc_q;

  // READ ADDRESS
  logic              ar_valid_q;
  logic [MSHR_W-1:0] ar_id_q;
  logic              ar_load;
  logic [MSHR_W-1:0] ar_next;
  logic              ar_any;

  always_comb begin
    ar_any  = 1'b0;
    ar_next = '0;
    for (int index = NUM_MSHRS - 1; index >= 0; index--) begin
      if (ar_pending_q[index]) begin
        ar_any  = 1'b1;
        ar_next = MSHR_W'(index);
      end
    end
  end

  assign ar_load = ar_any && (!ar_valid_q || arready);
  assign arvalid = ar_valid_q && rst_n;
  assign arid = AXI_ID_W'(ar_id_q);
  assign araddr = {addr_q[ar_id_q], ENTRY_STRIDE_LOG2'(0)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_id_q <= ar_next;
    end else if (arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  // READ DATA ACCEPT
  // Beats of an ID with no burst in flight are taken and dropped.
  logic                    take;
  logic                    own_beat;
  logic                    r_valid_q;
  logic [      MSHR_W-1:0] r_mshr_q;
  logic [BEAT_INDEX_W-1:0] r_beat_q;
  logic [  AXI_DATA_W-1:0] r_data_q;
  logic                    r_error_q;

  assign rready = rst_n;
  assign take = rvalid && rready;
  assign own_beat = take && active_q[rid] && ar_sent_q[rid] && !all_received_q[rid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= own_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (own_beat) begin
      r_mshr_q  <= MSHR_W'(rid);
      r_beat_q  <= beat_q[rid];
      r_data_q  <= rdata;
      r_error_q <= rresp != AXI_RESP_OKAY || rlast != (beat_q[rid] == LAST_BEAT);
    end
  end

  // LINE WRITE
  assign ram_write = r_valid_q;
  assign ram_addr = RAM_ADDR_W'(line_q[r_mshr_q]) * RAM_ADDR_W'(ENTRY_BEATS) + RAM_ADDR_W'(r_beat_q);
  assign ram_data = r_data_q;

  // ENTRY CHECKS
  entry_header_t                          header;
  slot_beat_t                             slot_beat;
  logic                                   header_bad;
  logic                                   slots_bad;
  logic          [ENTRY_SLOT_W+1:0]       first_slot;

  assign header = entry_header_t'(r_data_q);
  assign slot_beat = slot_beat_t'(r_data_q);
  assign header_bad = 32'(header.count) > ENTRY_SLOTS || 32'(header.next_column) >= NUM_COLS;
  assign first_slot = (ENTRY_SLOT_W + 2)'(r_beat_q - 1'b1) * (ENTRY_SLOT_W + 2)'(SLOTS_PER_BEAT);

  always_comb begin
    logic [POSITION_W-1:0] previous;
    logic [ENTRY_SLOT_W+1:0] slot_index;
    slots_bad = 1'b0;
    previous  = last_position_q[r_mshr_q];
    for (int index = 0; index < SLOTS_PER_BEAT; index++) begin
      slot_index = first_slot + (ENTRY_SLOT_W + 2)'(index);
      if ((SLOT_COUNT_W + 1)'(slot_index) < (SLOT_COUNT_W + 1)'(count_q[r_mshr_q])) begin
        if (32'(slot_beat[index].position) >= CODE_BITS) begin
          slots_bad = 1'b1;
        end
        if (slot_index != '0 && slot_beat[index].position <= previous) begin
          slots_bad = 1'b1;
        end
      end
      previous = slot_beat[index].position;
    end
  end

  // CRC DATA TERM
  // The data term is shared, because only one beat arrives a cycle. The CRC field of the header is
  // taken as zero.
  logic [AXI_DATA_W-1:0] crc_data;
  logic [     CRC16_W-1:0] data_term;
  logic [     CRC16_W-1:0] data_term_q;
  logic                  term_valid_q;
  logic                  term_last_q;
  logic [    MSHR_W-1:0] term_mshr_q;

  always_comb begin
    crc_data = r_data_q;
    if (r_beat_q == '0) begin
      crc_data[CRC_LSB+:CRC16_W] = '0;
    end
    for (int result_bit = 0; result_bit < CRC16_W; result_bit++) begin
      data_term[result_bit] = ^(CRC16_DATA_MATRIX[result_bit] & crc_data);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
      term_last_q  <= 1'b0;
    end else begin
      term_valid_q <= r_valid_q;
      term_last_q  <= r_valid_q && r_beat_q == LAST_BEAT;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      data_term_q <= data_term;
      term_mshr_q <= r_mshr_q;
    end
  end

  logic [CRC16_W-1:0] state_term;

  always_comb begin
    for (int result_bit = 0; result_bit < CRC16_W; result_bit++) begin
      state_term[result_bit] = ^(CRC16_STATE_MATRIX[result_bit] & crc_q[term_mshr_q]);
    end
  end

  // FILL END
  // The last beat's CRC term lands one cycle after the beat, the CRC-16 is compared a cycle later
  // and the verdict is registered before it reaches the tag stage.
  logic              check_q;
  logic [MSHR_W-1:0] check_mshr_q;
  logic              check_bad;
  logic              done_q;
  logic [MSHR_W-1:0] done_mshr_q;
  logic              done_bad_q;
  logic              done_corrupt_q;
  logic [LINE_W-1:0] done_line_q;

  assign check_bad = bad_q[check_mshr_q] ||
      (header_valid_q[check_mshr_q] && crc_q[check_mshr_q] != stored_crc_q[check_mshr_q]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      check_q <= term_valid_q && term_last_q;
      done_q  <= check_q;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid_q && term_last_q) begin
      check_mshr_q <= term_mshr_q;
    end
    if (check_q) begin
      done_mshr_q <= check_mshr_q;
      done_bad_q  <= check_bad;
      done_corrupt_q <= check_bad && !error_q[check_mshr_q];
      done_line_q <= line_q[check_mshr_q];
    end
  end

  assign done = done_q;
  assign done_mshr = done_mshr_q;
  assign done_bad = done_bad_q;
  assign done_corrupt = done_corrupt_q;
  assign done_line = done_line_q;

  // UNUSED FIELDS
  logic unused_fields;

  assign unused_fields = ^header;

  // REGISTER UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= '0;
      ar_pending_q <= '0;
      ar_sent_q <= '0;
      all_received_q <= '0;
    end else begin
      if (done_q) begin
        active_q[done_mshr_q] <= 1'b0;
        ar_sent_q[done_mshr_q] <= 1'b0;
        all_received_q[done_mshr_q] <= 1'b0;
      end
      if (ar_load) begin
        ar_pending_q[ar_next] <= 1'b0;
      end
      if (arvalid && arready) begin
        ar_sent_q[ar_id_q] <= 1'b1;
      end
      if (own_beat && beat_q[rid] == LAST_BEAT) begin
        all_received_q[rid] <= 1'b1;
      end
      if (alloc_valid) begin
        active_q[alloc_mshr] <= 1'b1;
        ar_pending_q[alloc_mshr] <= 1'b1;
      end
    end
  end

  // The address and line of an allocation are written a cycle late, which keeps the tag stage's
  // decision off their enables. The read address is issued two cycles after the allocation at the
  // earliest, and read data cannot come before it.
  logic                     alloc_write_q;
  logic        [MSHR_W-1:0] alloc_mshr_q;
  entry_addr_t              alloc_addr_q;
  logic        [LINE_W-1:0] alloc_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_write_q <= 1'b0;
    end else begin
      alloc_write_q <= alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    alloc_mshr_q <= alloc_mshr;
    alloc_addr_q <= alloc_addr;
    alloc_line_q <= alloc_line;
  end

  // Per-register check state is set up again when its fill ends, so an allocation only writes the
  // address and the line.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        beat_q[mshr]  <= '0;
        bad_q[mshr]   <= 1'b0;
        error_q[mshr] <= 1'b0;
        crc_q[mshr]   <= CRC16_INITIAL;
      end
    end else begin
      if (own_beat) begin
        beat_q[rid] <= beat_q[rid] + 1'b1;
      end
      if (r_valid_q && (r_error_q || (r_beat_q == '0 && header.valid && header_bad) ||
                        (r_beat_q != '0 && header_valid_q[r_mshr_q] && slots_bad))) begin
        bad_q[r_mshr_q] <= 1'b1;
      end
      if (r_valid_q && r_error_q) begin
        error_q[r_mshr_q] <= 1'b1;
      end
      if (term_valid_q) begin
        crc_q[term_mshr_q] <= state_term ^ data_term_q;
      end
      if (done_q) begin
        beat_q[done_mshr_q]  <= '0;
        bad_q[done_mshr_q]   <= 1'b0;
        error_q[done_mshr_q] <= 1'b0;
        crc_q[done_mshr_q]   <= CRC16_INITIAL;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      if (r_beat_q == '0) begin
        header_valid_q[r_mshr_q] <= header.valid;
        count_q[r_mshr_q] <= header.count;
        stored_crc_q[r_mshr_q] <= header.crc;
      end else begin
        last_position_q[r_mshr_q] <= slot_beat[SLOTS_PER_BEAT-1].position;
      end
    end
    if (alloc_write_q) begin
      addr_q[alloc_mshr_q] <= alloc_addr_q;
      line_q[alloc_mshr_q] <= alloc_line_q;
    end
  end

endmodule
