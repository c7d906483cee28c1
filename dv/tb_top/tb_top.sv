`timescale 1ns / 1ps

module tb_top;
  import bs_pkg::*;
  import bs_dec_model_pkg::*;
  import bs_ref_defect_pkg::*;
  import bs_ref_model_pkg::*;
  import bs_ref_learner_pkg::*;

  localparam int unsigned AXI_ID_W = 3;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam longint DEFAULT_WATCHDOG = 4_000_000;
  localparam int unsigned POLL_LIMIT = 20_000;  // APB polls before a wait counts as hung

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // APB
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [2:0]  pprot;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  // SENSE REQUEST AND DATA
  logic              sense_req_valid;
  logic              sense_req_ready;
  logic [TID_W-1:0]  sense_req_tid;
  logic [KEY_W-1:0]  sense_req_key;
  logic [1:0]        sense_req_page_type;
  logic [1:0]        sense_req_mode;
  logic              sense_flush_req;
  logic              sense_flush_ack;
  logic              s_sense_tvalid;
  logic              s_sense_tready;
  logic [BEAT_W-1:0] s_sense_tdata;
  logic              s_sense_tlast;
  logic [TID_W-1:0]  s_sense_tid;

  // DRAM
  logic                    m_axi_awvalid;
  logic                    m_axi_awready;
  logic [AXI_ID_W-1:0]     m_axi_awid;
  logic [AXI_ADDR_W-1:0]   m_axi_awaddr;
  logic [7:0]              m_axi_awlen;
  logic [2:0]              m_axi_awsize;
  logic [1:0]              m_axi_awburst;
  logic [3:0]              m_axi_awcache;
  logic [2:0]              m_axi_awprot;
  logic                    m_axi_wvalid;
  logic                    m_axi_wready;
  logic [AXI_DATA_W-1:0]   m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_bvalid;
  logic                    m_axi_bready;
  logic [AXI_ID_W-1:0]     m_axi_bid;
  logic [1:0]              m_axi_bresp;
  logic                    m_axi_arvalid;
  logic                    m_axi_arready;
  logic [AXI_ID_W-1:0]     m_axi_arid;
  logic [AXI_ADDR_W-1:0]   m_axi_araddr;
  logic [7:0]              m_axi_arlen;
  logic [2:0]              m_axi_arsize;
  logic [1:0]              m_axi_arburst;
  logic [3:0]              m_axi_arcache;
  logic [2:0]              m_axi_arprot;
  logic                    m_axi_rvalid;
  logic                    m_axi_rready;
  logic [AXI_ID_W-1:0]     m_axi_rid;
  logic [AXI_DATA_W-1:0]   m_axi_rdata;
  logic [1:0]              m_axi_rresp;
  logic                    m_axi_rlast;

  // OUTPUT
  logic              m_out_tvalid;
  logic              m_out_tready;
  logic [BEAT_W-1:0] m_out_tdata;
  logic              m_out_tlast;
  logic [TAG_W-1:0]  m_out_tid;
  logic [0:0]        m_out_tuser;
  logic              irq;

  // DESIGN
  bs_ldpc_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pprot              (pprot),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pready             (pready),
      .prdata             (prdata),
      .pslverr            (pslverr),
      .sense_req_valid    (sense_req_valid),
      .sense_req_ready    (sense_req_ready),
      .sense_req_tid      (sense_req_tid),
      .sense_req_key      (sense_req_key),
      .sense_req_page_type(sense_req_page_type),
      .sense_req_mode     (sense_req_mode),
      .sense_flush_req    (sense_flush_req),
      .sense_flush_ack    (sense_flush_ack),
      .s_sense_tvalid     (s_sense_tvalid),
      .s_sense_tready     (s_sense_tready),
      .s_sense_tdata      (s_sense_tdata),
      .s_sense_tlast      (s_sense_tlast),
      .s_sense_tid        (s_sense_tid),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_out_tvalid       (m_out_tvalid),
      .m_out_tready       (m_out_tready),
      .m_out_tdata        (m_out_tdata),
      .m_out_tlast        (m_out_tlast),
      .m_out_tid          (m_out_tid),
      .m_out_tuser        (m_out_tuser),
      .irq                (irq)
  );

  // BUS-FUNCTIONAL MODELS
  bs_tb_apb_master apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pprot  (pprot),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  bs_tb_flash_model flash (
      .clk                (clk),
      .rst_n              (rst_n),
      .sense_req_valid    (sense_req_valid),
      .sense_req_ready    (sense_req_ready),
      .sense_req_tid      (sense_req_tid),
      .sense_req_key      (sense_req_key),
      .sense_req_page_type(sense_req_page_type),
      .sense_req_mode     (sense_req_mode),
      .sense_flush_req    (sense_flush_req),
      .sense_flush_ack    (sense_flush_ack),
      .s_sense_tvalid     (s_sense_tvalid),
      .s_sense_tready     (s_sense_tready),
      .s_sense_tdata      (s_sense_tdata),
      .s_sense_tlast      (s_sense_tlast),
      .s_sense_tid        (s_sense_tid)
  );

  bs_tb_out_sink sink (
      .clk         (clk),
      .rst_n       (rst_n),
      .m_out_tvalid(m_out_tvalid),
      .m_out_tready(m_out_tready),
      .m_out_tdata (m_out_tdata),
      .m_out_tlast (m_out_tlast),
      .m_out_tid   (m_out_tid),
      .m_out_tuser (m_out_tuser)
  );

  bs_tb_dram_slave #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W)
  ) dram (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // ORDER OF DISPATCH AND DRAIN
  // The scheduler's links are watched inside the block. A netlist has no such links, so there the
  // monitor sees them idle and checks nothing.
`ifdef BS_GATE_LEVEL
  `define BS_INNER(link) ('0)
`else
  `define BS_INNER(link) (dut.link)
`endif
  bs_tb_order_monitor order (
      .clk               (clk),
      .rst_n             (rst_n),
      .rx_done_valid     (`BS_INNER(rx_link.done_valid)),
      .rx_done_slot      (`BS_INNER(rx_link.done_slot)),
      .rx_done_status    (`BS_INNER(rx_link.done_status)),
      .rx_done_erased    (`BS_INNER(rx_link.done_erased)),
      .dec_start_valid   (`BS_INNER(dec_link.start_valid)),
      .dec_start_ready   (`BS_INNER(dec_link.start_ready)),
      .dec_start_slot    (`BS_INNER(dec_link.start_slot)),
      .dec_start_mode    (`BS_INNER(dec_link.start_mode)),
      .dec_start_use_mask(`BS_INNER(dec_link.start_use_mask)),
      .dec_done_valid    (`BS_INNER(dec_link.done_valid)),
      .dec_done_slot     (`BS_INNER(dec_link.done_slot)),
      .dec_done_success  (`BS_INNER(dec_link.done_success)),
      .drain_cmd_valid   (`BS_INNER(drain_link.cmd_valid)),
      .drain_cmd_ready   (`BS_INNER(drain_link.cmd_ready)),
      .drain_cmd_op      (`BS_INNER(drain_link.cmd_op)),
      .drain_cmd_slot    (`BS_INNER(drain_link.cmd_slot)),
      .drain_done_valid  (`BS_INNER(drain_link.done_valid)),
      .drain_done_slot   (`BS_INNER(drain_link.done_slot)),
      .drain_done_crc_ok (`BS_INNER(drain_link.done_crc_ok)),
      .defect_present    (1'b1),
      .lookup_valid      (`BS_INNER(defect_link.lookup_valid)),
      .lookup_ready      (`BS_INNER(defect_link.lookup_ready)),
      .lookup_prefetch   (`BS_INNER(defect_link.lookup_prefetch)),
      .lookup_tid        (`BS_INNER(defect_link.lookup_tid)),
      .result_valid      (`BS_INNER(defect_link.result_valid)),
      .result_tid        (`BS_INNER(defect_link.result_tid)),
      .result_outcome    (`BS_INNER(defect_link.result_outcome)),
      .cpl_push          (`BS_INNER(job_link.cpl_valid) && `BS_INNER(job_link.cpl_ready)),
      .write_response    (m_axi_bvalid && m_axi_bready)
  );
  `undef BS_INNER


  // HARNESS STATE
  bs_ref_model model;
  int          tb_errors = 0;
  string       test_name = "";
  int          seed = 1;
  string       pool_path = Z == 256 ? "build/code/pool.hex" : $sformatf("build/code/pool_z%0d.hex", Z);
  string       matrix_path = Z == 256 ?
      "dv/tests/cases/code_matrix.hex" : $sformatf("dv/tests/cases/code_matrix_z%0d.hex", Z);
  int          pool_size = 0;
  longint      cycle = 0;
  longint      watchdog_cycles = DEFAULT_WATCHDOG;
  bit          apb_lock = 1'b0;
  bit          auto_pop = 1'b0;  // a firmware process pops completions in the background
  int unsigned auto_pop_delay_max = 200;
  int unsigned pops = 0;
  logic [31:0] last_matrix_status = '0;
  bit          power_on = 1'b1;
  bit          finishing = 1'b0;
  bit          stop_at_error = 1'b0;  // +STOP_AT_ERROR

  function automatic void tb_error(string msg);
    tb_errors++;
    $display("%0t ERROR: %s", $time, msg);
  endfunction

  function automatic void drain_errors();
    while (model != null && model.messages.size() > 0)
    tb_error({"model: ", model.messages.pop_front()});
    while (flash.errors_q.size() > 0) tb_error(flash.errors_q.pop_front());
    while (sink.errors_q.size() > 0) tb_error(sink.errors_q.pop_front());
    while (dram.errors_q.size() > 0) tb_error(dram.errors_q.pop_front());
    while (order.errors_q.size() > 0) tb_error(order.errors_q.pop_front());
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    drain_errors();
  end

  // APB SNOOP
  // Every completed APB write updates the model, whoever issued it.
  always @(posedge clk) begin
    if (rst_n === 1'b1 && psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && model != null) begin
      if (pwrite && pslverr === 1'b0) begin
        model.observe_write(paddr, pwdata, pstrb, cycle);
        flash.timeout_cycles = model.timeout_cycles();
      end
      if (!pwrite && pslverr === 1'b0 && paddr == ADDR_CPL_HEAD) model.observe_head(prdata);
    end
  end

  // DRAM READ SCOREBOARD
  // Every read address is checked against the entries of the jobs, and every burst is judged
  // on the data and responses it carried, which fixes DEFECT_BAD and DEFECT_MISSES.
  entry_beats_t dram_fill_data[8];
  int unsigned  dram_fill_beats[8];
  bit           dram_fill_error[8];
  dram_addr_t   dram_fill_addr[8];
  bit           dram_fill_open[8];

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      foreach (dram_fill_open[i]) dram_fill_open[i] = 1'b0;
    end else if (model != null) begin
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && dram_fill_open[m_axi_rid]) begin
        if (dram_fill_beats[m_axi_rid] < ENTRY_BEATS)
          dram_fill_data[m_axi_rid][dram_fill_beats[m_axi_rid]] = m_axi_rdata;
        if (m_axi_rresp != 2'b00) dram_fill_error[m_axi_rid] = 1'b1;
        dram_fill_beats[m_axi_rid]++;
        if (m_axi_rlast === 1'b1) begin
          if (dram_fill_beats[m_axi_rid] == ENTRY_BEATS)
            model.observe_fill(dram_fill_addr[m_axi_rid], dram_fill_data[m_axi_rid],
                               dram_fill_error[m_axi_rid]);
          dram_fill_open[m_axi_rid] = 1'b0;
        end
      end
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        model.observe_dram_read(m_axi_araddr, m_axi_arid);
        dram_fill_addr[m_axi_arid] = m_axi_araddr;
        dram_fill_beats[m_axi_arid] = 0;
        dram_fill_error[m_axi_arid] = 1'b0;
        dram_fill_open[m_axi_arid] = 1'b1;
      end
    end
  end

  // DECODED WORD CHECK
  // The decoder's X writes are kept per slot. Every decode that reports success must leave a word
  // with a zero syndrome under the loaded matrix, whatever the termination rule decided.
  plane_t      x_written[NUM_SLOTS];
  int unsigned words_checked = 0;

  function automatic void check_decoded_word(int unsigned slot);
    int unsigned unsatisfied;
    if (slot >= NUM_SLOTS) begin
      tb_error($sformatf("decoder reports success for slot %0d", slot));
      return;
    end
    if (!model.dec.matrix_ok) begin
      tb_error($sformatf("slot %0d: decoder reports success without a valid matrix", slot));
      return;
    end
    for (int c = 0; c < NUM_COLS; c++) begin
      if ($isunknown(x_written[slot][c])) begin
        tb_error($sformatf("slot %0d: decoder reports success, X column %0d never written", slot, c
                 ));
        return;
      end
    end
    unsatisfied = model.dec.syndrome_weight(x_written[slot]);
    if (model.slot_job[slot] != null) model.slot_job[slot].rtl_unsatisfied = unsatisfied;
    if (unsatisfied != 0)
      tb_error($sformatf(
               "slot %0d: decoder reports success, its word fails %0d checks", slot, unsatisfied));
    words_checked++;
  endfunction

`ifndef BS_GATE_LEVEL
  always @(posedge clk) begin
    if (rst_n === 1'b1 && model != null) begin
      if (dut.dec_write_port.en === 1'b1 && dut.dec_write_port.we === 1'b1 &&
          dut.dec_write_port.planes[PLANE_X] === 1'b1 && dut.dec_write_port.slot < NUM_SLOTS &&
          dut.dec_write_port.addr < NUM_COLS)
        x_written[dut.dec_write_port.slot][dut.dec_write_port.addr] =
            dut.dec_write_port.wdata[PLANE_X];
      if (dut.dec_link.done_valid === 1'b1 && dut.dec_link.done_success === 1'b1)
        check_decoded_word(dut.dec_link.done_slot);
    end
  end
`endif

  // RESET BEHAVIOUR AT THE PORTS
  always @(posedge clk) begin
    if (rst_n !== 1'b1 && !power_on) begin
      if (pready !== 1'b0) tb_error("pready not low in reset");
      if (s_sense_tready !== 1'b0) tb_error("s_sense_tready not low in reset");
      if (m_axi_rready !== 1'b0 || m_axi_bready !== 1'b0)
        tb_error("m_axi_rready or m_axi_bready not low in reset");
      if ({sense_req_valid, m_out_tvalid, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid} !== '0)
        tb_error("a valid output is not low in reset");
      if (sense_flush_req !== 1'b0) tb_error("sense_flush_req not low in reset");
      if (irq !== 1'b0) tb_error("irq not low in reset");
    end
    if (rst_n !== 1'b1) power_on <= 1'b0;
  end

  // WATCHDOG
  initial begin
    #0;
    while (cycle < watchdog_cycles) @(posedge clk);
    tb_error($sformatf(
             "watchdog expired after %0d cycles, jobs still open:%s",
             cycle,
             (model == null) ? "" : model.pending_list()
             ));
    finish_test();
  end

  // RESET
  task automatic reset_dut(int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    if (model != null) model.reset();
    flash.timeout_cycles = RESET_SENSE_TIMEOUT;
    repeat ((cycles > 1) ? cycles - 1 : 0) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("%0t reset of %0d cycles released", $time, cycles);
  endtask

  // APB ACCESS
  task automatic lock_apb();
    while (apb_lock) @(posedge clk);
    apb_lock = 1'b1;
  endtask

  // The accesses are tasks of a class, which Verilator compiles once instead of inlining them at
  // each of the tests' calls.
  class reg_access;
    static task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic err);
      lock_apb();
      apb.write(addr, data, 4'hF, err);
      apb_lock = 1'b0;
    endtask

    static task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic err);
      lock_apb();
      apb.read(addr, data, err);
      apb_lock = 1'b0;
    endtask

    static task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
      logic err;
      write(addr, data, err);
      if (err !== 1'b0)
        tb_error($sformatf("APB write 0x%04h = 0x%08h ended with pslverr", addr, data));
    endtask

    static task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
      logic err;
      read(addr, data, err);
      if (err !== 1'b0) tb_error($sformatf("APB read 0x%04h ended with pslverr", addr));
    endtask
  endclass

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data, output logic err);
    reg_access::write(addr, data, err);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data, output logic err);
    reg_access::read(addr, data, err);
  endtask

  task automatic reg_write_ok(input logic [15:0] addr, input logic [31:0] data);
    reg_access::write_ok(addr, data);
  endtask

  task automatic reg_read_ok(input logic [15:0] addr, output logic [31:0] data);
    reg_access::read_ok(addr, data);
  endtask

  // MATRIX
  function automatic int read_matrix_file(string path, ref logic [31:0] entries[$]);
    int          handle;
    string       line;
    logic [31:0] value;
    entries.delete();
    handle = $fopen(path, "r");
    if (handle == 0) return -1;
    while (!$feof(
        handle
    )) begin
      line = "";
      if ($fgets(line, handle) == 0) break;
      for (int i = 0; i + 1 < line.len(); i++) begin
        if (line[i] == "/" && line[i+1] == "/") begin
          line = line.substr(0, i - 1);
          break;
        end
      end
      if ($sscanf(line, "%h", value) == 1) entries.push_back(value);
    end
    $fclose(handle);
    return entries.size();
  endfunction

  task automatic wait_not_busy();
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      reg_read_ok(ADDR_STATUS, status);
      polls++;
    end while (status[2] && polls < POLL_LIMIT);
    if (status[2]) tb_error("STATUS.BUSY does not clear");
  endtask

  task automatic load_matrix(input string path, input bit expect_valid = 1'b1);
    logic [31:0] entries[$];
    logic [31:0] status;
    int unsigned polls = 0;
    if (read_matrix_file(path, entries) <= 0) begin
      tb_error({"cannot read matrix image ", path});
      return;
    end
    wait_not_busy();
    foreach (entries[e]) reg_write_ok(ADDR_MATRIX + 16'(4 * e), entries[e]);
    reg_write_ok(ADDR_MATRIX_COMMIT, 32'h1);
    do begin
      reg_read_ok(ADDR_MATRIX_STATUS, status);
      polls++;
    end while (status[1] && polls < POLL_LIMIT);
    last_matrix_status = status;
    if (status[1]) tb_error("MATRIX_STATUS.CHECKING does not clear");
    else if (expect_valid && !status[0])
      tb_error($sformatf("matrix %s not valid, MATRIX_STATUS 0x%08h", path, status));
  endtask

  // JOBS
  task automatic submit_job(input logic [7:0] tag, input logic [29:0] key,
                            input logic [1:0] page_type, input logic [1:0] first_step,
                            input logic [1:0] last_step, input bit learn, output logic err);
    logic key_err;
    reg_write(ADDR_JOB_KEY, 32'(key), key_err);
    if (key_err !== 1'b0) tb_error("JOB_KEY write ended with pslverr");
    reg_write(ADDR_JOB_SUBMIT, {15'h0, learn, last_step, first_step, 2'b00, page_type, tag}, err);
  endtask

  task automatic submit_ok(input logic [7:0] tag, input logic [29:0] key,
                           input logic [1:0] page_type = 2'd0, input logic [1:0] first_step = 2'd0,
                           input logic [1:0] last_step = 2'd3);
    logic err;
    submit_job(tag, key, page_type, first_step, last_step, 1'b0, err);
    if (err !== 1'b0) tb_error($sformatf("JOB_SUBMIT of tag 0x%02h refused", tag));
  endtask

  // Pops the oldest completion when there is one. The snoop checks it against the model.
  task automatic pop_completion(output logic [31:0] entry, output bit got);
    logic [31:0] status;
    logic        err;
    got = 1'b0;
    entry = '0;
    lock_apb();
    apb.read(ADDR_STATUS, status, err);
    if (err === 1'b0 && status[20:16] != 0) begin
      apb.read(ADDR_CPL_HEAD, entry, err);
      if (err !== 1'b0 || entry == '0)
        tb_error($sformatf("CPL_HEAD reads 0x%08h with CPL_LEVEL %0d", entry, status[20:16]));
      apb.write(ADDR_CPL_POP, 32'h1, 4'hF, err);
      if (err !== 1'b0) tb_error("CPL_POP refused with a completion queued");
      got = 1'b1;
      pops++;
    end
    apb_lock = 1'b0;
  endtask

  task automatic pop_all();
    logic [31:0] entry;
    bit          got;
    do pop_completion(entry, got); while (got);
  endtask

  initial begin
    #0;
    forever begin
      @(posedge clk);
      if (auto_pop && rst_n === 1'b1) begin
        repeat ($urandom_range(auto_pop_delay_max)) @(posedge clk);
        if (auto_pop && rst_n === 1'b1) pop_all();
      end
    end
  end

  // Waits until every job has sent its packet and the block is idle.
  task automatic wait_idle(input longint max_cycles = 2_000_000);
    longint      start = cycle;
    logic [31:0] status;
    while (model.outstanding() > 0 && cycle - start < max_cycles) @(posedge clk);
    if (model.outstanding() > 0) begin
      tb_error($sformatf("jobs not finished after %0d cycles:%s", max_cycles, model.pending_list()
               ));
      return;
    end
    while (!flash.quiet() && cycle - start < max_cycles) @(posedge clk);
    if (!flash.quiet()) tb_error("the flash model still has packets to send");
    do begin
      if (auto_pop) pop_all();
      reg_read_ok(ADDR_STATUS, status);
      if (status[2] || auto_pop && status[20:16] != 0) repeat (20) @(posedge clk);
    end while ((status[2] || auto_pop && status[20:16] != 0) && cycle - start < max_cycles);
    if (status[2])
      tb_error($sformatf("STATUS.BUSY still set when every job has finished (0x%08h)", status));
  endtask

  // Compares every statistic but STALL_CYCLES with the model. Call it while idle.
  task automatic check_stats();
    logic [31:0] value;
    logic [31:0] status;
    stat_e       name;
    logic [31:0] hits;
    string       defect_text;
    for (int n = 0; n < NUM_STATS; n++) begin
      reg_read_ok(stat_register(n), value);
      name = stat_e'(n);
      if (n == STAT_DEFECT_HITS) hits = value;
      if (n == STAT_STALL_CYCLES) check_stall_cycles(value, 1'b1);
      else if (n != STAT_DEFECT_HITS && value != 32'(model.stat[n]))
        tb_error($sformatf(
                 "STAT %0d (%s) is %0d, expected %0d", n, name.name(), value, model.stat[n]));
    end
    defect_text = model.check_defect_counts(hits, model.stat[STAT_DEFECT_MISSES]);
    if (defect_text != "") tb_error(defect_text);
    reg_read_ok(ADDR_STATUS, status);
    if (status[20:16] != model.cpl_expected.size())
      tb_error($sformatf("CPL_LEVEL is %0d, expected %0d", status[20:16], model.cpl_expected.size()
               ));
    reg_read_ok(ADDR_IRQ_STATUS, value);
    if (value[0] != (model.cpl_expected.size() != 0) || value[2] != model.sense_error ||
        value[3] != model.defect_error)
      tb_error($sformatf(
               "IRQ_STATUS is 0x%08h, expected CPL_PENDING %0d SENSE_ERROR %0d DEFECT_ERROR %0d",
               value,
               model.cpl_expected.size() != 0,
               model.sense_error,
               model.defect_error
               ));
    if (model.learn_writes.size() != 0)
      tb_error($sformatf(
               "%0d predicted learner write-backs never reached DRAM, the first of job %0d",
               model.learn_writes.size(),
               model.learn_writes[0].job_serial
               ));
  endtask

  // STATISTICS WHILE JOBS RUN
  // Exact once idle. While jobs run, each statistic lies between the model's count when every
  // job then in flight had finished and the model's count now, because the model predicts each
  // event before the block can count it. A read of the statistics follows every finished job of
  // the job-flow tests.
  typedef struct {
    longint unsigned stat[NUM_STATS];
    int unsigned     open_serials[$];
    int unsigned     epoch;
  } stat_snapshot_t;

  int unsigned     stat_epoch = 0;  // steps at every STAT_CLEAR and reset
  stat_snapshot_t  stat_snapshots[$];
  int unsigned     running_stat_checks = 0;
  bit              running_stats_on = 1'b0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      stat_epoch++;
    end else if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 &&
                 pslverr === 1'b0 && paddr == ADDR_STAT_CLEAR) begin
      stat_epoch++;
      order.stats_cleared();
    end
  end

  // STALL_CYCLES is exact when every frame since the last clear ran alone, else bounded below.
  function automatic void check_stall_cycles(logic [31:0] value, bit idle);
    if (order.stall_unknown == 0 && value != 32'(order.stall_exact))
      tb_error($sformatf(
               "STAT STALL_CYCLES is %0d, expected %0d over %0d frames alone",
               value,
               order.stall_exact,
               order.frames_alone
               ));
    else if (value < 32'(order.stall_exact))
      tb_error($sformatf(
               "STAT STALL_CYCLES is %0d, below %0d of the frames that ran alone",
               value,
               order.stall_exact
               ));
  endfunction

  function automatic void take_stat_snapshot();
    stat_snapshot_t snapshot;
    snapshot.stat  = model.stat;
    snapshot.epoch = stat_epoch;
    foreach (model.jobs[i]) begin
      if (model.jobs[i].state != JOB_DONE && model.jobs[i].state != JOB_LOST)
        snapshot.open_serials.push_back(model.jobs[i].serial);
    end
    stat_snapshots.push_back(snapshot);
  endfunction

  // The newest snapshot whose open jobs have all finished.
  function automatic int settled_snapshot();
    for (int i = stat_snapshots.size() - 1; i >= 0; i--) begin
      bit settled = 1'b1;
      if (stat_snapshots[i].epoch != stat_epoch) return -1;
      foreach (stat_snapshots[i].open_serials[j]) begin
        if (model.jobs[stat_snapshots[i].open_serials[j]].state != JOB_DONE) settled = 1'b0;
      end
      if (settled) return i;
    end
    return -1;
  endfunction

  task automatic check_stats_running();
    logic [31:0]     value[NUM_STATS];
    int unsigned     epoch = stat_epoch;
    int              base;
    longint unsigned low;
    longint unsigned high;
    stat_e           name;
    lock_apb();
    base = settled_snapshot();
    take_stat_snapshot();
    for (int n = 0; n < NUM_STATS; n++) begin
      logic err;
      apb.read(stat_register(n), value[n], err);
      if (err !== 1'b0) tb_error($sformatf("STAT %0d read ended with pslverr", n));
    end
    apb_lock = 1'b0;
    if (epoch != stat_epoch || rst_n !== 1'b1) return;
    running_stat_checks++;
    for (int n = 0; n < NUM_STATS; n++) begin
      name = stat_e'(n);
      high = model.stat[n];
      low  = (base >= 0) ? stat_snapshots[base].stat[n] : 0;
      case (n)
        STAT_STALL_CYCLES: begin
          check_stall_cycles(value[n], 1'b0);
          continue;
        end
        STAT_TID_DROPS: begin
          // a dropped packet may be counted at its first beat, the model counts it at its last
          high += (flash.active != null);
          low = 0;
        end
        STAT_JOBS_DONE: low = (low > NUM_SLOTS) ? low - NUM_SLOTS : 0;  // held by a full queue
        // a prefetch counts as a hit or a miss by how far its fill has come
        STAT_DEFECT_HITS, STAT_DEFECT_MISSES: continue;
        default: ;
      endcase
      if (value[n] < low || value[n] > high)
        tb_error($sformatf(
                 "STAT %0d (%s) is %0d with jobs in flight, expected %0d to %0d",
                 n,
                 name.name(),
                 value[n],
                 low,
                 high
                 ));
    end
    if (base > 0) stat_snapshots = stat_snapshots[base:$];
  endtask

  task automatic require_pool(int unsigned count = 1);
    if (pool_size < int'(count))
      tb_error($sformatf(
               "codeword pool %s holds %0d words, the test needs %0d", pool_path, pool_size, count
               ));
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // A slot still waiting for the decoder or the formatter at the end is a lost request, unless
  // the test ends in reset.
  function automatic void check_order_end();
    string waiting = order.waiting();
    $display(
        "order: %0d dispatches (%0d with another slot ready), %0d formatter commands (%0d with another slot waiting), %0d same-cycle requests (%0d for the formatter)",
        order.dispatches, order.dispatches_contested, order.drains, order.drains_contested,
        order.ties, order.drain_ties);
    $display("statistics: %0d reads with jobs in flight, %0d stall cycles over %0d frames alone",
             running_stat_checks, order.stall_exact, order.frames_alone);
    $display("learner order: %0d completions pushed after a learner write", order.learner_pushes);
    $display("decoded words: %0d successes checked for a zero syndrome", words_checked);
    if (waiting != "" && rst_n === 1'b1) tb_error({"order: requests never served:", waiting});
  endfunction

  // END OF TEST
  task automatic finish_test();
    if (finishing) return;
    finishing = 1'b1;
    drain_errors();
    if (model.outstanding() != 0)
      tb_error($sformatf("%0d jobs never completed:%s", model.outstanding(), model.pending_list()));
    tb_errors += apb.errors;
    check_order_end();
`ifndef BS_GATE_LEVEL
    foreach (model.jobs[i]) begin
      if (model.jobs[i].state == JOB_DONE && model.jobs[i].status == STATUS_OK &&
          model.jobs[i].send_data && model.jobs[i].rtl_unsatisfied != 0)
        tb_error($sformatf(
                 "%s completed OK without a decoded word of zero syndrome", model.jobs[i].describe()
                 ));
    end
`endif
    $display(
        "%0t test %s seed %0d: %0d jobs, %0d packets, %0d sense requests, %0d timed out (%0d by the guard), %0d packets to drop, %0d errors",
        $time, test_name, seed, model.jobs.size(), sink.packets, flash.requests, flash.late_reads,
        flash.forced_late, flash.drops_sent, tb_errors);
    if (tb_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("test %s failed with %0d errors", test_name, tb_errors);
    end
    $finish;
  endtask

  // TEST PROCESSES
  // Every test runs in a process of its own, so that no simulator has to build one routine that
  // holds every test.
  bit known_tests[string];
  bit test_started;
  bit test_handled;

  `define BS_TEST(NAME, TASK) \
  initial begin \
    known_tests[NAME] = 1'b1; \
    wait (test_started); \
    if (test_name == NAME) begin \
      TASK(); \
      test_handled = 1'b1; \
    end \
  end

  `include "tests_regs.svh"
  `include "tests_flow.svh"
`ifndef BS_GATE_LEVEL
  `include "tests_gaps.svh"
`endif

  // Statistics after every finished job of the job-flow tests.
  initial begin
    int unsigned done_before;
    int unsigned done_now;
    done_before = 0;
    wait (test_started);
    running_stats_on = test_name.substr(0, 4) == "flow_";
    forever begin
      @(posedge clk);
      if (!running_stats_on || finishing || model == null || rst_n !== 1'b1) continue;
      done_now = 0;
      foreach (model.jobs[i]) done_now += (model.jobs[i].state == JOB_DONE);
      if (done_now > done_before) begin
        done_before = done_now;
        check_stats_running();
      end
    end
  end
  `include "tests_defect.svh"
  `include "tests_learn.svh"
  `include "tests_smoke.svh"
  `include "tests_paths.svh"
`ifndef BS_GATE_LEVEL
  `include "tests_joins.svh"
  `include "tests_rebuild.svh"
  `include "tests_mask_wait.svh"
  `include "tests_stress.svh"
  `include "tests_meet.svh"
  `include "tests_tid.svh"
  `include "tests_owed.svh"
`endif

  // TEST DISPATCH
  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    if (!$value$plusargs("SEED=%d", seed)) void'($value$plusargs("verilator+seed+%d", seed));
    void'($value$plusargs("POOL=%s", pool_path));
    void'($value$plusargs("MATRIX=%s", matrix_path));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    stop_at_error = $test$plusargs("STOP_AT_ERROR");
    process::self().srandom(seed);
    void'($urandom(seed));
    model = new();
    flash.model = model;
    sink.model = model;
    order.model = model;
    pool_size = flash.load_pool(pool_path);
    if (pool_size < 0) pool_size = 0;
    $display("test %s seed %0d pool %s (%0d words)", test_name, seed, pool_path, pool_size);

    regs_model = new();
    reset_dut(8);
    if (known_tests.exists(test_name)) begin
      test_started = 1'b1;
      wait (test_handled);
    end else begin
      tb_error($sformatf("unknown test '%s'", test_name));
    end
    wait_cycles(20);
    finish_test();
  end

  // STOP AT THE FIRST ERROR
  // Mutation runs end as soon as the test has failed, instead of running on to the watchdog. The
  // block comes last, so that the processes above keep their random seeds.
  always @(posedge clk) begin
    if (stop_at_error && !finishing && (tb_errors != 0 || apb.errors != 0)) finish_test();
  end

endmodule
