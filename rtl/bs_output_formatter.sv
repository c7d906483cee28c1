// Output formatter: CRC-32 check of the X plane and the output packet of each job.
module bs_output_formatter
  import bs_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    bs_drain_if.formatter        drain,
    bs_slot_if.client            slot,
    output logic                 m_tvalid,
    input  logic                 m_tready,
    output logic [   BEAT_W-1:0] m_tdata,
    output logic                 m_tlast,
    output logic [    TAG_W-1:0] m_tid,
    output logic                 m_tuser,
    output logic [NUM_STATS-1:0] stat_event   // CRC_FAILS
);

  // Three words cover the four cycles from releasing a word to using its refill. Below Z = 128 a
  // FIFO entry gathers the columns of one beat, so the information block leaves 16 bytes a beat
  // at every Z.
  localparam int unsigned FIFO_DEPTH = 3;
  localparam int unsigned ENTRY_W = (Z > BEAT_W) ? Z : BEAT_W;
  localparam int unsigned PARTS = (Z < BEAT_W) ? BEAT_W / Z : 1;  // columns an entry gathers
  localparam int unsigned PART_W = (PARTS > 1) ? $clog2(PARTS) : 1;
  localparam bit SPLIT = Z > BEAT_W;  // a column leaves as two beats
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned FIFO_BEATS = SPLIT ? 2 * FIFO_DEPTH : FIFO_DEPTH;
  localparam int unsigned BEAT_COUNT_W = $clog2(DATA_BEATS + 2);
  localparam logic [BEAT_COUNT_W-1:0] STATUS_BEAT = BEAT_COUNT_W'(DATA_BEATS);
  localparam logic [BEAT_COUNT_W-1:0] LAST_DATA_BEAT = BEAT_COUNT_W'(DATA_BEATS - 1);

  // An information block followed by its CRC-32, little-endian, leaves this constant in the CRC
  // register, so the check compares one register against it instead of against bytes 4092 to 4095.
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB20E3;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_CRC,
    ST_SEND
  } state_e;

  state_e                   state_q;
  drain_op_e                op_q;
  logic      [SLOT_W-1:0]   slot_q;
  cpl_t                     cpl_q;
  key_t                     key_q;

  logic                     accept;
  logic                     crc_done;
  logic                     status_sent;

  assign drain.cmd_ready = state_q == ST_IDLE;
  assign accept = drain.cmd_valid && drain.cmd_ready;

  // COMMAND
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (accept) begin
            state_q <= (drain.cmd_op == DRAIN_CRC_CHECK) ? ST_CRC : ST_SEND;
          end
        end
        ST_CRC: begin
          if (crc_done) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          if (status_sent) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_q   <= DRAIN_SEND_STATUS;
      slot_q <= '0;
    end else if (accept) begin
      op_q   <= drain.cmd_op;
      slot_q <= drain.cmd_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      cpl_q <= drain.cmd_cpl;
      key_q <= drain.cmd_key;
    end
  end

  // X READS
  logic                     reading;
  logic                     read_fire;
  logic [        COL_W-1:0] read_column_q;
  logic [FIFO_COUNT_W-1:0]  reserved_q;  // entries read into and not yet consumed
  logic [      PART_W-1:0]  read_part_q;
  logic [ SLOT_RD_LAT-1:0]  returning_q;
  logic                     pop;

  assign reading = state_q == ST_CRC || (state_q == ST_SEND && op_q == DRAIN_SEND_DATA);
  assign read_fire = reading && 32'(read_column_q) < INFO_COLS &&
      (32'(reserved_q) < FIFO_DEPTH || read_part_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_column_q <= '0;
      reserved_q    <= '0;
      returning_q   <= '0;
    end else begin
      returning_q <= {returning_q[SLOT_RD_LAT-2:0], read_fire};
      if (accept) begin
        read_column_q <= '0;
      end else if (read_fire) begin
        read_column_q <= read_column_q + 1'b1;
      end
      reserved_q <= reserved_q + FIFO_COUNT_W'(read_fire && read_part_q == '0) - FIFO_COUNT_W'(pop);
    end
  end

  // Every packet reads a whole number of entries, so the part counters return to zero by
  // themselves.
  if (PARTS > 1) begin : g_read_part
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_part_q <= '0;
      end else if (read_fire) begin
        read_part_q <= read_part_q + 1'b1;
      end
    end
  end else begin : g_read_whole
    assign read_part_q = '0;
  end

  // The port is held idle while reset is low, as the read state is unknown before the first
  // reset edge.
  assign slot.en = read_fire && rst_n;
  assign slot.we = 1'b0;
  assign slot.slot = slot_q;
  assign slot.planes = NUM_PLANES'(1) << PLANE_X;
  assign slot.addr = read_column_q;
  assign slot.wdata = '0;

  // READ-AHEAD FIFO
  logic [FIFO_DEPTH-1:0][ENTRY_W-1:0] fifo_q;
  logic [      PART_W-1:0]      write_part_q;
  logic                         entry_done;
  logic [  FIFO_PTR_W-1:0]      write_pointer_q;
  logic [  FIFO_BEATS-1:0]      head_select_q;  // one-hot beat at the head
  logic [FIFO_COUNT_W-1:0]      filled_q;
  logic                         half_q;
  logic                         head_valid;
  logic [      BEAT_W-1:0]      head_beat;
  logic                         consume;

  function automatic logic [FIFO_PTR_W-1:0] next_pointer(logic [FIFO_PTR_W-1:0] pointer);
    return (32'(pointer) == FIFO_DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  assign head_valid = filled_q != '0;

  // The head beat is chosen by a one-hot register and not by the pointer and half, because the
  // CRC's data term behind this multiplexer is one of the longest paths of the block.
  if (SPLIT) begin : g_head_half
    always_comb begin
      head_beat = '0;
      for (int beat = 0; beat < FIFO_BEATS; beat++) begin
        head_beat |= fifo_q[beat/2][BEAT_W*(beat%2)+:BEAT_W] & {BEAT_W{head_select_q[beat]}};
      end
    end
  end else begin : g_head_whole
    always_comb begin
      head_beat = '0;
      for (int beat = 0; beat < FIFO_BEATS; beat++) begin
        head_beat |= fifo_q[beat] & {BEAT_W{head_select_q[beat]}};
      end
    end
  end

  assign pop = consume && (half_q || !SPLIT);
  assign entry_done = returning_q[SLOT_RD_LAT-1] && 32'(write_part_q) == PARTS - 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      head_select_q   <= FIFO_BEATS'(1);
      filled_q        <= '0;
      half_q          <= 1'b0;
    end else begin
      if (entry_done) begin
        write_pointer_q <= next_pointer(write_pointer_q);
      end
      if (consume) begin
        head_select_q <= {head_select_q[FIFO_BEATS-2:0], head_select_q[FIFO_BEATS-1]};
      end
      if (consume && SPLIT) begin
        half_q <= !half_q;
      end
      filled_q <= filled_q + FIFO_COUNT_W'(entry_done) - FIFO_COUNT_W'(pop);
    end
  end

  if (PARTS > 1) begin : g_write_part
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_part_q <= '0;
      end else if (returning_q[SLOT_RD_LAT-1]) begin
        write_part_q <= write_part_q + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (returning_q[SLOT_RD_LAT-1]) begin
        fifo_q[write_pointer_q][Z*write_part_q+:Z] <= slot.rdata[PLANE_X];
      end
    end
  end else begin : g_write_whole
    assign write_part_q = '0;

    always_ff @(posedge clk) begin
      if (returning_q[SLOT_RD_LAT-1]) begin
        fifo_q[write_pointer_q] <= ENTRY_W'(slot.rdata[PLANE_X]);
      end
    end
  end

  // BEAT SEQUENCE
  logic [BEAT_COUNT_W-1:0] beat_q;  // next beat of the packet, the status beat after the data
  logic                    out_valid_q;
  logic                    out_last_q;
  logic                    out_load;
  logic                    load_data;
  logic                    load_ones;
  logic                    load_status;

  assign out_load = !out_valid_q || m_tready;
  assign load_data = state_q == ST_SEND && op_q == DRAIN_SEND_DATA && beat_q < STATUS_BEAT &&
      head_valid && out_load;
  assign load_ones = state_q == ST_SEND && op_q == DRAIN_SEND_ERASED && beat_q < STATUS_BEAT &&
      out_load;
  assign load_status = state_q == ST_SEND && beat_q == STATUS_BEAT && out_load;
  assign consume = (state_q == ST_CRC && head_valid) || load_data;
  assign status_sent = out_valid_q && m_tready && out_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (accept) begin
      beat_q <= (drain.cmd_op == DRAIN_SEND_STATUS) ? STATUS_BEAT : '0;
    end else if (consume || load_ones || load_status) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // CRC CHECK
  logic [31:0] crc;
  logic        crc_last;

  bs_crc32_128 u_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (accept),
      .in_valid(state_q == ST_CRC && consume),
      .in_last (beat_q == LAST_DATA_BEAT),
      .in_data (head_beat),
      .out_last(crc_last),
      .crc     (crc)
  );

  assign crc_done = state_q == ST_CRC && crc_last;

  // OUTPUT REGISTER
  logic [BEAT_W-1:0] out_data_q;
  logic              out_user_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_user_q  <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= load_data || load_ones || load_status;
      out_last_q  <= load_status;
      out_user_q  <= load_status;
    end
  end

  always_ff @(posedge clk) begin
    if (load_data) begin
      out_data_q <= head_beat;
    end else if (load_ones) begin
      out_data_q <= '1;
    end else if (load_status) begin
      out_data_q <= BEAT_W'({key_q, cpl_q});
    end
  end

  // Valid is cut by reset in the same cycle, so nothing transfers while reset is sampled low.
  assign m_tvalid = out_valid_q && rst_n;
  assign m_tdata = out_data_q;
  assign m_tlast = out_last_q;
  assign m_tuser = out_user_q;
  assign m_tid = cpl_q.tag;

  // COMPLETION
  logic              done_q;
  logic              crc_ok_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q     <= 1'b0;
      crc_ok_q   <= 1'b0;
      stat_event <= '0;
    end else begin
      done_q                     <= crc_done || (state_q == ST_SEND && status_sent);
      crc_ok_q                   <= crc_done && crc == CRC_RESIDUE;
      stat_event                 <= '0;
      stat_event[STAT_CRC_FAILS] <= crc_done && crc != CRC_RESIDUE;
    end
  end

  assign drain.done_valid = done_q;
  assign drain.done_slot = slot_q;
  assign drain.done_crc_ok = crc_ok_q;

endmodule
