// Reset check of the synthesized block, started with every flop and RAM word unknown.
`timescale 1ns / 1ps

module tb_gate_reset;
  import bs_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // PORTS
  logic              pready;
  logic [31:0]       prdata;
  logic              pslverr;
  logic              sense_req_valid;
  logic [TID_W-1:0]  sense_req_tid;
  logic [KEY_W-1:0]  sense_req_key;
  logic [1:0]        sense_req_page_type;
  logic [1:0]        sense_req_mode;
  logic              sense_flush_req;
  logic              s_sense_tready;
  logic              m_axi_awvalid;
  logic [2:0]        m_axi_awid;
  logic [39:0]       m_axi_awaddr;
  logic [7:0]        m_axi_awlen;
  logic [2:0]        m_axi_awsize;
  logic [1:0]        m_axi_awburst;
  logic [3:0]        m_axi_awcache;
  logic [2:0]        m_axi_awprot;
  logic              m_axi_wvalid;
  logic [127:0]      m_axi_wdata;
  logic [15:0]       m_axi_wstrb;
  logic              m_axi_wlast;
  logic              m_axi_bready;
  logic              m_axi_arvalid;
  logic [2:0]        m_axi_arid;
  logic [39:0]       m_axi_araddr;
  logic [7:0]        m_axi_arlen;
  logic [2:0]        m_axi_arsize;
  logic [1:0]        m_axi_arburst;
  logic [3:0]        m_axi_arcache;
  logic [2:0]        m_axi_arprot;
  logic              m_axi_rready;
  logic              m_out_tvalid;
  logic [BEAT_W-1:0] m_out_tdata;
  logic              m_out_tlast;
  logic [TAG_W-1:0]  m_out_tid;
  logic [0:0]        m_out_tuser;
  logic              irq;

  // DESIGN
  // Every input is idle and known. The channel controller answers the reset flush at once.
  bs_ldpc_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .psel               (1'b0),
      .penable            (1'b0),
      .pwrite             (1'b0),
      .paddr              (16'h0),
      .pprot              (3'h0),
      .pwdata             (32'h0),
      .pstrb              (4'h0),
      .pready             (pready),
      .prdata             (prdata),
      .pslverr            (pslverr),
      .sense_req_valid    (sense_req_valid),
      .sense_req_ready    (1'b1),
      .sense_req_tid      (sense_req_tid),
      .sense_req_key      (sense_req_key),
      .sense_req_page_type(sense_req_page_type),
      .sense_req_mode     (sense_req_mode),
      .sense_flush_req    (sense_flush_req),
      .sense_flush_ack    (sense_flush_req),
      .s_sense_tvalid     (1'b0),
      .s_sense_tready     (s_sense_tready),
      .s_sense_tdata      ('0),
      .s_sense_tlast      (1'b0),
      .s_sense_tid        ('0),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (1'b1),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (1'b1),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (1'b0),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (3'h0),
      .m_axi_bresp        (2'h0),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (1'b1),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_rvalid       (1'b0),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (3'h0),
      .m_axi_rdata        (128'h0),
      .m_axi_rresp        (2'h0),
      .m_axi_rlast        (1'b0),
      .m_out_tvalid       (m_out_tvalid),
      .m_out_tready       (1'b1),
      .m_out_tdata        (m_out_tdata),
      .m_out_tlast        (m_out_tlast),
      .m_out_tid          (m_out_tid),
      .m_out_tuser        (m_out_tuser),
      .irq                (irq)
  );

  // CONTROL OUTPUTS
  logic [11:0] controls;
  string control_names[12] = '{
      "pready",
      "pslverr",
      "sense_req_valid",
      "sense_flush_req",
      "s_sense_tready",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "m_out_tvalid",
      "irq"
  };

  assign controls = {
    irq,
    m_out_tvalid,
    m_axi_rready,
    m_axi_arvalid,
    m_axi_bready,
    m_axi_wvalid,
    m_axi_awvalid,
    s_sense_tready,
    sense_flush_req,
    sense_req_valid,
    pslverr,
    pready
  };

  // SEQUENCE
  // The last reset edge and every cycle after it must show each control output at 0 or 1.
  int errors = 0;

  task automatic check_controls(string when);
    for (int n = 0; n < $bits(controls); n++) begin
      if ($isunknown(controls[n])) begin
        errors++;
        if (errors <= 20) $error("%s: %s is %b", when, control_names[n], controls[n]);
      end
    end
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_controls("last reset cycle");
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls($sformatf("cycle %0d after reset", cycle));
    end
    if (errors != 0) $fatal(1, "gate reset: %0d unknown control outputs", errors);
    $display("gate reset: every control output known for %0d cycles after reset", CHECK_CYCLES);
    $finish;
  end

endmodule
