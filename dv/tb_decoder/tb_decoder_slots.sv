// Slot-plane memory that serves the decoder's read and write ports and checks their use.
module tb_decoder_slots
  import bs_pkg::*;
  import bs_dec_model_pkg::*;
  import tb_decoder_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              done_valid,
    input logic [SLOT_W-1:0] done_slot,
    bs_slot_if.buffer        read_port,
    bs_slot_if.buffer        write_port
);

  localparam logic [NUM_PLANES-1:0] READ_PLANES = (1 << PLANE_H) | (1 << PLANE_S1)
      | (1 << PLANE_S2) | (1 << PLANE_M);
  localparam logic [NUM_PLANES-1:0] WRITE_PLANES = 1 << PLANE_X;
  localparam int unsigned REPORT_LIMIT = 10;

  tb_slot_memory         store;
  tb_rng                 rng;
  int unsigned           errors;
  int unsigned           reads;
  int unsigned           writes;

  // read pipeline
  logic                  stage1_valid;
  logic [SLOT_W-1:0]     stage1_slot;
  logic [NUM_PLANES-1:0] stage1_planes;
  logic [COL_W-1:0]      stage1_addr;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    errors       = 0;
    reads        = 0;
    writes       = 0;
    stage1_valid = 1'b0;
    store        = new(seed + 2000);
    rng          = new(seed + 3000);
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= REPORT_LIMIT) $display("[%0t] ERROR slot memory: %s", $time, text);
  endfunction

  // PORT CHECKS

  // Reads, writes and done pulses are handled in one block, so their order within a cycle is
  // fixed. A write in the cycle of the done pulse still counts, any later one is an error.
  always @(posedge clk) begin
    string message;
    stage1_valid <= 1'b0;
    if (rst_n && read_port.en === 1'b1) begin
      reads++;
      if (read_port.we !== 1'b0) fail("write request on the decoder read port");
      if ((read_port.planes & ~READ_PLANES) != '0)
        fail($sformatf("read port names planes %b", read_port.planes));
      if (read_port.addr >= NUM_COLS) fail($sformatf("read of column %0d", read_port.addr));
      if (read_port.slot >= NUM_SLOTS) begin
        fail($sformatf("read of slot %0d", read_port.slot));
      end else if (!store.active[read_port.slot]) begin
        fail($sformatf("read of slot %0d, which holds no frame", read_port.slot));
      end else if ((read_port.planes & ~store.filled[read_port.slot]) != '0) begin
        fail($sformatf(
             "read of planes %b of slot %0d, filled %b",
             read_port.planes,
             read_port.slot,
             store.filled[read_port.slot]
             ));
      end
      stage1_valid  <= 1'b1;
      stage1_slot   <= read_port.slot;
      stage1_planes <= read_port.planes;
      stage1_addr   <= read_port.addr;
    end

    if (rst_n && write_port.en === 1'b1) begin
      writes++;
      if (write_port.we !== 1'b1) fail("read request on the decoder write port");
      else if (write_port.planes != WRITE_PLANES)
        fail($sformatf("write port names planes %b", write_port.planes));
      else if (write_port.addr >= NUM_COLS) fail($sformatf("write of column %0d", write_port.addr));
      else if (write_port.slot >= NUM_SLOTS) fail($sformatf("write of slot %0d", write_port.slot));
      else if (!store.active[write_port.slot])
        fail($sformatf(
             "X write to slot %0d column %0d, which holds no frame in the decoder",
             write_port.slot,
             write_port.addr
             ));
      else begin
        message = store.write_x(write_port.slot, write_port.addr, write_port.wdata[PLANE_X]);
        if (message != "") fail(message);
      end
    end

    if (rst_n && done_valid === 1'b1 && done_slot < NUM_SLOTS) begin
      if (!store.active[done_slot])
        fail($sformatf("done for slot %0d, which holds no frame", done_slot));
      else if (store.x_writes_missing(done_slot) != 0)
        fail($sformatf(
             "%s: result reported with %0d X writes still to come",
             store.frame_of[done_slot].describe(),
             store.x_writes_missing(
                 done_slot
             )
             ));
      store.release_slot(done_slot);
    end
  end

  // Data comes SLOT_RD_LAT cycles after the request and holds until the next read returns.
  // Planes that the read did not name return random words.
  always @(posedge clk) begin
    if (stage1_valid) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (stage1_planes[p] && stage1_slot < NUM_SLOTS && stage1_addr < NUM_COLS)
          read_port.rdata[p] <= store.read(stage1_slot, p, stage1_addr);
        else read_port.rdata[p] <= rng.word();
      end
    end
  end

  initial begin
    wait (rng != null);
    for (int p = 0; p < NUM_PLANES; p++) read_port.rdata[p] = rng.word();
  end

  // The write port never reads
  assign write_port.rdata = '0;

endmodule
