// Output stream, command and read-ahead rules of the output formatter.
module bs_output_formatter_checker
  import bs_pkg::*;
#(
    parameter int unsigned FIFO_COUNT_W = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cmd_valid,
    input logic                    cmd_ready,
    input logic [             1:0] cmd_op,
    input logic [      SLOT_W-1:0] cmd_slot,
    input logic [             1:0] op,            // command being served
    input logic                    done_valid,
    input logic                    crc_busy,
    input logic                    m_tvalid,
    input logic                    m_tready,
    input logic [      BEAT_W-1:0] m_tdata,
    input logic                    m_tlast,
    input logic [       TAG_W-1:0] m_tid,
    input logic                    m_tuser,
    input logic                    slot_en,
    input logic                    slot_we,
    input logic [  NUM_PLANES-1:0] slot_planes,
    input logic [FIFO_COUNT_W-1:0] filled,
    input logic [FIFO_COUNT_W-1:0] reserved,
    input logic                    pop
);

  // The check reads 128 words and takes two cycles a word, so it ends well within this bound.
  localparam int unsigned CRC_WATCHDOG = 4 * INFO_COLS;

  // RESET
  no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_tvalid)
  else $error("output valid while reset is low");

  // STREAM RULES
  logic [BEAT_W+TAG_W+1:0] output_beat;
  logic [BEAT_W+TAG_W+1:0] stalled_beat_q;
  logic                    stalled_q;

  assign output_beat = {m_tdata, m_tlast, m_tuser, m_tid};

  always_ff @(posedge clk) begin
    stalled_q      <= rst_n && m_tvalid && !m_tready;
    stalled_beat_q <= output_beat;
  end

  // Reset low in the sampled cycle also excuses the drop, because disable iff sees the current
  // reset, which a testbench may release in the same time step.
  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled_q |-> m_tvalid || !rst_n)
  else $error("output valid dropped before ready");

  beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      stalled_q |-> !rst_n || output_beat == stalled_beat_q)
  else $error("output beat changed while stalled");

  status_beat_marked :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> m_tuser == m_tlast)
  else $error("tuser and tlast differ");

  status_beat_zero_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tlast |-> m_tdata[BEAT_W-1:32+KEY_W] == '0)
  else $error("status beat with nonzero upper bits");

  // PACKET LENGTH
  logic [$clog2(DATA_BEATS+1)-1:0] data_beats_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_beats_q <= '0;
    end else if (m_tvalid && m_tready) begin
      data_beats_q <= m_tlast ? '0 : data_beats_q + 1'b1;
    end
  end

  packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tready && m_tlast |->
      32'(data_beats_q) == ((op == 2'(DRAIN_SEND_STATUS)) ? 0 : DATA_BEATS))
  else $error("packet of operation %0d ended after %0d data beats", op, data_beats_q);

  no_beat_past_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tlast |-> 32'(data_beats_q) < DATA_BEATS)
  else $error("data beat past the end of the packet");

  // COMMANDS
  logic              waiting_q;
  logic [SLOT_W+1:0] waiting_command_q;

  always_ff @(posedge clk) begin
    waiting_q         <= rst_n && cmd_valid && !cmd_ready;
    waiting_command_q <= {cmd_op, cmd_slot};
  end

  command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q |-> !rst_n || (cmd_valid && {cmd_op, cmd_slot} == waiting_command_q))
  else $error("drain command changed before it was taken");

  command_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> 32'(cmd_slot) < NUM_SLOTS)
  else $error("drain command for slot %0d", cmd_slot);

  done_after_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_tvalid && m_tready && m_tlast |=> done_valid)
  else $error("status beat sent without a done");

  // A done answers a command taken after any reset, so the cycle before it is out of reset too.
  done_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && done_valid |-> $past(
      rst_n && !cmd_ready
  ))
  else $error("drain done without a command");

  // SLOT PORT
  port_reads_x :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_en |-> !slot_we && slot_planes == NUM_PLANES'(1 << PLANE_X))
  else $error("formatter slot access with planes %b", slot_planes);

  // READ-AHEAD FIFO
  fifo_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) filled <= reserved)
  else $error("read-ahead counts %0d filled of %0d reserved", filled, reserved);

  pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> filled != '0)
  else $error("read-ahead word used before it arrived");

  // PROGRESS
  logic [$clog2(CRC_WATCHDOG+1)-1:0] crc_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !crc_busy) begin
      crc_cycles_q <= '0;
    end else if (32'(crc_cycles_q) < CRC_WATCHDOG) begin
      crc_cycles_q <= crc_cycles_q + 1'b1;
    end
  end

  crc_check_ends :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(crc_cycles_q) < CRC_WATCHDOG)
  else $error("CRC check did not end");

endmodule
