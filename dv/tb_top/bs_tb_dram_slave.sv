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
  localparam int unsigned ENTRY_BEATS = 17;
  localparam int unsigned ENTRY_ALIGN = 512;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int ALL_BEATS = -1;

  typedef logic [DATA_W-1:0] beat_t;
  typedef beat_t entry_beats_t[ENTRY_BEATS];

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    int unsigned       beats;
    int unsigned       sent;
    longint            ready_cycle;
    int                error_beat;  // beat answered with an error, ALL_BEATS, or 'no error' below
    int unsigned       log_index;
    int                fault;  // index into beat_faults, or -1
  } read_burst_t;

  // A fault on one beat of one read burst, while the memory copy stays as it is.
  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       burst;  // reads of addr still to pass untouched
    int unsigned       beat;
    beat_t             flip;  // bits inverted on the bus
    bit                slverr;
    int                read;  // read_log index of the burst it hit, -1 while waiting
  } beat_fault_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    logic [ID_W-1:0]   id;
    longint            accept_cycle;
    longint            last_cycle;  // cycle of the RLAST handshake, -1 while open or abandoned
  } read_record_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    logic [ID_W-1:0]   id;
    beat_t             data[ENTRY_BEATS];
    logic [1:0]        resp;
    longint            response_cycle;
  } write_record_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint          ready_cycle;
    int              record;  // index into the pending write, -1 for a stray response
  } response_t;

  // KNOBS
  int unsigned ar_ready_pct = 60;
  int unsigned r_valid_pct = 60;
  int unsigned aw_ready_pct = 60;
  int unsigned w_ready_pct = 60;
  int unsigned b_valid_pct = 60;
  int unsigned latency_min = 4;
  int unsigned latency_max = 60;
  int unsigned write_latency_min = 2;
  int unsigned write_latency_max = 40;
  bit          hold_reads = 1'b0;  // keep every read burst back until cleared
  bit          strays_after_reset = 1'b0;  // deliver the rest of abandoned reads after a reset
  bit          hold_last[logic [ADDR_W-1:0]];  // reads of these entries keep their last beat back
  bit          hold_responses = 1'b0;  // keep every write response back until cleared
  int          read_errors[logic [ADDR_W-1:0]];  // entry address to beat answered SLVERR
  beat_fault_t beat_faults[$];
  bit          write_errors[logic [ADDR_W-1:0]];  // entry addresses whose writes get SLVERR

  // LOGS
  string         errors_q[$];
  read_record_t  read_log[$];
  write_record_t write_log[$];  // completed write bursts, in response order
  int unsigned   read_bursts = 0;
  int unsigned   write_bursts = 0;
  int unsigned   read_beats = 0;
  int unsigned   stray_beats = 0;
  int unsigned   max_reads_open = 0;

  // STATE
  beat_t         memory[logic [ADDR_W-1:0]];
  read_burst_t   reads[NUM_IDS][$];  // at most one per ID, more is a protocol error
  read_burst_t   strays[$];
  response_t     responses[$];
  longint        cycle = 0;
  int            read_id;  // ID whose beat is on the bus, -1 for none
  bit            read_is_stray;

  // The write in progress, from its first AW or W handshake to its B handshake.
  bit                aw_seen;
  logic [ADDR_W-1:0] aw_addr;
  logic [ID_W-1:0]   aw_id;
  int unsigned       aw_beats;
  beat_t             w_data[$];
  bit                w_done;
  bit                write_responded;  // response queued, waiting for the B handshake

  // Payload of the last cycle, for the stability checks.
  bit                ar_pending;
  logic [ADDR_W+ID_W+8+3+2+4+3-1:0] ar_payload;
  bit                aw_pending;
  logic [ADDR_W+ID_W+8+3+2+4+3-1:0] aw_payload;
  bit                w_pending;
  logic [DATA_W+DATA_W/8:0] w_payload;

  function automatic void fail(string text);
    errors_q.push_back($sformatf("dram: %s", text));
  endfunction

  // MEMORY IMAGE
  function automatic beat_t read_word(logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] index = addr >> BYTE_SHIFT;
    return memory.exists(index) ? memory[index] : '0;
  endfunction

  function automatic void write_word(logic [ADDR_W-1:0] addr, beat_t data);
    memory[addr>>BYTE_SHIFT] = data;
  endfunction

  function automatic void preload_entry(logic [ADDR_W-1:0] addr, entry_beats_t beats);
    for (int b = 0; b < ENTRY_BEATS; b++) write_word(addr + ADDR_W'(b << BYTE_SHIFT), beats[b]);
  endfunction

  function automatic void peek_entry(logic [ADDR_W-1:0] addr, output entry_beats_t beats);
    for (int b = 0; b < ENTRY_BEATS; b++) beats[b] = read_word(addr + ADDR_W'(b << BYTE_SHIFT));
  endfunction

  // Inverts bits of one stored beat, as a flipped DRAM cell would.
  function automatic void corrupt_word(logic [ADDR_W-1:0] addr, int unsigned beat, beat_t flip);
    logic [ADDR_W-1:0] word = addr + ADDR_W'(beat << BYTE_SHIFT);
    write_word(word, read_word(word) ^ flip);
  endfunction

  function automatic void clear_memory();
    memory.delete();
  endfunction

  function automatic void set_read_error(logic [ADDR_W-1:0] addr, int beat = ALL_BEATS);
    read_errors[addr] = beat;
  endfunction

  // The burst-th read of addr from now carries the fault on one beat. A flip of zero with slverr
  // clear is refused, because it would change nothing.
  function automatic int add_beat_fault(logic [ADDR_W-1:0] addr, int unsigned burst,
                                        int unsigned beat, beat_t flip, bit slverr);
    beat_fault_t fault;
    if (flip == '0 && !slverr) begin
      fail($sformatf("beat fault at 0x%010h changes nothing", addr));
      return -1;
    end
    fault.addr = addr;
    fault.burst = burst;
    fault.beat = beat;
    fault.flip = flip;
    fault.slverr = slverr;
    fault.read = -1;
    beat_faults.push_back(fault);
    return beat_faults.size() - 1;
  endfunction

  function automatic bit beat_fault_hit(int index);
    return index >= 0 && index < beat_faults.size() && beat_faults[index].read >= 0;
  endfunction

  // Takes the fault due on this read of addr, if any.
  function automatic int claim_beat_fault(logic [ADDR_W-1:0] addr);
    int due = -1;
    foreach (beat_faults[i]) begin
      if (beat_faults[i].addr != addr || beat_faults[i].read >= 0) continue;
      if (beat_faults[i].burst == 0 && due < 0) due = i;
      else if (beat_faults[i].burst > 0) beat_faults[i].burst--;
    end
    if (due >= 0) beat_faults[due].read = read_log.size() - 1;
    return due;
  endfunction

  function automatic void set_backpressure(int unsigned pct);
    ar_ready_pct = pct;
    r_valid_pct = pct;
    aw_ready_pct = pct;
    w_ready_pct = pct;
    b_valid_pct = pct;
  endfunction

  function automatic void set_latency(int unsigned low, int unsigned high);
    latency_min = low;
    latency_max = high;
  endfunction

  function automatic int unsigned reads_open();
    int unsigned open = 0;
    foreach (reads[i]) open += reads[i].size();
    return open;
  endfunction

  // A read of the entry at addr that has sent every beat but its last.
  function automatic bit last_beat_waiting(logic [ADDR_W-1:0] addr);
    foreach (reads[i]) begin
      if (reads[i].size() > 0 && reads[i][0].addr == addr &&
          reads[i][0].sent + 1 == reads[i][0].beats)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A write whose data and address are in and whose response is not yet taken.
  function automatic bit response_waiting();
    return write_responded;
  endfunction

  function automatic bit quiet();
    return reads_open() == 0 && !aw_seen && w_data.size() == 0 && responses.size() == 0;
  endfunction

  // Queues an R burst or a B response for an ID with nothing outstanding, as a stale
  // interconnect would after a reset.
  function automatic void inject_stray_read(logic [ID_W-1:0] id, int unsigned beats);
    read_burst_t burst;
    burst.id = id;
    burst.addr = '0;
    burst.beats = beats;
    burst.sent = 0;
    burst.ready_cycle = cycle;
    burst.error_beat = ENTRY_BEATS;
    burst.log_index = 0;
    burst.fault = -1;
    strays.push_back(burst);
  endfunction

  function automatic void inject_stray_response(logic [ID_W-1:0] id);
    response_t response;
    response.id = id;
    response.resp = RESP_OKAY;
    response.ready_cycle = cycle;
    response.record = -1;
    responses.push_back(response);
  endfunction

  // PROTOCOL CHECKS
  function automatic void check_request(string channel, logic [ID_W-1:0] id,
                                        logic [ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                        logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
    if (len != 8'(ENTRY_BEATS - 1) || size != 3'(BYTE_SHIFT) || burst != 2'b01 ||
        cache != 4'b0011 || prot != 3'b000)
      fail($sformatf(
           "%s at 0x%010h len %0d size %0d burst %0d cache %b prot %b",
           channel,
           addr,
           len,
           size,
           burst,
           cache,
           prot
           ));
    if (addr % ENTRY_ALIGN != 0)
      fail($sformatf("%s address 0x%010h is not on an entry boundary", channel, addr));
    if ($isunknown({id, addr})) fail($sformatf("%s with unknown ID or address", channel));
  endfunction

  function automatic void check_stable();
    logic [$bits(ar_payload)-1:0] ar_now;
    logic [$bits(aw_payload)-1:0] aw_now;
    logic [$bits(w_payload)-1:0]  w_now;
    ar_now = {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
              m_axi_arprot};
    aw_now = {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
              m_axi_awprot};
    w_now = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
    if (ar_pending && m_axi_arvalid !== 1'b1) fail("arvalid dropped before arready");
    if (ar_pending && ar_now !== ar_payload) fail("AR payload changed while waiting for arready");
    if (aw_pending && m_axi_awvalid !== 1'b1) fail("awvalid dropped before awready");
    if (aw_pending && aw_now !== aw_payload) fail("AW payload changed while waiting for awready");
    if (w_pending && m_axi_wvalid !== 1'b1) fail("wvalid dropped before wready");
    if (w_pending && w_now !== w_payload) fail("W payload changed while waiting for wready");
    ar_pending = m_axi_arvalid === 1'b1 && m_axi_arready !== 1'b1;
    aw_pending = m_axi_awvalid === 1'b1 && m_axi_awready !== 1'b1;
    w_pending = m_axi_wvalid === 1'b1 && m_axi_wready !== 1'b1;
    ar_payload = ar_now;
    aw_payload = aw_now;
    w_payload = w_now;
  endfunction

  // WRITE COMPLETION
  // Runs once both the address and the last data beat are in. An error response leaves the
  // memory as it was.
  function automatic void close_write_data();
    response_t     response;
    write_record_t record;
    bit            error = write_errors.exists(aw_addr);
    record.addr = aw_addr;
    record.id = aw_id;
    for (int b = 0; b < ENTRY_BEATS; b++) record.data[b] = (b < w_data.size()) ? w_data[b] : '0;
    record.resp = error ? RESP_SLVERR : RESP_OKAY;
    record.response_cycle = -1;
    if (!error) foreach (w_data[b]) write_word(aw_addr + ADDR_W'(b << BYTE_SHIFT), w_data[b]);
    write_log.push_back(record);
    response.id = aw_id;
    response.resp = record.resp;
    response.ready_cycle = cycle + $urandom_range(write_latency_max, write_latency_min);
    response.record = write_log.size() - 1;
    responses.push_back(response);
    write_responded = 1'b1;
  endfunction

  function automatic void reset_state();
    foreach (reads[i]) begin
      for (int j = 0; j < reads[i].size(); j++)
      if (strays_after_reset) strays.push_back(reads[i][j]);
      reads[i].delete();
    end
    responses.delete();
    aw_seen = 1'b0;
    w_data.delete();
    w_done = 1'b0;
    write_responded = 1'b0;
    read_id = -1;
    read_is_stray = 1'b0;
    ar_pending = 1'b0;
    aw_pending = 1'b0;
    w_pending = 1'b0;
  endfunction

  initial begin
    int            seed;
    read_burst_t   burst;
    read_record_t  record;
    int            choices[$];
    int            pick;
    int unsigned   open;
    logic [1:0]    resp;
    beat_t         data;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed ^ 32'h0D8A_3000);
    reset_state();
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

    // Valid is dropped as reset is asserted, not at the next edge, because the AXI4 reset rule
    // wants RVALID and BVALID low throughout reset. A reset of one cycle has only one edge.
    fork
      forever begin
        @(negedge rst_n);
        m_axi_rvalid <= 1'b0;
        m_axi_bvalid <= 1'b0;
      end
    join_none

    forever begin
      @(posedge clk);
      cycle++;

      // The slave is reset with the block, as the AXI4 reset rule asks.
      if (rst_n !== 1'b1) begin
        reset_state();
        m_axi_awready <= 1'b0;
        m_axi_wready <= 1'b0;
        m_axi_bvalid <= 1'b0;
        m_axi_arready <= 1'b0;
        m_axi_rvalid <= 1'b0;
        continue;
      end

      check_stable();

      // READ ADDRESS
      if (m_axi_arvalid === 1'b1 && m_axi_arready) begin
        check_request("read", m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
                      m_axi_arcache, m_axi_arprot);
        if (reads[m_axi_arid].size() != 0)
          fail($sformatf(
               "ARID %0d reused at 0x%010h while its read of 0x%010h is open",
               m_axi_arid,
               m_axi_araddr,
               reads[m_axi_arid][0].addr
               ));
        foreach (strays[i]) if (strays[i].id == m_axi_arid) strays[i].beats = strays[i].sent;
        record.addr = m_axi_araddr;
        record.id = m_axi_arid;
        record.accept_cycle = cycle;
        record.last_cycle = -1;
        read_log.push_back(record);
        burst.id = m_axi_arid;
        burst.addr = m_axi_araddr;
        burst.beats = m_axi_arlen + 1;
        burst.sent = 0;
        burst.ready_cycle = cycle + $urandom_range(latency_max, latency_min);
        burst.error_beat = read_errors.exists(m_axi_araddr) ? read_errors[m_axi_araddr] :
            ENTRY_BEATS;
        burst.log_index = read_log.size() - 1;
        burst.fault = claim_beat_fault(m_axi_araddr);
        reads[m_axi_arid].push_back(burst);
        read_bursts++;
        open = reads_open();
        if (open > max_reads_open) max_reads_open = open;
      end

      // READ DATA, interleaved across IDs
      if (m_axi_rvalid && m_axi_rready === 1'b1) begin
        if (read_is_stray) begin
          strays[0].sent++;
          stray_beats++;
          if (strays[0].sent >= strays[0].beats) void'(strays.pop_front());
        end else begin
          reads[read_id][0].sent++;
          read_beats++;
          if (reads[read_id][0].sent == reads[read_id][0].beats) begin
            read_log[reads[read_id][0].log_index].last_cycle = cycle;
            void'(reads[read_id].pop_front());
          end
        end
        read_id = -1;
        read_is_stray = 1'b0;
      end
      while (strays.size() > 0 && strays[0].sent >= strays[0].beats) void'(strays.pop_front());
      if (!m_axi_rvalid || m_axi_rready === 1'b1) begin
        choices.delete();
        foreach (reads[i]) begin
          if (reads[i].size() > 0 && reads[i][0].ready_cycle <= cycle && !(hold_last.exists(
                  reads[i][0].addr
              ) && reads[i][0].sent + 1 == reads[i][0].beats))
            choices.push_back(i);
        end
        if (strays.size() > 0 && $urandom_range(99) < r_valid_pct) begin
          read_id = strays[0].id;
          read_is_stray = 1'b1;
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= strays[0].id;
          m_axi_rdata <= {$urandom, $urandom, $urandom, $urandom};
          m_axi_rresp <= RESP_OKAY;
          m_axi_rlast <= strays[0].sent + 1 == strays[0].beats;
        end else if (!hold_reads && choices.size() > 0 && $urandom_range(99) < r_valid_pct) begin
          read_id = choices[$urandom_range(choices.size() - 1)];
          burst = reads[read_id][0];
          resp = (burst.error_beat == ALL_BEATS || burst.error_beat == int'(burst.sent)) ?
              RESP_SLVERR : RESP_OKAY;
          data = read_word(burst.addr + ADDR_W'(burst.sent << BYTE_SHIFT));
          if (burst.fault >= 0 && beat_faults[burst.fault].beat == burst.sent) begin
            data ^= beat_faults[burst.fault].flip;
            if (beat_faults[burst.fault].slverr) resp = RESP_SLVERR;
          end
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= ID_W'(read_id);
          m_axi_rdata <= data;
          m_axi_rresp <= resp;
          m_axi_rlast <= burst.sent + 1 == burst.beats;
        end else begin
          read_id = -1;
          m_axi_rvalid <= 1'b0;
        end
      end

      // WRITE ADDRESS
      if (m_axi_awvalid === 1'b1 && m_axi_awready) begin
        check_request("write", m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
                      m_axi_awcache, m_axi_awprot);
        if (m_axi_awid !== '0) fail($sformatf("AWID %0d, expected 0", m_axi_awid));
        if (aw_seen || write_responded)
          fail($sformatf(
               "write to 0x%010h while the write to 0x%010h is outstanding", m_axi_awaddr, aw_addr
               ));
        aw_seen = 1'b1;
        aw_addr = m_axi_awaddr;
        aw_id = m_axi_awid;
        aw_beats = m_axi_awlen + 1;
        write_bursts++;
        if (w_done) close_write_data();
      end

      // WRITE DATA, before, with or after its address
      if (m_axi_wvalid === 1'b1 && m_axi_wready) begin
        if (w_done || write_responded && !aw_seen) begin
          fail("write data of a second write while one is outstanding");
        end else begin
          if (m_axi_wstrb !== '1)
            fail($sformatf("write beat %0d without full strobes", w_data.size()));
          w_data.push_back(m_axi_wdata);
          if (m_axi_wlast !== (w_data.size() == (aw_seen ? aw_beats : ENTRY_BEATS)))
            fail($sformatf("wlast %b on write beat %0d", m_axi_wlast, w_data.size()));
          if (m_axi_wlast === 1'b1 || w_data.size() == (aw_seen ? aw_beats : ENTRY_BEATS)) begin
            w_done = 1'b1;
            if (aw_seen) close_write_data();
          end
        end
      end

      // WRITE RESPONSE
      if (m_axi_bvalid && m_axi_bready === 1'b1) begin
        if (responses[0].record >= 0) begin
          write_log[responses[0].record].response_cycle = cycle;
          aw_seen = 1'b0;
          w_data.delete();
          w_done = 1'b0;
          write_responded = 1'b0;
        end
        void'(responses.pop_front());
      end
      if (!m_axi_bvalid || m_axi_bready === 1'b1) begin
        if (responses.size() > 0 && responses[0].ready_cycle <= cycle &&
            !(hold_responses && responses[0].record >= 0) && $urandom_range(
                99
            ) < b_valid_pct) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= responses[0].id;
          m_axi_bresp <= responses[0].resp;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end

      m_axi_arready <= $urandom_range(99) < ar_ready_pct;
      m_axi_awready <= $urandom_range(99) < aw_ready_pct;
      m_axi_wready <= $urandom_range(99) < w_ready_pct;
    end
  end

endmodule
