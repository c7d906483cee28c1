package bs_ref_regs_pkg;
  import bs_pkg::*;

  // ADDRESS MAP
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0010;
  localparam logic [15:0] REG_DEC_CFG = 16'h0014;
  localparam logic [15:0] REG_ITER_LIMITS = 16'h0018;
  localparam logic [15:0] REG_ERASED_THRESHOLD = 16'h001C;
  localparam logic [15:0] REG_SENSE_TIMEOUT = 16'h0020;
  localparam logic [15:0] REG_LEARN_CFG = 16'h0024;
  localparam logic [15:0] REG_DEFECT_BASE_LO = 16'h0028;
  localparam logic [15:0] REG_DEFECT_BASE_HI = 16'h002C;
  localparam logic [15:0] REG_DEFECT_SIZE = 16'h0030;
  localparam logic [15:0] REG_JOB_KEY = 16'h0040;
  localparam logic [15:0] REG_JOB_SUBMIT = 16'h0044;
  localparam logic [15:0] REG_CPL_HEAD = 16'h0048;
  localparam logic [15:0] REG_CPL_POP = 16'h004C;
  localparam logic [15:0] REG_MATRIX_COMMIT = 16'h0050;
  localparam logic [15:0] REG_MATRIX_STATUS = 16'h0054;
  localparam logic [15:0] REG_LLR_TABLE = 16'h0080;
  localparam logic [15:0] REG_STAT = 16'h0100;
  localparam logic [15:0] REG_STAT_CLEAR = 16'h0140;
  localparam logic [15:0] REG_DEFECT_REBUILDS = 16'h0144;
  localparam logic [15:0] REG_MATRIX = 16'h1000;
  localparam logic [15:0] REG_MATRIX_END = 16'h1A00;  // first address past entry 639

  localparam logic [31:0] ID_VALUE = 32'h42534C44;
  localparam logic [31:0] VERSION_VALUE = 32'h00010000;

  // FIELDS
  localparam int unsigned STATUS_MATRIX_VALID = 0;
  localparam int unsigned STATUS_MATRIX_CHECKING = 1;
  localparam int unsigned STATUS_BUSY = 2;
  localparam int unsigned STATUS_SENSE_FLUSHED = 3;
  localparam int unsigned STATUS_JOB_LEVEL = 8;
  localparam int unsigned STATUS_CPL_LEVEL = 16;

  localparam int unsigned IRQ_CPL_PENDING = 0;
  localparam int unsigned IRQ_MATRIX_ERROR = 1;
  localparam int unsigned IRQ_SENSE_ERROR = 2;
  localparam int unsigned IRQ_DEFECT_ERROR = 3;

  localparam logic [31:0] LLR_HARD_RESET = 32'h000000C4;
  localparam logic [31:0] LLR_SOFT2_RESET = 32'h0000EA26;
  localparam logic [31:0] LLR_SOFT3_RESET = 32'hFDCB1345;

  // MATRIX CHECK CODES
  localparam int unsigned CHECK_NONE = 0;
  localparam int unsigned CHECK_FEW_LAYERS = 1;
  localparam int unsigned CHECK_LAYER_SIZE = 2;
  localparam int unsigned CHECK_COLUMN_RANGE = 3;
  localparam int unsigned CHECK_COLUMN_TWICE = 4;
  localparam int unsigned CHECK_COLUMN_UNUSED = 5;
  localparam int unsigned CHECK_COLUMN_WEIGHT = 6;
  localparam int unsigned CHECK_CYCLES_MAX = 700;
  localparam int unsigned CHECK_CYCLES_SLACK = 4;  // APB sampling around the limit

  // APB TIMING
  // A transfer is judged in the cycle after its setup phase. A register access completes in the
  // next cycle, and an accepted matrix window read waits for the RAM as well.
  localparam int unsigned REGISTER_WAIT_STATES = 1;
  localparam int unsigned WINDOW_READ_WAIT_STATES = 4;

  typedef enum int {
    KIND_UNMAPPED,
    KIND_RO,
    KIND_RW,
    KIND_W1C,
    KIND_COMMAND,
    KIND_MATRIX
  } kind_e;

  // A predicted word: bits outside mask are not checked.
  typedef struct {
    logic [31:0] value;
    logic [31:0] mask;
  } masked_word_t;

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] llr_address(int unsigned page_type, int unsigned mode);
    return 32'(REG_LLR_TABLE) + 32'(16 * page_type + 4 * mode);
  endfunction

  // The window at REG_STAT holds sixteen statistics, and the later ones follow STAT_CLEAR.
  function automatic logic [31:0] stat_address(int unsigned index);
    if (index < 16) return 32'(REG_STAT) + 32'(4 * index);
    return 32'(REG_DEFECT_REBUILDS) + 32'(4 * (index - 16));
  endfunction

  function automatic int stat_index(logic [15:0] addr);
    for (int unsigned index = 0; index < NUM_STATS; index++)
    if (16'(stat_address(index)) == addr) return index;
    return -1;
  endfunction

  function automatic logic [31:0] matrix_address(int unsigned entry);
    return 32'(REG_MATRIX) + 32'(4 * entry);
  endfunction

  function automatic logic [31:0] matrix_word(int unsigned column, int unsigned shift, bit last);
    return {15'b0, last, shift[7:0], column[7:0]};
  endfunction

  function automatic logic [31:0] submit_word(logic [7:0] tag, int unsigned page_type,
                                              int unsigned first_step, int unsigned last_step,
                                              bit learn);
    return {15'b0, learn, last_step[1:0], first_step[1:0], 2'b0, page_type[1:0], tag};
  endfunction

  class bs_ref_regs;

    // PLAIN REGISTERS
    logic [31:0] value[logic [15:0]];
    logic [31:0] fields[logic [15:0]];
    logic [31:0] reset_value[logic [15:0]];
    bit locked[logic [15:0]];

    // INTERRUPTS
    logic [3:0] irq_sticky;  // bits 1 to 3 of IRQ_STATUS
    bit sense_error_known;
    bit matrix_error_known;
    bit matrix_error_cleared;  // bit 1 cleared while the check may already have ended

    // MATRIX
    logic [16:0] matrix[MAX_EDGES];
    bit matrix_written[MAX_EDGES];
    bit matrix_valid;
    bit checking;
    int unsigned matrix_error;
    int unsigned matrix_edges;
    bit check_known;  // every entry the check will scan was written
    int unsigned check_error;
    int unsigned check_edges;
    logic [7:0] check_codes;  // every code the first failing entry allows
    logic [7:0] matrix_codes;
    longint unsigned check_start;

    // Cycle at which the transfer being judged completed, set by the testbench. Every transfer is
    // judged a fixed number of cycles before it completes and takes effect at the end of its last
    // cycle, so the model times the matrix check from that cycle.
    longint unsigned now;

    // SENSE FLUSH
    bit flush_known;
    bit flushed;

    // JOBS
    // Jobs are frozen while the flush has not ended, so none leaves the queue. Once they may
    // move, the model keeps bounds on both levels until a read shows the block idle again.
    bit moving;
    int unsigned queued;  // exact unless moving, then an upper bound
    int unsigned unfinished;  // jobs queued or in a slot, exact unless moving
    int unsigned cpl_min;  // completion entries certainly present
    masked_word_t expected[$];  // one per job not yet popped, in no particular order
    int head_index;  // entry of expected[] identified as CPL_HEAD, or -1

    // STATISTICS
    logic [31:0] stat[NUM_STATS];
    logic [31:0] stat_mask[NUM_STATS];

    string last_message;

    function new();
      add(REG_IRQ_ENABLE, 32'h0000_000F, 32'h0, 1'b0);
      add(REG_DEC_CFG, 32'h0000_010F, 32'h0000_0101, 1'b1);
      add(REG_ITER_LIMITS, 32'h3F3F_3F3F, 32'h1414_1414, 1'b1);
      add(REG_ERASED_THRESHOLD, 32'h0000_FFFF, 32'd64, 1'b1);
      add(REG_SENSE_TIMEOUT, 32'h00FF_FFFF, 32'h0010_0000, 1'b1);
      add(REG_LEARN_CFG, 32'h000F_0F0F, 32'h0008_0304, 1'b1);
      add(REG_DEFECT_BASE_LO, 32'hFFFF_FE00, 32'h0, 1'b1);
      add(REG_DEFECT_BASE_HI, 32'h0000_00FF, 32'h0, 1'b1);
      add(REG_DEFECT_SIZE, 32'h0000_001F, 32'd10, 1'b1);
      add(REG_JOB_KEY, 32'h3FFF_FFFF, 32'h0, 1'b0);
      for (int unsigned page_type = 0; page_type < 4; page_type++) begin
        add(16'(llr_address(page_type, 0)), 32'h0000_00FF, LLR_HARD_RESET, 1'b1);
        add(16'(llr_address(page_type, 1)), 32'h0000_FFFF, LLR_SOFT2_RESET, 1'b1);
        add(16'(llr_address(page_type, 2)), 32'hFFFF_FFFF, LLR_SOFT3_RESET, 1'b1);
      end
      reset(1'b0);
    endfunction

    local function void add(logic [15:0] addr, logic [31:0] field_mask, logic [31:0] init,
                            bit is_locked);
      fields[addr] = field_mask;
      reset_value[addr] = init;
      locked[addr] = is_locked;
    endfunction

    // RESET
    // flush_held tells the model that the flash controller will not acknowledge the flush.
    function void reset(bit flush_held);
      foreach (fields[addr]) value[addr] = reset_value[addr];
      irq_sticky = '0;
      sense_error_known = 1'b1;
      matrix_error_known = 1'b1;
      matrix_error_cleared = 1'b0;
      foreach (matrix_written[entry]) begin
        matrix_written[entry] = 1'b0;
        matrix[entry] = 'x;
      end
      matrix_valid = 1'b0;
      checking = 1'b0;
      matrix_error = 0;
      matrix_edges = 0;
      matrix_codes = 8'b1;
      now = 0;
      check_start = 0;
      flush_known = flush_held;
      flushed = 1'b0;
      moving = 1'b0;
      queued = 0;
      unfinished = 0;
      cpl_min = 0;
      expected.delete();
      head_index = -1;
      foreach (stat[index]) begin
        stat[index] = '0;
        stat_mask[index] = '1;
      end
    endfunction

    // Called when the test lets the flash controller acknowledge the flush.
    function void release_flush();
      flush_known = 1'b0;
      if (unfinished != 0) start_moving();
    endfunction

    local function void start_moving();
      moving = 1'b1;
      sense_error_known = irq_sticky[IRQ_SENSE_ERROR];
      foreach (stat[index]) begin
        if (index < STAT_DEFECT_BAD) stat_mask[index] = '0;
      end
      stat_mask[STAT_DEFECT_HITS] = '0;
      stat_mask[STAT_DEFECT_MISSES] = '0;
    endfunction

    // DECODE
    function kind_e kind(logic [15:0] addr);
      if (addr[1:0] != 2'b00) return KIND_UNMAPPED;
      if (fields.exists(addr)) return KIND_RW;
      if (addr >= REG_MATRIX && addr < REG_MATRIX_END) return KIND_MATRIX;
      if (addr >= REG_STAT && addr < REG_STAT_CLEAR && stat_index(addr) >= 0) return KIND_RO;
      if (addr == REG_DEFECT_REBUILDS && stat_index(addr) < 0) return KIND_UNMAPPED;
      case (addr)
        REG_ID, REG_VERSION, REG_STATUS, REG_CPL_HEAD, REG_MATRIX_STATUS: return KIND_RO;
        REG_DEFECT_REBUILDS: return KIND_RO;
        REG_IRQ_STATUS: return KIND_W1C;
        REG_JOB_SUBMIT, REG_CPL_POP, REG_MATRIX_COMMIT, REG_STAT_CLEAR: return KIND_COMMAND;
        default: return KIND_UNMAPPED;
      endcase
    endfunction

    // WAIT STATES
    function int unsigned wait_states(bit write, logic [15:0] addr, logic error);
      if (!write && error === 1'b0 && kind(addr) == KIND_MATRIX) return WINDOW_READ_WAIT_STATES;
      return REGISTER_WAIT_STATES;
    endfunction

    function bit busy_known();
      return !moving;
    endfunction

    function bit busy();
      return unfinished != 0;
    endfunction

    function int unsigned cpl_level();
      return expected.size() - unfinished;
    endfunction

    // MATRIX CHECK
    // A layer that grows past 48 edges fails at its 49th edge. Where one entry breaks several
    // rules, every code it breaks is allowed.
    function void compute_check(output int unsigned error, output int unsigned edges,
                                output logic [7:0] codes, output bit known);
      int unsigned layers;
      int unsigned count;
      bit used[NUM_COLS];
      int unsigned weight[NUM_COLS];
      bit in_layer[256];
      logic [7:0] column;
      logic [7:0] fails;

      layers = 0;
      count = 0;
      error = CHECK_NONE;
      codes = 8'b1;
      edges = 0;
      known = 1'b1;
      foreach (used[index]) used[index] = 1'b0;
      foreach (weight[index]) weight[index] = 0;
      foreach (in_layer[index]) in_layer[index] = 1'b0;

      for (int unsigned entry = 0; entry < MAX_EDGES; entry++) begin
        if (!matrix_written[entry]) begin
          known = 1'b0;
          return;
        end
        column = matrix[entry][7:0];
        count++;
        edges = entry + 1;
        fails = '0;
        if (count > MAX_LAYER_EDGES) fails[CHECK_LAYER_SIZE] = 1'b1;
        if (column >= NUM_COLS) fails[CHECK_COLUMN_RANGE] = 1'b1;
        else if (in_layer[column]) fails[CHECK_COLUMN_TWICE] = 1'b1;
        if (matrix[entry][16] && count < MIN_LAYER_EDGES) fails[CHECK_LAYER_SIZE] = 1'b1;
        if (fails != 0) begin
          codes = fails;
          for (int code = 7; code > 0; code--) if (fails[code]) error = code;
          return;
        end
        in_layer[column] = 1'b1;
        used[column] = 1'b1;
        weight[column]++;
        if (matrix[entry][16]) begin
          layers++;
          count = 0;
          foreach (in_layer[index]) in_layer[index] = 1'b0;
          if (layers == NUM_LAYERS) break;
        end
      end

      if (layers < NUM_LAYERS) begin
        error = CHECK_FEW_LAYERS;
        codes = 8'b1 << CHECK_FEW_LAYERS;
        return;
      end
      foreach (used[index]) begin
        if (!used[index]) begin
          error = CHECK_COLUMN_UNUSED;
          codes = 8'b1 << CHECK_COLUMN_UNUSED;
          return;
        end
      end
      foreach (weight[index]) begin
        if (weight[index] > MAX_COLUMN_WEIGHT) begin
          error = CHECK_COLUMN_WEIGHT;
          codes = 8'b1 << CHECK_COLUMN_WEIGHT;
          return;
        end
      end
    endfunction

    // The check reads one entry a cycle from a single-port RAM, so it certainly runs for half
    // the entries it scans, and the interface note bounds it at 700 cycles.
    function bit check_certain();
      return checking && now <= check_start + check_edges / 2;
    endfunction

    local function void advance_check();
      if (checking && now > check_start + CHECK_CYCLES_MAX + CHECK_CYCLES_SLACK) finish_check();
    endfunction

    local function void finish_check();
      checking = 1'b0;
      matrix_error = check_error;
      matrix_edges = check_edges;
      matrix_codes = check_codes;
      matrix_valid = (check_error == CHECK_NONE);
      // A clear while the check may already have ended leaves the bit open until it is read.
      if (check_error != CHECK_NONE) begin
        irq_sticky[IRQ_MATRIX_ERROR] = 1'b1;
        matrix_error_known = !matrix_error_cleared;
      end
    endfunction

    // JOB BOOKKEEPING
    // Expected completion entry of a job that runs a single step. The step field is known only
    // then, and the mask, learner and defect flags stay clear because those units are not built.
    function masked_word_t completion_of(logic [31:0] command);
      masked_word_t entry;
      entry.value = '0;
      entry.mask = 32'hFFD0_0000;
      entry.value[7:0] = command[7:0];
      entry.mask[7:0] = 8'hFF;
      if (command[13:12] == command[15:14]) begin
        entry.value[13:12] = command[13:12];
        entry.mask[13:12] = 2'b11;
      end
      return entry;
    endfunction

    // STATISTICS FROM COMPLETIONS
    // After traffic of single-step jobs, every statistic except the stall count follows from
    // the completion entries that were popped and the stray packets the test planted.
    function void stats_from_completions(logic [31:0] entries[$], bit single_step,
                                         int unsigned tid_drops = 0);
      int unsigned status;
      foreach (stat[index]) begin
        stat[index] = '0;
        stat_mask[index] = '1;
      end
      stat_mask[STAT_STALL_CYCLES] = '0;
      stat_mask[STAT_DEFECT_HITS] = '0;  // prefetches and lookups, not in the completions
      stat_mask[STAT_DEFECT_MISSES] = '0;
      stat[STAT_TID_DROPS] = tid_drops;
      if (tid_drops != 0) irq_sticky[IRQ_SENSE_ERROR] = 1'b1;
      foreach (entries[index]) begin
        status = entries[index][11:8];
        stat[STAT_JOBS_DONE]++;
        if (status == STATUS_ERASED) stat[STAT_ERASED]++;
        if (status == STATUS_TRUNCATED) stat[STAT_TRUNCATED]++;
        if (status == STATUS_OVERRUN) stat[STAT_OVERRUN]++;
        if (status == STATUS_TIMEOUT) stat[STAT_TIMEOUT]++;
        if (entries[index][21]) stat[STAT_CRC_FAILS]++;
        if (status == STATUS_OK || status == STATUS_UNCORRECTABLE) begin
          stat[STAT_DECODES]++;
          stat[STAT_ITERATIONS] += entries[index][19:14];
          if (status == STATUS_UNCORRECTABLE && !entries[index][21]) stat[STAT_DECODE_FAILS]++;
        end
        if (status >= STATUS_TRUNCATED) irq_sticky[IRQ_SENSE_ERROR] = 1'b1;
      end
      if (!single_step) begin
        stat_mask[STAT_DECODES] = '0;
        stat_mask[STAT_DECODE_FAILS] = '0;
        stat_mask[STAT_ITERATIONS] = '0;
        stat_mask[STAT_CRC_FAILS] = '0;
      end
      sense_error_known = 1'b1;
    endfunction

    // READ PREDICTION
    function void predict_read(logic [15:0] addr, output masked_word_t word, output bit error,
                               output bit error_known);
      kind_e access;
      logic [31:0] status;
      bit certain;

      advance_check();
      certain = check_certain();
      access = kind(addr);
      word.value = '0;
      word.mask = '1;
      error = 1'b0;
      error_known = 1'b1;

      case (access)
        KIND_UNMAPPED: error = 1'b1;
        KIND_RW: word.value = value[addr];
        KIND_COMMAND: word.value = '0;
        KIND_W1C: begin
          word.value[3:0] = irq_sticky;
          word.value[IRQ_CPL_PENDING] = (cpl_min != 0) || (!moving && cpl_level() != 0);
          if (moving && cpl_min == 0) word.mask[IRQ_CPL_PENDING] = 1'b0;
          if ((checking && !certain && !irq_sticky[IRQ_MATRIX_ERROR]) || !matrix_error_known) begin
            word.mask[IRQ_MATRIX_ERROR] = 1'b0;
          end
          if (!sense_error_known && !irq_sticky[IRQ_SENSE_ERROR]) begin
            word.mask[IRQ_SENSE_ERROR] = 1'b0;
          end
        end
        KIND_MATRIX: begin
          if (certain || busy() || !busy_known()) begin
            error = 1'b1;
            error_known = certain || (busy_known() && busy());
          end else if (checking) begin
            error = 1'b1;
            error_known = 1'b0;
          end
          if (!error) begin
            word.value = {15'b0, matrix[(addr-REG_MATRIX)>>2]};
            if (!matrix_written[(addr-REG_MATRIX)>>2]) word.mask = 32'hFFFE_0000;
          end
        end
        KIND_RO: begin
          if (stat_index(addr) >= 0) begin
            word.value = stat[stat_index(addr)];
            word.mask = stat_mask[stat_index(addr)];
          end else begin
            case (addr)
              REG_ID: word.value = ID_VALUE;
              REG_VERSION: word.value = VERSION_VALUE;
              REG_STATUS: begin
                status = '0;
                status[STATUS_MATRIX_VALID] = matrix_valid && !checking;
                status[STATUS_MATRIX_CHECKING] = checking;
                status[STATUS_BUSY] = busy();
                status[STATUS_SENSE_FLUSHED] = flushed;
                status[STATUS_JOB_LEVEL+:5] = 5'(queued);
                status[STATUS_CPL_LEVEL+:5] = 5'(cpl_level());
                word.value = status;
                if (checking && !certain) begin
                  word.mask[STATUS_MATRIX_VALID] = 1'b0;
                  word.mask[STATUS_MATRIX_CHECKING] = 1'b0;
                end
                if (!flush_known) word.mask[STATUS_SENSE_FLUSHED] = 1'b0;
                if (moving) begin
                  word.mask[STATUS_BUSY] = 1'b0;
                  word.mask[STATUS_JOB_LEVEL+:5] = '0;
                  word.mask[STATUS_CPL_LEVEL+:5] = '0;
                end
              end
              REG_CPL_HEAD: begin
                // the head is any entry still expected, told apart by its tag
                if (expected.size() != 0 && (moving || cpl_level() != 0)) word.mask = '0;
              end
              REG_MATRIX_STATUS: begin
                word.value[0] = matrix_valid && !checking;
                word.value[1] = checking;
                word.value[7:4] = 4'(matrix_error);
                word.value[25:16] = 10'(matrix_edges);
                if (checking) begin
                  // error and edges of a running check are open
                  word.mask = certain ? 32'hFC00_FF0F : 32'hFC00_FF0C;
                end else begin
                  // EDGES is only defined for a check that passed
                  if (matrix_error != CHECK_NONE) word.mask[25:16] = '0;
                  if ($countones(matrix_codes) > 1) word.mask[7:4] = '0;
                end
              end
              default: ;
            endcase
          end
        end
        default: ;
      endcase
      if (error) word.value = '0;
    endfunction

    // READ CHECK
    // Compares a read, and learns what the timing left open: the end of a matrix check, the
    // end of the flush and the levels of queues that may be moving.
    function bit check_read(logic [15:0] addr, logic [31:0] data, logic error);
      masked_word_t word;
      bit expect_error;
      bit error_known;
      int unsigned job_level;
      int unsigned level;
      kind_e access;
      bit status_read;

      access = kind(addr);
      predict_read(addr, word, expect_error, error_known);

      // a matrix read accepted, or a status without CHECKING, ends a check
      if (checking && !check_certain()) begin
        status_read = (addr == REG_MATRIX_STATUS || addr == REG_STATUS);
        if (error === 1'b0 && ((access == KIND_MATRIX) ||
                               (status_read && data[STATUS_MATRIX_CHECKING] === 1'b0))) begin
          finish_check();
          predict_read(addr, word, expect_error, error_known);
        end
      end

      if (error_known && error !== expect_error) begin
        last_message =
            $sformatf("read 0x%04h: pslverr %0b, expected %0b", addr, error, expect_error);
        return 1'b0;
      end
      if (error === 1'b1) begin
        if (data !== '0) begin
          last_message = $sformatf("read 0x%04h with pslverr returned 0x%08h", addr, data);
          return 1'b0;
        end
        return 1'b1;
      end
      if (((data ^ word.value) & word.mask) != 0 || $isunknown(data & word.mask)) begin
        last_message = $sformatf("read 0x%04h: 0x%08h, expected 0x%08h/0x%08h", addr, data,
                                 word.value, word.mask);
        return 1'b0;
      end
      if (checking && (addr == REG_MATRIX_STATUS || addr == REG_STATUS) &&
          data[STATUS_MATRIX_VALID]) begin
        last_message = $sformatf("read 0x%04h: 0x%08h, VALID set while CHECKING", addr, data);
        return 1'b0;
      end

      // an error code among several allowed
      if (addr == REG_MATRIX_STATUS && !checking && $countones(matrix_codes) > 1) begin
        if (data[7] || !matrix_codes[data[6:4]]) begin
          last_message =
              $sformatf("MATRIX_STATUS 0x%08h: ERROR not among 0b%08b", data, matrix_codes);
          return 1'b0;
        end
        matrix_error = data[7:4];
        matrix_codes = 8'b1 << data[7:4];
      end

      // matrix error left open by a clear during its check, now ended
      if (addr == REG_IRQ_STATUS && !matrix_error_known && !checking) begin
        irq_sticky[IRQ_MATRIX_ERROR] = data[IRQ_MATRIX_ERROR];
        matrix_error_known = 1'b1;
      end

      // sense error seen while traffic runs
      if (addr == REG_IRQ_STATUS && !sense_error_known && data[IRQ_SENSE_ERROR]) begin
        irq_sticky[IRQ_SENSE_ERROR] = 1'b1;
      end

      // flush end
      if (addr == REG_STATUS && !flush_known && data[STATUS_SENSE_FLUSHED]) begin
        flush_known = 1'b1;
        flushed = 1'b1;
        if (unfinished != 0) start_moving();
      end

      // levels while jobs move
      if (addr == REG_STATUS && moving) begin
        job_level = data[STATUS_JOB_LEVEL+:5];
        level = data[STATUS_CPL_LEVEL+:5];
        if (job_level > queued || level < cpl_min || level > CPL_QUEUE_DEPTH ||
            job_level + level > expected.size() || (job_level != 0 && !data[STATUS_BUSY])) begin
          last_message = $sformatf("STATUS 0x%08h: levels outside the bounds", data);
          return 1'b0;
        end
        queued = job_level;
        cpl_min = level;
        if (!data[STATUS_BUSY]) begin
          if (level != expected.size()) begin
            last_message = $sformatf("STATUS 0x%08h: idle with %0d completions of %0d", data, level,
                                     expected.size());
            return 1'b0;
          end
          moving = 1'b0;
          unfinished = 0;
        end
      end

      // completion head
      if (addr == REG_CPL_HEAD && word.mask == '0) begin
        head_index = -1;
        if (data == '0 && moving && cpl_min == 0) return 1'b1;
        foreach (expected[index]) begin
          if (((data ^ expected[index].value) & expected[index].mask) == 0) head_index = index;
        end
        if (head_index < 0) begin
          last_message = $sformatf("CPL_HEAD 0x%08h matches no expected completion", data);
          return 1'b0;
        end
        if (moving && cpl_min == 0) cpl_min = 1;
      end
      return 1'b1;
    endfunction

    // WRITE CHECK
    // Predicts pslverr and applies the write when it is accepted. Where the timing leaves the
    // outcome open, the seen response decides.
    function bit check_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, logic error);
      kind_e access;
      bit expect_error;
      bit error_known;
      logic [31:0] merged;
      logic [31:0] bytes;
      bit full;
      bit certain;

      advance_check();
      certain = check_certain();
      access = kind(addr);
      bytes = strobe_mask(strb);
      full = (strb == 4'b1111);
      expect_error = 1'b0;
      error_known = 1'b1;

      // an accepted matrix access, commit or submit ends a check that may have ended
      if (checking && !certain && error === 1'b0 && full &&
          (access == KIND_MATRIX || addr == REG_MATRIX_COMMIT || addr == REG_JOB_SUBMIT)) begin
        finish_check();
      end

      case (access)
        KIND_UNMAPPED, KIND_RO: expect_error = 1'b1;
        KIND_W1C: ;
        KIND_RW: begin
          merged = ((value[addr] & ~bytes) | (data & bytes)) & fields[addr];
          if (locked[addr] && (busy() || !busy_known())) begin
            expect_error = 1'b1;
            error_known = busy_known();
          end
          if (addr == REG_ITER_LIMITS &&
              (merged[5:0] == 0 || merged[13:8] == 0 || merged[21:16] == 0 ||
               merged[29:24] == 0)) begin
            expect_error = 1'b1;
            error_known = 1'b1;
          end
          if (addr == REG_SENSE_TIMEOUT && merged[23:0] == 0) begin
            expect_error = 1'b1;
            error_known = 1'b1;
          end
        end
        KIND_MATRIX: begin
          if (!full) begin
            expect_error = 1'b1;
          end else if (checking || busy() || !busy_known()) begin
            expect_error = 1'b1;
            error_known = certain || (busy_known() && (busy() || !checking));
          end
        end
        KIND_COMMAND: begin
          if (!full) begin
            expect_error = 1'b1;
          end else begin
            case (addr)
              REG_JOB_SUBMIT: begin
                if (data[13:12] > data[15:14] || (!checking && !matrix_valid) ||
                    (checking && (certain || check_error != CHECK_NONE))) begin
                  expect_error = 1'b1;
                end else if (checking) begin
                  expect_error = 1'b1;
                  error_known = 1'b0;
                end else if (queued >= JOB_QUEUE_DEPTH) begin
                  expect_error = 1'b1;
                  error_known = !moving;
                end
              end
              REG_CPL_POP: begin
                if (expected.size() == 0 || (!moving && cpl_level() == 0)) begin
                  expect_error = 1'b1;
                end else if (moving && cpl_min == 0) begin
                  error_known = 1'b0;
                end
              end
              REG_MATRIX_COMMIT: begin
                if (checking || busy() || !busy_known()) begin
                  expect_error = 1'b1;
                  error_known = certain || (busy_known() && (busy() || !checking));
                end
              end
              default: ;
            endcase
          end
        end
        default: ;
      endcase

      if (error_known && error !== expect_error) begin
        last_message = $sformatf("write 0x%04h 0x%08h/%04b: pslverr %0b", addr, data, strb, error);
        return 1'b0;
      end
      if (error !== 1'b0) return 1'b1;

      // accepted
      case (access)
        KIND_RW: value[addr] = merged;
        KIND_W1C: begin
          irq_sticky[3:1] = irq_sticky[3:1] & ~(data[3:1] & bytes[3:1]);
          if (data[IRQ_MATRIX_ERROR] && strb[0]) begin
            if (checking && !check_certain()) matrix_error_cleared = 1'b1;
            else if (!checking) matrix_error_known = 1'b1;
          end
          if (moving && data[IRQ_SENSE_ERROR] && strb[0]) sense_error_known = 1'b0;
        end
        KIND_MATRIX: begin
          matrix[(addr-REG_MATRIX)>>2] = data[16:0];
          matrix_written[(addr-REG_MATRIX)>>2] = 1'b1;
          matrix_valid = 1'b0;
        end
        KIND_COMMAND: begin
          case (addr)
            REG_JOB_SUBMIT: begin
              queued++;
              unfinished++;
              expected.push_back(completion_of(data));
              if (!moving && (!flush_known || flushed)) start_moving();
            end
            REG_CPL_POP: begin
              if (moving || expected.size() > 1) begin
                if (head_index < 0) begin
                  last_message = "CPL_POP without a CPL_HEAD read to tell the entries apart";
                  return 1'b0;
                end
                expected.delete(head_index);
              end else begin
                expected.delete(0);
              end
              head_index = -1;
              if (cpl_min != 0) cpl_min--;
            end
            REG_MATRIX_COMMIT: begin
              compute_check(check_error, check_edges, check_codes, check_known);
              if (!check_known) begin
                last_message = "MATRIX_COMMIT scans entries the test never wrote";
                return 1'b0;
              end
              checking = 1'b1;
              matrix_valid = 1'b0;
              check_start = now;
              matrix_error_cleared = 1'b0;
            end
            REG_STAT_CLEAR: begin
              foreach (stat[index]) stat[index] = '0;
              if (!moving) foreach (stat_mask[index]) stat_mask[index] = '1;
            end
            default: ;
          endcase
        end
        default: ;
      endcase
      return 1'b1;
    endfunction

    // IRQ LINE
    function void predict_irq(output bit level, output bit known);
      logic [3:0] pending;
      logic [3:0] enable;
      advance_check();
      pending = irq_sticky;
      if (!matrix_error_known) pending[IRQ_MATRIX_ERROR] = 1'b0;
      pending[IRQ_CPL_PENDING] = (cpl_min != 0) || (!moving && cpl_level() != 0);
      enable = value[REG_IRQ_ENABLE][3:0];
      level = |(pending & enable);
      known = 1'b1;
      if (!level) begin
        if (moving && enable[IRQ_CPL_PENDING]) known = 1'b0;
        if (checking && !check_certain() && enable[IRQ_MATRIX_ERROR]) known = 1'b0;
        if (!sense_error_known && enable[IRQ_SENSE_ERROR]) known = 1'b0;
        if (!matrix_error_known && enable[IRQ_MATRIX_ERROR]) known = 1'b0;
      end
    endfunction

  endclass

endpackage
