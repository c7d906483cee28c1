// Learner commit into the held line and its write burst to DRAM.
module bs_defect_writeback
  import bs_pkg::*;
  import bs_defect_pkg::*;
#(
    parameter int unsigned RAM_ADDR_W = 11
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // held line
    input  logic                    hold,
    input  logic [      LINE_W-1:0] hold_line,
    input  entry_addr_t             hold_addr,
    input  logic                    readers_on_line,  // an owner waits on the line or a reader reads it
    input  logic                    fill_writing,     // the fill owns the RAM write port
    input  logic                    refill_room,      // a register is free for a re-read
    // commit beats
    input  logic                    commit_valid,
    output logic                    commit_ready,
    input  logic [  AXI_DATA_W-1:0] commit_data,
    input  logic                    commit_last,
    output logic                    commit_start,     // first beat written this cycle
    output logic                    commit_busy,      // lookups of the line wait
    output logic                    commit_done,
    output logic                    commit_error,
    output logic                    response_error,   // error response taken this cycle
    // line RAM
    output logic                    ram_write,
    output logic [  RAM_ADDR_W-1:0] ram_write_addr,
    output logic [  AXI_DATA_W-1:0] ram_write_data,
    output logic                    read_request,
    output logic [  RAM_ADDR_W-1:0] read_addr,
    input  logic                    read_grant,
    input  logic                    read_valid,
    input  logic [  AXI_DATA_W-1:0] read_data,
    // write address
    output logic                    awvalid,
    input  logic                    awready,
    output logic [  AXI_ADDR_W-1:0] awaddr,
    // write data
    output logic                    wvalid,
    input  logic                    wready,
    output logic [  AXI_DATA_W-1:0] wdata,
    output logic                    wlast,
    // write response
    input  logic                    bvalid,
    output logic                    bready,
    input  logic [    AXI_ID_W-1:0] bid,
    input  logic [             1:0] bresp
);

  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(ENTRY_BEATS - 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_COMMIT,
    ST_WRITE
  } state_e;

  state_e                          state_q;
  logic        [BEAT_INDEX_W-1:0] commit_beat_q;
  logic        [      LINE_W-1:0] line_q;
  entry_addr_t                    addr_q;

  logic        [  RAM_ADDR_W-1:0] line_base;

  assign line_base = RAM_ADDR_W'(hold_line) * RAM_ADDR_W'(ENTRY_BEATS);

  // COMMIT
  // R beats keep the write port, so the commit never delays a fill.
  logic commit_take;
  logic response_q;
  logic response_error_q;

  assign commit_ready = rst_n && hold && (state_q == ST_IDLE || state_q == ST_COMMIT) &&
      !readers_on_line && !fill_writing && !response_q;
  assign commit_take = commit_valid && commit_ready;
  assign commit_start = commit_take && state_q == ST_IDLE;
  assign commit_busy = state_q != ST_IDLE;

  assign ram_write = commit_take;
  assign ram_write_addr = line_base + RAM_ADDR_W'(commit_beat_q);
  assign ram_write_data = commit_data;

  // WRITE BURST
  logic                    aw_valid_q;
  logic                    aw_done_q;
  logic [BEAT_INDEX_W-1:0] read_beat_q;  // next beat to read back
  logic                    read_wait_q;  // a read is in flight
  logic                    w_valid_q;
  logic [  AXI_DATA_W-1:0] w_data_q;
  logic                    w_last_q;
  logic                    w_done_q;
  logic                    response;

  assign read_request = state_q == ST_WRITE && !read_wait_q && !w_valid_q && !w_done_q &&
      read_beat_q != BEAT_INDEX_W'(ENTRY_BEATS);
  assign read_addr = RAM_ADDR_W'(line_q) * RAM_ADDR_W'(ENTRY_BEATS) + RAM_ADDR_W'(read_beat_q);

  assign awvalid = aw_valid_q && rst_n;
  assign awaddr = {addr_q, ENTRY_STRIDE_LOG2'(0)};
  assign wvalid = w_valid_q && rst_n;
  assign wdata = w_data_q;
  assign wlast = w_last_q;

  // A response counts only once the whole burst has gone out, any other is dropped. An error
  // response waits for a free register, because lookups that joined the write-back read the entry
  // again.
  assign bready = rst_n && (bresp == AXI_RESP_OKAY || refill_room);
  // The response is registered before it reaches the line state.
  assign response = bvalid && bready && bid == '0 && state_q == ST_WRITE && aw_done_q && w_done_q;
  assign response_error = response && bresp != AXI_RESP_OKAY;
  assign commit_done = rst_n && response_q;
  assign commit_error = rst_n && response_q && response_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_q <= 1'b0;
    end else begin
      response_q <= response;
    end
  end

  always_ff @(posedge clk) begin
    if (response) begin
      response_error_q <= bresp != AXI_RESP_OKAY;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      commit_beat_q <= '0;
      aw_valid_q <= 1'b0;
      aw_done_q <= 1'b0;
      read_beat_q <= '0;
      read_wait_q <= 1'b0;
      w_valid_q <= 1'b0;
      w_last_q <= 1'b0;
      w_done_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE, ST_COMMIT: begin
          if (commit_take) begin
            state_q <= ST_COMMIT;
            commit_beat_q <= commit_beat_q + 1'b1;
            if (commit_last || commit_beat_q == LAST_BEAT) begin
              state_q <= ST_WRITE;
              commit_beat_q <= '0;
              aw_valid_q <= 1'b1;
              aw_done_q <= 1'b0;
              read_beat_q <= '0;
              w_done_q <= 1'b0;
            end
          end
        end

        default: begin  // ST_WRITE
          if (awvalid && awready) begin
            aw_valid_q <= 1'b0;
            aw_done_q  <= 1'b1;
          end
          if (read_request && read_grant) begin
            read_wait_q <= 1'b1;
            read_beat_q <= read_beat_q + 1'b1;
          end
          if (read_valid) begin
            read_wait_q <= 1'b0;
            w_valid_q <= 1'b1;
            w_last_q <= read_beat_q == BEAT_INDEX_W'(ENTRY_BEATS);
          end
          if (wvalid && wready) begin
            w_valid_q <= 1'b0;
            if (w_last_q) begin
              w_done_q <= 1'b1;
            end
          end
          if (response) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE && commit_take) begin
      line_q <= hold_line;
      addr_q <= hold_addr;
    end
    if (read_valid) begin
      w_data_q <= read_data;
    end
  end

endmodule
