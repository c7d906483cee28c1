module tb_cache_dram (
    input logic      clk,
    input logic      rst_n,
    bs_axi_if.slave  axi
);
  import bs_defect_pkg::*;

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           sent;
    longint                ready_cycle;
    int                    error_beat;  // -1 for none
    int                    flip_beat;   // beat with a data bit flipped on the bus, -1 for none
    int unsigned           flip_bit;
  } burst_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ID_W-1:0]   id;
    longint                cycle;
  } read_record_t;

  // KNOBS
  int unsigned     ar_ready_pct = 70;
  int unsigned     r_gap_pct = 20;
  int unsigned     aw_ready_pct = 60;
  int unsigned     w_ready_pct = 60;
  int unsigned     latency_min = 2;
  int unsigned     latency_max = 30;
  int unsigned     read_error_pct = 0;
  bit              hold_reads = 1'b0;  // no read data while set
  bit              hold_last_beat = 1'b0;  // no last beat of a burst while set
  bit              write_error_next = 1'b0;
  bit              hold_writes = 1'b0;  // no write response while set

  // STATE
  logic [AXI_DATA_W-1:0] memory[logic [AXI_ADDR_W-1:0]];  // by 16-byte beat address
  int              error_beat_of[logic [AXI_ADDR_W-1:0]];  // next read of an entry answers an error
  int              flip_beat_of[logic [AXI_ADDR_W-1:0]];  // next read flips a bit of this beat
  int unsigned     flips = 0;  // bursts sent with a flipped bit
  burst_t          reads[$];
  read_record_t    read_log[$];
  int unsigned     writes_done = 0;
  int unsigned     read_errors = 0;  // bursts answered with an error beat
  logic [AXI_ADDR_W-1:0] error_log[$];
  int unsigned     outstanding = 0;
  int unsigned     max_outstanding = 0;
  int unsigned     interleaves = 0;
  int unsigned     errors = 0;
  longint          cycle = 0;

  logic [AXI_ADDR_W-1:0] write_addr_q[$];
  logic [AXI_DATA_W-1:0] write_data_q[$];
  int unsigned     write_beats = 0;
  longint          response_cycle[$];
  logic [1:0]      response_resp[$];
  int              current = -1;  // index in reads of the burst on the bus
  int              last_id = -1;
  bit              last_mid_burst = 1'b0;
  bit              stray_r_pending = 1'b0;
  logic [AXI_ID_W-1:0] stray_r_id;
  bit              stray_b_pending = 1'b0;

  function automatic logic [AXI_DATA_W-1:0] read_word(logic [AXI_ADDR_W-1:0] addr);
    return memory.exists(addr >> 4) ? memory[addr>>4] : '0;
  endfunction

  function automatic void write_entry(logic [AXI_ADDR_W-1:0] addr, tb_cache_pkg::entry_t entry);
    foreach (entry[beat]) memory[(addr>>4)+beat] = entry[beat];
  endfunction

  function automatic tb_cache_pkg::entry_t read_entry(logic [AXI_ADDR_W-1:0] addr);
    tb_cache_pkg::entry_t entry;
    foreach (entry[beat]) entry[beat] = read_word(addr + 40'(16 * beat));
    return entry;
  endfunction

  function automatic void fail(string text);
    $error("dram: %s", text);
    errors++;
  endfunction

  task automatic inject_stray_read(logic [AXI_ID_W-1:0] id);
    stray_r_id = id;
    stray_r_pending = 1'b1;
  endtask

  task automatic inject_stray_response();
    stray_b_pending = 1'b1;
  endtask

  initial begin
    axi.arready = 1'b0;
    axi.rvalid = 1'b0;
    axi.rid = '0;
    axi.rdata = '0;
    axi.rresp = '0;
    axi.rlast = 1'b0;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.bvalid = 1'b0;
    axi.bid = '0;
    axi.bresp = '0;

    // Valid is dropped as reset is asserted, not at the next edge, because the AXI4 reset rule
    // wants RVALID and BVALID low throughout reset. A reset of one cycle has only one edge.
    fork
      forever begin
        @(negedge rst_n);
        axi.rvalid <= 1'b0;
        axi.bvalid <= 1'b0;
      end
    join_none

    forever begin
      @(posedge clk);
      cycle++;

      // The slave is reset with the block.
      if (rst_n !== 1'b1) begin
        reads.delete();
        write_addr_q.delete();
        write_data_q.delete();
        response_cycle.delete();
        response_resp.delete();
        write_beats = 0;
        current = -1;
        outstanding = 0;
        axi.arready <= 1'b0;
        axi.rvalid <= 1'b0;
        axi.awready <= 1'b0;
        axi.wready <= 1'b0;
        axi.bvalid <= 1'b0;
        continue;
      end

      // READ ADDRESS
      if (axi.arvalid && axi.arready) begin
        burst_t burst;
        if (axi.arlen != 8'd16 || axi.arsize != 3'd4 || axi.arburst != 2'b01 ||
            axi.arcache != 4'b0011 || axi.arprot != 3'b000 || axi.araddr[8:0] != '0)
          fail($sformatf(
               "AR fields len %0d size %0d burst %0d cache %b prot %b addr %h",
               axi.arlen,
               axi.arsize,
               axi.arburst,
               axi.arcache,
               axi.arprot,
               axi.araddr
               ));
        foreach (reads[index])
        if (reads[index].id == axi.arid) fail($sformatf("ARID %0d reused in flight", axi.arid));
        burst.id = axi.arid;
        burst.addr = axi.araddr;
        burst.sent = 0;
        burst.ready_cycle = cycle + $urandom_range(latency_min, latency_max);
        burst.error_beat = -1;
        burst.flip_beat = -1;
        burst.flip_bit = 0;
        if (flip_beat_of.exists(axi.araddr)) begin
          burst.flip_beat = flip_beat_of[axi.araddr];
          burst.flip_bit = $urandom_range(0, AXI_DATA_W - 1);
          flip_beat_of.delete(axi.araddr);
          flips++;
        end
        if (error_beat_of.exists(axi.araddr)) begin
          burst.error_beat = error_beat_of[axi.araddr];
          error_beat_of.delete(axi.araddr);
        end else if ($urandom_range(0, 99) < read_error_pct) begin
          burst.error_beat = $urandom_range(0, 16);
        end
        if (burst.error_beat >= 0) begin
          read_errors++;
          error_log.push_back(axi.araddr);
        end
        reads.push_back(burst);
        read_log.push_back('{addr: axi.araddr, id: axi.arid, cycle: cycle});
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      axi.arready <= $urandom_range(0, 99) < ar_ready_pct;

      // READ DATA
      if (axi.rvalid && axi.rready) begin
        if (current >= 0) begin
          reads[current].sent++;
          if (reads[current].sent == ENTRY_BEATS) begin
            reads.delete(current);
            outstanding--;
          end
        end
        current = -1;
        axi.rvalid <= 1'b0;
      end
      if (!axi.rvalid || axi.rready) begin
        automatic int choices[$];
        if (stray_r_pending) begin
          stray_r_pending = 1'b0;
          current = -1;
          axi.rvalid <= 1'b1;
          axi.rid <= stray_r_id;
          axi.rdata <= {4{32'hDEAD_BEEF}};
          axi.rresp <= 2'b00;
          axi.rlast <= 1'b1;
        end else begin
          foreach (reads[index]) begin
            if (reads[index].ready_cycle <= cycle &&
                !(hold_last_beat && reads[index].sent == ENTRY_BEATS - 1))
              choices.push_back(index);
          end
          if (!hold_reads && choices.size() > 0 && $urandom_range(0, 99) >= r_gap_pct) begin
            automatic int pick = choices[$urandom_range(0, choices.size()-1)];
            automatic burst_t burst = reads[pick];
            if (last_mid_burst && last_id != int'(burst.id)) interleaves++;
            last_id = burst.id;
            last_mid_burst = burst.sent + 1 < ENTRY_BEATS;
            current = pick;
            axi.rvalid <= 1'b1;
            axi.rid <= burst.id;
            axi.rdata <= read_word(burst.addr + 40'(16 * burst.sent)) ^
                ((int'(burst.sent) == burst.flip_beat) ? AXI_DATA_W'(1) << burst.flip_bit : '0);
            axi.rresp <= int'(burst.sent) == burst.error_beat ? 2'b10 : 2'b00;
            axi.rlast <= burst.sent == ENTRY_BEATS - 1;
          end
        end
      end

      // WRITE ADDRESS AND DATA
      if (axi.awvalid && axi.awready) begin
        if (axi.awlen != 8'd16 || axi.awsize != 3'd4 || axi.awburst != 2'b01 ||
            axi.awcache != 4'b0011 || axi.awprot != 3'b000 || axi.awid != '0 ||
            axi.awaddr[8:0] != '0)
          fail($sformatf("AW fields id %0d len %0d addr %h", axi.awid, axi.awlen, axi.awaddr));
        write_addr_q.push_back(axi.awaddr);
      end
      if (axi.wvalid && axi.wready) begin
        if (axi.wstrb != '1) fail("partial write strobe");
        if (axi.wlast != (write_beats == ENTRY_BEATS - 1)) fail("WLAST misplaced");
        write_data_q.push_back(axi.wdata);
        write_beats = axi.wlast ? 0 : write_beats + 1;
      end
      if (write_addr_q.size() > 0 && write_data_q.size() >= ENTRY_BEATS) begin
        automatic logic [AXI_ADDR_W-1:0] addr = write_addr_q.pop_front();
        automatic logic [1:0] resp = write_error_next ? 2'b10 : 2'b00;
        for (int beat = 0; beat < ENTRY_BEATS; beat++) begin
          automatic logic [AXI_DATA_W-1:0] data = write_data_q.pop_front();
          if (!write_error_next) memory[(addr>>4)+beat] = data;
        end
        write_error_next = 1'b0;
        writes_done++;
        response_cycle.push_back(cycle + $urandom_range(1, 12));
        response_resp.push_back(resp);
      end
      axi.awready <= $urandom_range(0, 99) < aw_ready_pct;
      axi.wready  <= $urandom_range(0, 99) < w_ready_pct;

      // WRITE RESPONSE
      if (axi.bvalid && axi.bready) axi.bvalid <= 1'b0;
      if (!axi.bvalid || axi.bready) begin
        if (stray_b_pending) begin
          stray_b_pending = 1'b0;
          axi.bvalid <= 1'b1;
          axi.bid <= '0;
          axi.bresp <= 2'b00;
        end else if (!hold_writes && response_cycle.size() > 0 && response_cycle[0] <= cycle) begin
          void'(response_cycle.pop_front());
          axi.bvalid <= 1'b1;
          axi.bid <= '0;
          axi.bresp <= response_resp.pop_front();
        end
      end
    end
  end

endmodule
