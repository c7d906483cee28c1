// APB4 register file with the job and completion queues, matrix window, interrupts and statistics.
module bs_apb_regs (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    input  logic [                 15:0] paddr,
    input  logic [                  2:0] pprot,
    input  logic [                 31:0] pwdata,
    input  logic [                  3:0] pstrb,
    output logic                         pready,
    output logic [                 31:0] prdata,
    output logic                         pslverr,
    bs_job_if.regs                job,
    bs_matrix_if.master           matrix,
    output bs_pkg::cfg_t                 cfg,
    input  logic [bs_pkg::NUM_STATS-1:0] stat_event,  // one-cycle pulses, indexed by stat_e
    output logic                         irq
);
  import bs_pkg::*;

  // ADDRESS MAP
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_VERSION = 16'h0004;
  localparam logic [15:0] ADDR_STATUS = 16'h0008;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0010;
  localparam logic [15:0] ADDR_DEC_CFG = 16'h0014;
  localparam logic [15:0] ADDR_ITER_LIMITS = 16'h0018;
  localparam logic [15:0] ADDR_ERASED_THRESHOLD = 16'h001C;
  localparam logic [15:0] ADDR_SENSE_TIMEOUT = 16'h0020;
  localparam logic [15:0] ADDR_LEARN_CFG = 16'h0024;
  localparam logic [15:0] ADDR_DEFECT_BASE_LO = 16'h0028;
  localparam logic [15:0] ADDR_DEFECT_BASE_HI = 16'h002C;
  localparam logic [15:0] ADDR_DEFECT_SIZE = 16'h0030;
  localparam logic [15:0] ADDR_JOB_KEY = 16'h0040;
  localparam logic [15:0] ADDR_JOB_SUBMIT = 16'h0044;
  localparam logic [15:0] ADDR_CPL_HEAD = 16'h0048;
  localparam logic [15:0] ADDR_CPL_POP = 16'h004C;
  localparam logic [15:0] ADDR_MATRIX_COMMIT = 16'h0050;
  localparam logic [15:0] ADDR_MATRIX_STATUS = 16'h0054;
  localparam logic [15:0] ADDR_STAT_CLEAR = 16'h0140;
  localparam logic [15:0] ADDR_DEFECT_REBUILDS = 16'h0144;  // statistic 16, past the window
  localparam logic [9:0] PAGE_LLR_TABLE = 10'h002;  // paddr[15:6] of 0x080 to 0x0BC
  localparam logic [9:0] PAGE_STAT = 10'h004;  // paddr[15:6] of 0x100 to 0x13C
  localparam logic [3:0] PAGE_MATRIX = 4'h1;  // paddr[15:12] of 0x1000 to 0x19FC

  // WRITE TARGETS
  localparam int unsigned WRITE_IRQ_STATUS = 0;
  localparam int unsigned WRITE_IRQ_ENABLE = 1;
  localparam int unsigned WRITE_DEC_CFG = 2;
  localparam int unsigned WRITE_ITER_LIMITS = 3;
  localparam int unsigned WRITE_ERASED_THRESHOLD = 4;
  localparam int unsigned WRITE_SENSE_TIMEOUT = 5;
  localparam int unsigned WRITE_LEARN_CFG = 6;
  localparam int unsigned WRITE_DEFECT_BASE_LO = 7;
  localparam int unsigned WRITE_DEFECT_BASE_HI = 8;
  localparam int unsigned WRITE_DEFECT_SIZE = 9;
  localparam int unsigned WRITE_JOB_KEY = 10;
  localparam int unsigned WRITE_JOB_SUBMIT = 11;
  localparam int unsigned WRITE_CPL_POP = 12;
  localparam int unsigned WRITE_MATRIX_COMMIT = 13;
  localparam int unsigned WRITE_STAT_CLEAR = 14;
  localparam int unsigned WRITE_LLR_TABLE = 15;
  localparam int unsigned NUM_WRITES = 16;

  localparam logic [31:0] ID_VALUE = 32'h42534C44;
  localparam logic [31:0] VERSION_VALUE = 32'h00010000;

  // FIELDS AND RESET VALUES
  localparam int unsigned NUM_IRQS = 4;
  localparam int unsigned IRQ_CPL_PENDING = 0;
  localparam int unsigned IRQ_MATRIX_ERROR = 1;
  localparam int unsigned IRQ_SENSE_ERROR = 2;
  localparam int unsigned IRQ_DEFECT_ERROR = 3;
  localparam int unsigned LEVEL_W = $clog2(JOB_QUEUE_DEPTH + 1);
  localparam int unsigned STAT_W = 32;
  localparam int unsigned MATRIX_ERROR_W = 4;
  localparam int unsigned NUM_READ_MODES = 3;
  localparam int unsigned DEFECT_BASE_LO_W = 23;  // address bits 31:9
  localparam int unsigned DEFECT_BASE_HI_W = 8;  // address bits 39:32
  localparam int unsigned DEFECT_SIZE_W = 5;

  localparam logic [OFFSET_W-1:0] OFFSET_RESET = 4'd1;
  localparam logic [ITER_W-1:0] ITER_LIMIT_RESET = 6'd20;
  localparam logic [ZERO_COUNT_W-1:0] ERASED_THRESHOLD_RESET = 16'd64;
  localparam logic [TIMEOUT_W-1:0] SENSE_TIMEOUT_RESET = 24'h100000;
  localparam logic [3:0] RELIABILITY_RESET = 4'd4;
  localparam logic [3:0] PROMOTE_RESET = 4'd3;
  localparam logic [3:0] AGE_LIMIT_RESET = 4'd8;
  localparam logic [DEFECT_SIZE_W-1:0] DEFECT_SIZE_RESET = 5'd10;

  // APB STATE
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_DECODE,
    APB_MATRIX_READ,
    APB_RESPOND
  } apb_state_e;

  apb_state_e apb_state_q;
  logic [1:0] matrix_wait_q;
  logic [31:0] prdata_q;
  logic pslverr_q;

  // REGISTERED REQUEST
  logic setup;
  logic [15:0] addr_q;
  logic pwrite_q;
  logic [31:0] wdata_q;
  logic [3:0] wstrb_q;

  // REGISTERS
  logic [NUM_IRQS-1:1] irq_sticky_q;
  logic [NUM_IRQS-1:0] irq_enable_q;
  logic [OFFSET_W-1:0] offset_q;
  logic early_term_q;
  logic [3:0][ITER_W-1:0] iter_limit_q;
  logic [ZERO_COUNT_W-1:0] erased_threshold_q;
  logic [TIMEOUT_W-1:0] sense_timeout_q;
  logic [3:0] reliability_q;
  logic [3:0] promote_q;
  logic [3:0] age_limit_q;
  logic [DEFECT_BASE_LO_W-1:0] defect_base_lo_q;
  logic [DEFECT_BASE_HI_W-1:0] defect_base_hi_q;
  logic [DEFECT_SIZE_W-1:0] defect_size_q;
  key_t job_key_q;
  logic matrix_valid_q;
  logic [MATRIX_ERROR_W-1:0] matrix_error_q;
  logic [EDGE_W-1:0] matrix_edges_q;
  logic [STAT_W-1:0] stat_q [NUM_STATS];

  // INTERRUPT SOURCES
  logic [NUM_IRQS-1:1] irq_set;
  logic [NUM_IRQS-1:1] irq_clear;
  logic [NUM_IRQS-1:0] irq_status;

  // QUEUES
  logic job_push;
  job_t job_push_data;
  logic job_full;
  logic job_empty;
  logic [LEVEL_W-1:0] job_level;
  logic cpl_pop;
  cpl_t cpl_head;
  logic cpl_full;
  logic cpl_empty;
  logic [LEVEL_W-1:0] cpl_level;

  // MATRIX PORT
  logic window_en_q;
  logic window_we_q;
  logic check_start;
  logic checking;
  logic check_read_en;
  logic [EDGE_W-1:0] check_read_addr;
  logic check_done;
  logic [MATRIX_ERROR_W-1:0] check_error;
  logic [EDGE_W-1:0] check_edges;

  // DECODE
  logic decode;
  logic busy;
  logic full_strobe;
  logic [31:0] strobe_mask;
  logic [1:0] llr_page;
  logic [1:0] llr_mode;
  logic [3:0] stat_index;
  logic [9:0] matrix_index;
  logic is_llr_table;
  logic is_stat;
  logic is_matrix;
  logic mapped;
  logic read_only;
  logic locked;
  logic refused;
  logic write_ok;
  logic [31:0] read_value;
  logic [31:0] llr_read_value;
  llr_tables_t llr_tables;
  logic [31:0] irq_enable_image;
  logic [31:0] dec_cfg_image;
  logic [31:0] iter_limits_image;
  logic [31:0] erased_threshold_image;
  logic [31:0] sense_timeout_image;
  logic [31:0] learn_cfg_image;
  logic [31:0] defect_base_lo_image;
  logic [31:0] defect_base_hi_image;
  logic [31:0] defect_size_image;
  logic [31:0] job_key_image;
  logic [3:0][ITER_W-1:0] iter_limit_write;
  logic [TIMEOUT_W-1:0] sense_timeout_write;
  logic iter_limits_zero;
  logic sense_timeout_zero;
  logic submit_refused;
  logic window_read;
  logic window_write;

  // REGISTERED WRITE
  logic [NUM_WRITES-1:0] write_select;
  logic [NUM_WRITES-1:0] write_q;  // one-hot, in the cycle after the decode
  logic [31:0] write_mask;

  function automatic logic [31:0] merge(logic [31:0] current, logic [31:0] written,
                                        logic [31:0] mask);
    return (current & ~mask) | (written & mask);
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // REQUEST
  // The request is registered in the first cycle that PSEL is seen in the idle state, which is the
  // setup phase, or the access phase of a transfer that was started while in reset. The APB inputs
  // then reach nothing but these flops and the state, because the bridge leaves them little of the
  // period.
  assign setup = psel && (apb_state_q == APB_IDLE);

  always_ff @(posedge clk) begin
    if (setup) begin
      addr_q   <= paddr;
      pwrite_q <= pwrite;
      wdata_q  <= pwdata;
      wstrb_q  <= pstrb;
    end
  end

  // ACCESS DECODE
  // Every access is judged in the cycle after its request is registered, on the state of the
  // block in that cycle. Its response and any write are registered there, and the write takes
  // effect at the end of the transfer. The request is held until the transfer has ended, so the
  // write registers, the LLR tables and the matrix port take their address and data from it.
  assign decode = (apb_state_q == APB_DECODE);
  assign busy = !job_empty || job.slots_busy;
  assign full_strobe = (wstrb_q == 4'b1111);
  assign strobe_mask = byte_mask(wstrb_q);

  assign llr_page = addr_q[5:4];
  assign llr_mode = addr_q[3:2];
  assign stat_index = addr_q[5:2];
  assign matrix_index = addr_q[11:2];
  assign is_llr_table = (addr_q[15:6] == PAGE_LLR_TABLE) && (addr_q[1:0] == 2'b00) &&
      (32'(llr_mode) < NUM_READ_MODES);
  assign is_stat = (addr_q[15:6] == PAGE_STAT) && (addr_q[1:0] == 2'b00);
  assign is_matrix = (addr_q[15:12] == PAGE_MATRIX) && (addr_q[1:0] == 2'b00) &&
      (32'(matrix_index) < MAX_EDGES);

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    locked = 1'b0;
    if (is_llr_table) begin
      locked = 1'b1;
    end else if (is_stat) begin
      read_only = 1'b1;
    end else if (!is_matrix) begin
      case (addr_q)
        ADDR_ID, ADDR_VERSION, ADDR_STATUS, ADDR_CPL_HEAD, ADDR_MATRIX_STATUS, ADDR_DEFECT_REBUILDS:
        read_only = 1'b1;
        ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_JOB_KEY, ADDR_JOB_SUBMIT, ADDR_CPL_POP,
        ADDR_MATRIX_COMMIT, ADDR_STAT_CLEAR: ;
        ADDR_DEC_CFG, ADDR_ITER_LIMITS, ADDR_ERASED_THRESHOLD, ADDR_SENSE_TIMEOUT, ADDR_LEARN_CFG,
        ADDR_DEFECT_BASE_LO, ADDR_DEFECT_BASE_HI, ADDR_DEFECT_SIZE: locked = 1'b1;
        default: mapped = 1'b0;
      endcase
    end
  end

  // REGISTER IMAGES
  always_comb begin
    irq_enable_image = 32'(irq_enable_q);
    dec_cfg_image = '0;
    dec_cfg_image[OFFSET_W-1:0] = offset_q;
    dec_cfg_image[8] = early_term_q;
    iter_limits_image = '0;
    for (int unsigned step = 0; step < 4; step++) begin
      iter_limits_image[8*step+:ITER_W] = iter_limit_q[step];
    end
    erased_threshold_image = 32'(erased_threshold_q);
    sense_timeout_image = 32'(sense_timeout_q);
    learn_cfg_image = '0;
    learn_cfg_image[3:0] = reliability_q;
    learn_cfg_image[11:8] = promote_q;
    learn_cfg_image[19:16] = age_limit_q;
    defect_base_lo_image = {defect_base_lo_q, 9'd0};
    defect_base_hi_image = 32'(defect_base_hi_q);
    defect_size_image = 32'(defect_size_q);
    job_key_image = 32'(job_key_q);
  end

  // WRITE CHECKS
  // The zero checks look at the value the write would leave in the register.
  always_comb begin
    for (int unsigned step = 0; step < 4; step++) begin
      iter_limit_write[step] = wstrb_q[step] ? wdata_q[8*step+:ITER_W] : iter_limit_q[step];
    end
  end

  assign sense_timeout_write = TIMEOUT_W'(merge(sense_timeout_image, wdata_q, strobe_mask));
  assign iter_limits_zero = (iter_limit_write[STEP_HARD] == '0) ||
      (iter_limit_write[STEP_SOFT2] == '0) || (iter_limit_write[STEP_SOFT3] == '0) ||
      (iter_limit_write[STEP_MASK] == '0);
  assign sense_timeout_zero = (sense_timeout_write == '0);

  assign submit_refused = job_full || !matrix_valid_q ||
      (wdata_q[13:12] > wdata_q[15:14]);

  always_comb begin
    refused = !mapped;
    if (pwrite_q) begin
      refused = refused || read_only || (locked && busy);
      if (is_matrix) begin
        refused = refused || !full_strobe;
      end else begin
        case (addr_q)
          ADDR_ITER_LIMITS: refused = refused || iter_limits_zero;
          ADDR_SENSE_TIMEOUT: refused = refused || sense_timeout_zero;
          ADDR_JOB_SUBMIT: refused = refused || !full_strobe || submit_refused;
          ADDR_CPL_POP: refused = refused || !full_strobe || cpl_empty;
          ADDR_MATRIX_COMMIT: refused = refused || !full_strobe;
          ADDR_STAT_CLEAR: refused = refused || !full_strobe;
          default: ;
        endcase
      end
    end
    if (is_matrix || (pwrite_q && (addr_q == ADDR_MATRIX_COMMIT))) begin
      refused = refused || busy || checking;
    end
  end

  assign write_ok = decode && pwrite_q && !refused;
  assign window_write = write_ok && is_matrix;
  assign window_read = decode && !pwrite_q && !refused && is_matrix;

  always_comb begin
    write_select = '0;
    write_select[WRITE_LLR_TABLE] = is_llr_table;
    case (addr_q)
      ADDR_IRQ_STATUS: write_select[WRITE_IRQ_STATUS] = 1'b1;
      ADDR_IRQ_ENABLE: write_select[WRITE_IRQ_ENABLE] = 1'b1;
      ADDR_DEC_CFG: write_select[WRITE_DEC_CFG] = 1'b1;
      ADDR_ITER_LIMITS: write_select[WRITE_ITER_LIMITS] = 1'b1;
      ADDR_ERASED_THRESHOLD: write_select[WRITE_ERASED_THRESHOLD] = 1'b1;
      ADDR_SENSE_TIMEOUT: write_select[WRITE_SENSE_TIMEOUT] = 1'b1;
      ADDR_LEARN_CFG: write_select[WRITE_LEARN_CFG] = 1'b1;
      ADDR_DEFECT_BASE_LO: write_select[WRITE_DEFECT_BASE_LO] = 1'b1;
      ADDR_DEFECT_BASE_HI: write_select[WRITE_DEFECT_BASE_HI] = 1'b1;
      ADDR_DEFECT_SIZE: write_select[WRITE_DEFECT_SIZE] = 1'b1;
      ADDR_JOB_KEY: write_select[WRITE_JOB_KEY] = 1'b1;
      ADDR_JOB_SUBMIT: write_select[WRITE_JOB_SUBMIT] = 1'b1;
      ADDR_CPL_POP: write_select[WRITE_CPL_POP] = 1'b1;
      ADDR_MATRIX_COMMIT: write_select[WRITE_MATRIX_COMMIT] = 1'b1;
      ADDR_STAT_CLEAR: write_select[WRITE_STAT_CLEAR] = 1'b1;
      default: ;
    endcase
  end

  // WRITE REGISTERS
  // The cycle between judging and applying a write cannot make it wrong. Without an APB write the
  // queues, busy, checking and VALID only move away from a refusal.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
    end else begin
      write_q <= write_ok ? write_select : '0;
    end
  end

  assign write_mask = byte_mask(wstrb_q);

  // READ DATA
  always_comb begin
    read_value = '0;
    if (is_llr_table) begin
      read_value = llr_read_value;
    end else if (is_stat) begin
      read_value = stat_q[{1'b0, stat_index}];
    end else begin
      case (addr_q)
        ADDR_ID: read_value = ID_VALUE;
        ADDR_VERSION: read_value = VERSION_VALUE;
        ADDR_STATUS: begin
          read_value[0] = matrix_valid_q;
          read_value[1] = checking;
          read_value[2] = busy;
          read_value[3] = job.sense_flushed;
          read_value[8+:LEVEL_W] = job_level;
          read_value[16+:LEVEL_W] = cpl_level;
        end
        ADDR_IRQ_STATUS: read_value[NUM_IRQS-1:0] = irq_status;
        ADDR_IRQ_ENABLE: read_value = irq_enable_image;
        ADDR_DEC_CFG: read_value = dec_cfg_image;
        ADDR_ITER_LIMITS: read_value = iter_limits_image;
        ADDR_ERASED_THRESHOLD: read_value = erased_threshold_image;
        ADDR_SENSE_TIMEOUT: read_value = sense_timeout_image;
        ADDR_LEARN_CFG: read_value = learn_cfg_image;
        ADDR_DEFECT_BASE_LO: read_value = defect_base_lo_image;
        ADDR_DEFECT_BASE_HI: read_value = defect_base_hi_image;
        ADDR_DEFECT_SIZE: read_value = defect_size_image;
        ADDR_JOB_KEY: read_value = job_key_image;
        ADDR_CPL_HEAD: read_value = cpl_empty ? '0 : cpl_head;
        ADDR_DEFECT_REBUILDS: read_value = stat_q[STAT_DEFECT_REBUILDS];
        ADDR_MATRIX_STATUS: begin
          read_value[0] = matrix_valid_q;
          read_value[1] = checking;
          read_value[7:4] = matrix_error_q;
          read_value[16+:EDGE_W] = matrix_edges_q;
        end
        default: ;
      endcase
    end
  end

  // APB RESPONSE
  // A register access takes one wait state, the decode cycle. A matrix window read then waits
  // MATRIX_RD_LAT cycles behind the registered RAM request and one more to register the data, so
  // it takes four.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_state_q   <= APB_IDLE;
      matrix_wait_q <= '0;
      prdata_q      <= '0;
      pslverr_q     <= 1'b0;
    end else begin
      case (apb_state_q)
        APB_IDLE: begin
          if (setup) begin
            apb_state_q <= APB_DECODE;
          end
        end
        APB_DECODE: begin
          pslverr_q <= refused;
          prdata_q  <= (refused || pwrite_q) ? '0 : read_value;
          if (window_read) begin
            apb_state_q   <= APB_MATRIX_READ;
            matrix_wait_q <= '0;
          end else begin
            apb_state_q <= APB_RESPOND;
          end
        end
        APB_MATRIX_READ: begin
          matrix_wait_q <= matrix_wait_q + 1'b1;
          if (32'(matrix_wait_q) == MATRIX_RD_LAT) begin
            prdata_q    <= 32'(matrix.rdata);
            apb_state_q <= APB_RESPOND;
          end
        end
        default: begin
          if (!psel || penable) begin
            apb_state_q <= APB_IDLE;
            pslverr_q   <= 1'b0;
          end
        end
      endcase
    end
  end

  assign pready  = rst_n && (apb_state_q == APB_RESPOND);
  assign prdata  = prdata_q;
  assign pslverr = pslverr_q && (apb_state_q == APB_RESPOND);

  // CONFIGURATION REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_q       <= '0;
      offset_q           <= OFFSET_RESET;
      early_term_q       <= 1'b1;
      iter_limit_q       <= {4{ITER_LIMIT_RESET}};
      erased_threshold_q <= ERASED_THRESHOLD_RESET;
      sense_timeout_q    <= SENSE_TIMEOUT_RESET;
      reliability_q      <= RELIABILITY_RESET;
      promote_q          <= PROMOTE_RESET;
      age_limit_q        <= AGE_LIMIT_RESET;
      defect_base_lo_q   <= '0;
      defect_base_hi_q   <= '0;
      defect_size_q      <= DEFECT_SIZE_RESET;
      job_key_q          <= '0;
    end else begin
      if (write_q[WRITE_IRQ_ENABLE] && wstrb_q[0]) begin
        irq_enable_q <= wdata_q[NUM_IRQS-1:0];
      end
      if (write_q[WRITE_DEC_CFG]) begin
        if (wstrb_q[0]) offset_q <= wdata_q[OFFSET_W-1:0];
        if (wstrb_q[1]) early_term_q <= wdata_q[8];
      end
      if (write_q[WRITE_ITER_LIMITS]) begin
        for (int unsigned step = 0; step < 4; step++) begin
          if (wstrb_q[step]) iter_limit_q[step] <= wdata_q[8*step+:ITER_W];
        end
      end
      if (write_q[WRITE_ERASED_THRESHOLD]) begin
        erased_threshold_q <= ZERO_COUNT_W'(merge(erased_threshold_image, wdata_q, write_mask));
      end
      if (write_q[WRITE_SENSE_TIMEOUT]) begin
        sense_timeout_q <= TIMEOUT_W'(merge(sense_timeout_image, wdata_q, write_mask));
      end
      if (write_q[WRITE_LEARN_CFG]) begin
        if (wstrb_q[0]) reliability_q <= wdata_q[3:0];
        if (wstrb_q[1]) promote_q <= wdata_q[11:8];
        if (wstrb_q[2]) age_limit_q <= wdata_q[19:16];
      end
      if (write_q[WRITE_DEFECT_BASE_LO]) begin
        defect_base_lo_q <=
            DEFECT_BASE_LO_W'(merge(defect_base_lo_image, wdata_q, write_mask) >> 9);
      end
      if (write_q[WRITE_DEFECT_BASE_HI] && wstrb_q[0]) begin
        defect_base_hi_q <= wdata_q[DEFECT_BASE_HI_W-1:0];
      end
      if (write_q[WRITE_DEFECT_SIZE] && wstrb_q[0]) begin
        defect_size_q <= wdata_q[DEFECT_SIZE_W-1:0];
      end
      if (write_q[WRITE_JOB_KEY]) begin
        job_key_q <= KEY_W'(merge(job_key_image, wdata_q, write_mask));
      end
    end
  end

  // LLR TABLES
  bs_regs_llr_tables u_llr_tables (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (write_q[WRITE_LLR_TABLE]),
      .write_page(llr_page),
      .write_mode(llr_mode),
      .write_data(wdata_q),
      .write_mask(write_mask),
      .read_page (llr_page),
      .read_mode (llr_mode),
      .read_value(llr_read_value),
      .tables    (llr_tables)
  );

  // JOB QUEUE
  assign job_push = write_q[WRITE_JOB_SUBMIT];
  assign job_push_data = '{
          key: job_key_q,
          tag: wdata_q[7:0],
          page_type: page_type_e'(wdata_q[9:8]),
          first_step: step_e'(wdata_q[13:12]),
          last_step: step_e'(wdata_q[15:14]),
          learn: wdata_q[16]
      };

  bs_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_QUEUE_DEPTH)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_push),
      .push_data(job_push_data),
      .pop      (job.job_valid && job.job_ready),
      .head     (job.job),
      .empty    (job_empty),
      .full     (job_full),
      .level    (job_level)
  );

  assign job.job_valid = !job_empty;

  // COMPLETION QUEUE
  assign cpl_pop = write_q[WRITE_CPL_POP];
  assign job.cpl_ready = !cpl_full;

  bs_fifo #(
      .WIDTH($bits(cpl_t)),
      .DEPTH(CPL_QUEUE_DEPTH)
  ) u_cpl_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job.cpl_valid && job.cpl_ready),
      .push_data(job.cpl),
      .pop      (cpl_pop),
      .head     (cpl_head),
      .empty    (cpl_empty),
      .full     (cpl_full),
      .level    (cpl_level)
  );

  // MATRIX WINDOW
  // The RAM request is registered, so the window shares the port with the check without a
  // combinational path from the decode. It leaves in the decode cycle, ahead of the other writes,
  // to keep a window read at four wait states.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_en_q <= 1'b0;
      window_we_q <= 1'b0;
    end else begin
      window_en_q <= window_read || window_write;
      window_we_q <= window_write;
    end
  end

  assign check_start = write_q[WRITE_MATRIX_COMMIT];

  bs_regs_matrix_check u_matrix_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (check_start),
      .checking   (checking),
      .read_en    (check_read_en),
      .read_addr  (check_read_addr),
      .read_column(matrix.rdata.column),
      .read_last  (matrix.rdata.last),
      .done       (check_done),
      .error      (check_error),
      .edges      (check_edges)
  );

  // The port is held idle in reset, because the RAM is not reset and its request flops are
  // unknown until the first reset edge.
  assign matrix.en    = rst_n && (window_en_q || check_read_en);
  assign matrix.we    = window_en_q && window_we_q;
  assign matrix.addr  = window_en_q ? EDGE_W'(matrix_index) : check_read_addr;
  assign matrix.wdata = matrix_entry_t'(wdata_q[MATRIX_ENTRY_W-1:0]);

  // MATRIX STATUS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      matrix_valid_q <= 1'b0;
      matrix_error_q <= '0;
      matrix_edges_q <= '0;
    end else if (window_write || check_start) begin
      matrix_valid_q <= 1'b0;
    end else if (check_done) begin
      matrix_valid_q <= (check_error == '0);
      matrix_error_q <= check_error;
      matrix_edges_q <= check_edges;
    end
  end

  // INTERRUPTS
  // A new event wins over a write-one-to-clear of the same bit in the same cycle.
  assign irq_set[IRQ_MATRIX_ERROR] = check_done && (check_error != '0);
  assign irq_set[IRQ_SENSE_ERROR] = stat_event[STAT_TRUNCATED] || stat_event[STAT_OVERRUN] ||
      stat_event[STAT_TIMEOUT] || stat_event[STAT_TID_DROPS];
  assign irq_set[IRQ_DEFECT_ERROR] = stat_event[STAT_DEFECT_BAD] || stat_event[STAT_LEARN_ERRORS];
  assign irq_clear = (write_q[WRITE_IRQ_STATUS] && wstrb_q[0]) ? wdata_q[NUM_IRQS-1:1] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_sticky_q <= '0;
    end else begin
      irq_sticky_q <= (irq_sticky_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_status = {irq_sticky_q, 1'b0} | (NUM_IRQS'(!cpl_empty) << IRQ_CPL_PENDING);
  assign irq = rst_n && ((irq_status & irq_enable_q) != '0);

  // STATISTICS
  // The clear lands at the end of the transfer and wins over an event in that cycle.
  for (genvar index = 0; index < NUM_STATS; index++) begin : g_stat
    always_ff @(posedge clk) begin
      if (!rst_n || write_q[WRITE_STAT_CLEAR]) begin
        stat_q[index] <= '0;
      end else if (stat_event[index] && (stat_q[index] != '1)) begin
        stat_q[index] <= stat_q[index] + 1'b1;
      end
    end
  end

  // CONFIGURATION OUT
  always_comb begin
    cfg.llr_tables = llr_tables;
    cfg.iter_limit = iter_limit_q;
    cfg.offset = offset_q;
    cfg.early_term = early_term_q;
    cfg.erased_threshold = erased_threshold_q;
    cfg.sense_timeout = sense_timeout_q;
    cfg.reliability = reliability_q;
    cfg.promote_threshold = promote_q;
    cfg.age_limit = age_limit_q;
    cfg.defect_base = {defect_base_hi_q, defect_base_lo_q, 9'd0};
    cfg.defect_size_log2 = defect_size_q;
  end

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^pprot;

endmodule
