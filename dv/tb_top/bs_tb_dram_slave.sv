module bs_tb_dram_slave #(
    parameter int unsigned ID_W = 3,
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned DATA_W = 128
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                m_axi_awvalid,
    output logic                m_axi_awready,
    input  logic [ID_W-1:0]     m_axi_awid,
    input  logic [ADDR_W-1:0]   m_axi_awaddr,
    input  logic [7:0]          m_axi_awlen,
    input  logic [2:0]          m_axi_awsize,
    input  logic [1:0]          m_axi_awburst,
    input  logic [3:0]          m_axi_awcache,
    input  logic [2:0]          m_axi_awprot,
    input  logic                m_axi_wvalid,
    output logic                m_axi_wready,
    input  logic [DATA_W-1:0]   m_axi_wdata,
    input  logic [DATA_W/8-1:0] m_axi_wstrb,
    input  logic                m_axi_wlast,
    output logic                m_axi_bvalid,
    input  logic                m_axi_bready,
    output logic [ID_W-1:0]     m_axi_bid,
    output logic [1:0]          m_axi_bresp,
    input  logic                m_axi_arvalid,
    output logic                m_axi_arready,
    input  logic [ID_W-1:0]     m_axi_arid,
    input  logic [ADDR_W-1:0]   m_axi_araddr,
    input  logic [7:0]          m_axi_arlen,
    input  logic [2:0]          m_axi_arsize,
    input  logic [1:0]          m_axi_arburst,
    input  logic [3:0]          m_axi_arcache,
    input  logic [2:0]          m_axi_arprot,
    output logic                m_axi_rvalid,
    input  logic                m_axi_rready,
    output logic [ID_W-1:0]     m_axi_rid,
    output logic [DATA_W-1:0]   m_axi_rdata,
    output logic [1:0]          m_axi_rresp,
    output logic                m_axi_rlast
);

  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam int unsigned BYTE_SHIFT = $clog2(DATA_W / 8);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    int unsigned       beats;
    int unsigned       sent;
    longint            ready_cycle;
    bit                error;
  } burst_t;

  // KNOBS
  bit          expect_idle = 1'b1;  // the port must stay idle in this release
  int unsigned ready_pct = 60;
  int unsigned latency_min = 4;
  int unsigned latency_max = 60;
  int unsigned error_pct = 0;  // bursts answered with SLVERR

  // STATE AND COUNTERS
  string       errors_q[$];
  logic [DATA_W-1:0] memory[logic [ADDR_W-1:0]];
  burst_t      reads[NUM_IDS][$];  // in order within an ID
  burst_t      writes[$];
  burst_t      responses[$];
  longint      cycle = 0;
  int unsigned read_bursts = 0;
  int unsigned write_bursts = 0;
  int          read_id;  // ID whose beat is on the bus, -1 for none
  int unsigned write_beat;
  int unsigned cycles_out_of_reset = 0;

  function automatic void fail(string text);
    errors_q.push_back($sformatf("dram: %s", text));
  endfunction

  function automatic logic [DATA_W-1:0] read_word(logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] index = addr >> BYTE_SHIFT;
    return memory.exists(index) ? memory[index] : '0;
  endfunction

  function automatic void write_word(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data,
                                     logic [DATA_W/8-1:0] strb);
    logic [ADDR_W-1:0] index = addr >> BYTE_SHIFT;
    logic [DATA_W-1:0] word = read_word(addr);
    for (int b = 0; b < DATA_W / 8; b++) if (strb[b]) word[8*b+:8] = data[8*b+:8];
    memory[index] = word;
  endfunction

  function automatic void check_burst(logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                      logic [2:0] prot, string channel);
    if (size != 3'(BYTE_SHIFT) || burst != 2'b01 || cache != 4'b0011 || prot != 3'b000)
      fail($sformatf("%s size %0d burst %0d cache %b prot %b", channel, size, burst, cache, prot));
  endfunction

  initial begin
    int seed;
    burst_t entry;
    int     choices[$];
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed ^ 32'h0D8A_3000);
    read_id = -1;
    write_beat = 0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = RESP_OKAY;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = RESP_OKAY;
    m_axi_rlast = 1'b0;

    forever begin
      @(posedge clk);
      cycle++;

      // The slave is reset with the block, as the AXI4 reset rule asks.
      if (rst_n !== 1'b1) begin
        foreach (reads[i]) reads[i].delete();
        writes.delete();
        responses.delete();
        read_id = -1;
        write_beat = 0;
        m_axi_awready <= 1'b0;
        m_axi_wready <= 1'b0;
        m_axi_bvalid <= 1'b0;
        m_axi_arready <= 1'b0;
        m_axi_rvalid <= 1'b0;
        cycles_out_of_reset = 0;
        continue;
      end
      cycles_out_of_reset++;

      // IDLE PORT
      if (expect_idle) begin
        if (m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0)
          fail($sformatf(
               "AXI valid raised on an idle port (ar %b aw %b w %b)",
               m_axi_arvalid,
               m_axi_awvalid,
               m_axi_wvalid
               ));
        // the cycle after the last low sample of rst_n still shows reset values
        if (cycles_out_of_reset > 1 && (m_axi_rready !== 1'b1 || m_axi_bready !== 1'b1))
          fail($sformatf("idle port holds rready %b bready %b", m_axi_rready, m_axi_bready));
      end

      // READ ADDRESS
      if (m_axi_arvalid === 1'b1 && m_axi_arready) begin
        check_burst(m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot, "read");
        entry.id = m_axi_arid;
        entry.addr = m_axi_araddr;
        entry.beats = m_axi_arlen + 1;
        entry.sent = 0;
        entry.ready_cycle = cycle + $urandom_range(latency_max, latency_min);
        entry.error = $urandom_range(99) < error_pct;
        reads[m_axi_arid].push_back(entry);
        read_bursts++;
      end

      // READ DATA, interleaved across IDs
      if (m_axi_rvalid && m_axi_rready === 1'b1) begin
        reads[read_id][0].sent++;
        if (reads[read_id][0].sent == reads[read_id][0].beats) void'(reads[read_id].pop_front());
        read_id = -1;
      end
      if (!m_axi_rvalid || m_axi_rready === 1'b1) begin
        choices.delete();
        foreach (reads[i]) begin
          if (reads[i].size() > 0 && reads[i][0].ready_cycle <= cycle) choices.push_back(i);
        end
        if (choices.size() > 0 && $urandom_range(99) < ready_pct) begin
          read_id = choices[$urandom_range(choices.size() - 1)];
          entry = reads[read_id][0];
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= ID_W'(read_id);
          m_axi_rdata <= read_word(entry.addr + (entry.sent << BYTE_SHIFT));
          m_axi_rresp <= entry.error ? RESP_SLVERR : RESP_OKAY;
          m_axi_rlast <= entry.sent + 1 == entry.beats;
        end else begin
          read_id = -1;
          m_axi_rvalid <= 1'b0;
        end
      end

      // WRITE ADDRESS AND DATA
      if (m_axi_awvalid === 1'b1 && m_axi_awready) begin
        check_burst(m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot, "write");
        entry.id = m_axi_awid;
        entry.addr = m_axi_awaddr;
        entry.beats = m_axi_awlen + 1;
        entry.sent = 0;
        entry.error = $urandom_range(99) < error_pct;
        writes.push_back(entry);
        write_bursts++;
      end
      if (m_axi_wvalid === 1'b1 && m_axi_wready) begin
        if (writes.size() == 0) begin
          fail("write data before its address");
        end else begin
          if (m_axi_wstrb !== '1) fail("write beat without full strobes");
          write_word(writes[0].addr + (write_beat << BYTE_SHIFT), m_axi_wdata, m_axi_wstrb);
          write_beat++;
          if (m_axi_wlast !== (write_beat == writes[0].beats))
            fail($sformatf("wlast %b on beat %0d of %0d", m_axi_wlast, write_beat, writes[0].beats
                 ));
          if (write_beat == writes[0].beats) begin
            entry = writes.pop_front();
            entry.ready_cycle = cycle + $urandom_range(latency_max, latency_min);
            responses.push_back(entry);
            write_beat = 0;
          end
        end
      end

      // WRITE RESPONSE
      if (m_axi_bvalid && m_axi_bready === 1'b1) void'(responses.pop_front());
      if (!m_axi_bvalid || m_axi_bready === 1'b1) begin
        if (responses.size() > 0 && responses[0].ready_cycle <= cycle &&
            !(m_axi_bvalid && responses.size() == 0)) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= responses[0].id;
          m_axi_bresp <= responses[0].error ? RESP_SLVERR : RESP_OKAY;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end

      m_axi_arready <= $urandom_range(99) < ready_pct;
      m_axi_awready <= $urandom_range(99) < ready_pct;
      m_axi_wready <= $urandom_range(99) < ready_pct;
    end
  end

endmodule
