// Soft-decision read-recovery engine with flat ports.
module bs_ldpc_top
  import bs_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,

    // APB4 SLAVE
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic [15:0]        paddr,
    input  logic [2:0]         pprot,
    input  logic [31:0]        pwdata,
    input  logic [3:0]         pstrb,
    output logic               pready,
    output logic [31:0]        prdata,
    output logic               pslverr,

    // SENSE REQUEST
    output logic               sense_req_valid,
    input  logic               sense_req_ready,
    output logic [TID_W-1:0]   sense_req_tid,
    output logic [KEY_W-1:0]   sense_req_key,
    output logic [1:0]         sense_req_page_type,
    output logic [1:0]         sense_req_mode,
    output logic               sense_flush_req,
    input  logic               sense_flush_ack,

    // SENSE DATA
    input  logic               s_sense_tvalid,
    output logic               s_sense_tready,
    input  logic [BEAT_W-1:0]  s_sense_tdata,
    input  logic               s_sense_tlast,
    input  logic [TID_W-1:0]   s_sense_tid,

    // AXI4 MASTER
    output logic               m_axi_awvalid,
    input  logic               m_axi_awready,
    output logic [2:0]         m_axi_awid,
    output logic [39:0]        m_axi_awaddr,
    output logic [7:0]         m_axi_awlen,
    output logic [2:0]         m_axi_awsize,
    output logic [1:0]         m_axi_awburst,
    output logic [3:0]         m_axi_awcache,
    output logic [2:0]         m_axi_awprot,
    output logic               m_axi_wvalid,
    input  logic               m_axi_wready,
    output logic [127:0]       m_axi_wdata,
    output logic [15:0]        m_axi_wstrb,
    output logic               m_axi_wlast,
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,
    input  logic [2:0]         m_axi_bid,
    input  logic [1:0]         m_axi_bresp,
    output logic               m_axi_arvalid,
    input  logic               m_axi_arready,
    output logic [2:0]         m_axi_arid,
    output logic [39:0]        m_axi_araddr,
    output logic [7:0]         m_axi_arlen,
    output logic [2:0]         m_axi_arsize,
    output logic [1:0]         m_axi_arburst,
    output logic [3:0]         m_axi_arcache,
    output logic [2:0]         m_axi_arprot,
    input  logic               m_axi_rvalid,
    output logic               m_axi_rready,
    input  logic [2:0]         m_axi_rid,
    input  logic [127:0]       m_axi_rdata,
    input  logic [1:0]         m_axi_rresp,
    input  logic               m_axi_rlast,

    // DATA OUT
    output logic               m_out_tvalid,
    input  logic               m_out_tready,
    output logic [BEAT_W-1:0]  m_out_tdata,
    output logic               m_out_tlast,
    output logic [TAG_W-1:0]   m_out_tid,
    output logic [0:0]         m_out_tuser,

    output logic               irq
);

  // UNIT CONNECTIONS
  cfg_t                 cfg;
  logic [NUM_STATS-1:0] scheduler_stat;
  logic [NUM_STATS-1:0] receiver_stat;
  logic [NUM_STATS-1:0] decoder_stat;
  logic [NUM_STATS-1:0] formatter_stat;
  logic [NUM_STATS-1:0] cache_stat;
  logic [NUM_STATS-1:0] learner_stat;
  logic [NUM_STATS-1:0] stat_event;

  bs_job_if job_link ();
  bs_matrix_if matrix_link ();
  bs_sense_req_if sense_req_link ();
  bs_rx_if rx_link ();
  bs_dec_if dec_link ();
  bs_drain_if drain_link ();
  bs_defect_if defect_link ();
  bs_learn_job_if learn_job_link ();
  bs_learn_if learn_entry_link ();
  bs_axi_if dram_link ();
  bs_slot_if rx_port ();
  bs_slot_if dec_read_port ();
  bs_slot_if dec_write_port ();
  bs_slot_if drain_port ();
  bs_slot_if mask_port ();
  bs_slot_if learn_port ();

  assign stat_event = scheduler_stat | receiver_stat | decoder_stat | formatter_stat | cache_stat |
      learner_stat;

  // REGISTERS
  bs_apb_regs u_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pprot     (pprot),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pready    (pready),
      .prdata    (prdata),
      .pslverr   (pslverr),
      .job       (job_link.regs),
      .matrix    (matrix_link.master),
      .cfg       (cfg),
      .stat_event(stat_event),
      .irq       (irq)
  );

  // SCHEDULER
  bs_job_scheduler u_scheduler (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .job       (job_link.scheduler),
      .sense_req (sense_req_link.scheduler),
      .rx        (rx_link.scheduler),
      .dec       (dec_link.scheduler),
      .drain     (drain_link.scheduler),
      .defect    (defect_link.scheduler),
      .learn     (learn_job_link.scheduler),
      .stat_event(scheduler_stat)
  );

  assign sense_req_valid           = sense_req_link.req_valid;
  assign sense_req_link.req_ready  = sense_req_ready;
  assign sense_req_tid             = sense_req_link.req_tid;
  assign sense_req_key             = sense_req_link.req_key;
  assign sense_req_page_type       = sense_req_link.req_page_type;
  assign sense_req_mode            = sense_req_link.req_mode;
  assign sense_flush_req           = sense_req_link.flush_req;
  assign sense_req_link.flush_ack  = sense_flush_ack;

  // SENSE RECEIVER
  bs_sense_rx u_sense_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .s_tvalid  (s_sense_tvalid),
      .s_tready  (s_sense_tready),
      .s_tdata   (s_sense_tdata),
      .s_tlast   (s_sense_tlast),
      .s_tid     (s_sense_tid),
      .rx        (rx_link.receiver),
      .slot      (rx_port.client),
      .stat_event(receiver_stat)
  );

  // SLOT BUFFER
  bs_slot_buffer u_slot_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_port       (rx_port.buffer),
      .dec_read_port (dec_read_port.buffer),
      .dec_write_port(dec_write_port.buffer),
      .drain_port    (drain_port.buffer),
      .mask_port     (mask_port.buffer),
      .learn_port    (learn_port.buffer)
  );

  // DECODER
  bs_ldpc_decoder u_decoder (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .dec        (dec_link.decoder),
      .matrix     (matrix_link.ram),
      .plane_read (dec_read_port.client),
      .plane_write(dec_write_port.client),
      .stat_event (decoder_stat)
  );

  // OUTPUT FORMATTER
  bs_output_formatter u_formatter (
      .clk       (clk),
      .rst_n     (rst_n),
      .drain     (drain_link.formatter),
      .slot      (drain_port.client),
      .m_tvalid  (m_out_tvalid),
      .m_tready  (m_out_tready),
      .m_tdata   (m_out_tdata),
      .m_tlast   (m_out_tlast),
      .m_tid     (m_out_tid),
      .m_tuser   (m_out_tuser[0]),
      .stat_event(formatter_stat)
  );

  // DEFECT-MAP CACHE
  bs_defect_cache u_defect_cache (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .lookup    (defect_link.cache),
      .learn     (learn_entry_link.cache),
      .mask_port (mask_port.client),
      .axi       (dram_link.master),
      .stat_event(cache_stat)
  );

  // STUCK-CELL LEARNER
  bs_stuck_learner u_learner (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .job       (learn_job_link.learner),
      .entry     (learn_entry_link.learner),
      .slot      (learn_port.client),
      .stat_event(learner_stat)
  );

  // DRAM PORT
  assign m_axi_awvalid     = dram_link.awvalid;
  assign dram_link.awready = m_axi_awready;
  assign m_axi_awid        = dram_link.awid;
  assign m_axi_awaddr      = dram_link.awaddr;
  assign m_axi_awlen       = dram_link.awlen;
  assign m_axi_awsize      = dram_link.awsize;
  assign m_axi_awburst     = dram_link.awburst;
  assign m_axi_awcache     = dram_link.awcache;
  assign m_axi_awprot      = dram_link.awprot;
  assign m_axi_wvalid      = dram_link.wvalid;
  assign dram_link.wready  = m_axi_wready;
  assign m_axi_wdata       = dram_link.wdata;
  assign m_axi_wstrb       = dram_link.wstrb;
  assign m_axi_wlast       = dram_link.wlast;
  assign dram_link.bvalid  = m_axi_bvalid;
  assign m_axi_bready      = dram_link.bready;
  assign dram_link.bid     = m_axi_bid;
  assign dram_link.bresp   = m_axi_bresp;
  assign m_axi_arvalid     = dram_link.arvalid;
  assign dram_link.arready = m_axi_arready;
  assign m_axi_arid        = dram_link.arid;
  assign m_axi_araddr      = dram_link.araddr;
  assign m_axi_arlen       = dram_link.arlen;
  assign m_axi_arsize      = dram_link.arsize;
  assign m_axi_arburst     = dram_link.arburst;
  assign m_axi_arcache     = dram_link.arcache;
  assign m_axi_arprot      = dram_link.arprot;
  assign dram_link.rvalid  = m_axi_rvalid;
  assign m_axi_rready      = dram_link.rready;
  assign dram_link.rid     = m_axi_rid;
  assign dram_link.rdata   = m_axi_rdata;
  assign dram_link.rresp   = m_axi_rresp;
  assign dram_link.rlast   = m_axi_rlast;

endmodule
