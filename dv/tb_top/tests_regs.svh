import bs_ref_regs_pkg::*;

bs_ref_regs regs_model;

localparam int unsigned REGS_POLLS = 400;
localparam logic [15:0] REGS_HOLES[19] = '{
    16'h0034,
    16'h0038,
    16'h003C,
    16'h0058,
    16'h007C,
    16'h008C,
    16'h009C,
    16'h00AC,
    16'h00BC,
    16'h00C0,
    16'h00FC,
    16'h0148,
    16'h014C,
    16'h0FFC,
    16'h1A00,
    16'h1A04,
    16'h2000,
    16'h8000,
    16'hFFFC
};
localparam longint REGS_DRAIN_CYCLES = 3_000_000;

// ACCESS WITH PREDICTION
// Every access goes through the register model, which predicts pslverr and the read data. A
// test may also state the pslverr it expects, which guards against a wrong model.
task automatic regs_write(input logic [15:0] addr, input logic [31:0] data,
                          input logic [3:0] strb = 4'hF, input int expect_error = -1);
  logic  error;
  string message;
  apb.write(addr, data, strb, error);
  regs_model.now = apb.last_end_cycle;
  if (!regs_model.check_write(addr, data, strb, error)) begin
    tb_error({"regs: ", regs_model.last_message});
  end
  regs_check_wait_states(1'b1, addr, error);
  if (expect_error >= 0 && error !== 1'(expect_error)) begin
    message = $sformatf("regs: write 0x%04h/%04b pslverr %0b", addr, strb, error);
    tb_error({message, ", the test expects otherwise"});
  end
endtask

task automatic regs_read(input logic [15:0] addr, output logic [31:0] data,
                         input int expect_error = -1);
  logic  error;
  string message;
  apb.read(addr, data, error);
  regs_model.now = apb.last_end_cycle;
  if (!regs_model.check_read(addr, data, error)) tb_error({"regs: ", regs_model.last_message});
  regs_check_wait_states(1'b0, addr, error);
  if (expect_error >= 0 && error !== 1'(expect_error)) begin
    message = $sformatf("regs: read 0x%04h pslverr %0b", addr, error);
    tb_error({message, ", the test expects otherwise"});
  end
endtask

// The wait states are compared only for a transfer that saw no reset.
function automatic void regs_check_wait_states(bit write, logic [15:0] addr, logic error);
  int unsigned expected = regs_model.wait_states(write, addr, error);
  if (!apb.last_saw_reset && apb.last_wait_states != expected)
    tb_error($sformatf(
             "regs: %0s 0x%04h took %0d wait states, expected %0d",
             write ? "write" : "read",
             addr,
             apb.last_wait_states,
             expected
             ));
endfunction

task automatic regs_touch(input logic [15:0] addr);
  logic [31:0] data;
  regs_read(addr, data);
endtask

task automatic regs_check_irq();
  bit level;
  bit known;
  apb.wait_cycles(2);
  regs_model.predict_irq(level, known);
  if (known && irq !== level) tb_error($sformatf("regs: irq %b, expected %b", irq, level));
endtask

function automatic logic [3:0] regs_partial_strobe();
  return 4'($urandom_range(14));
endfunction

function automatic logic [3:0] regs_any_strobe();
  return ($urandom_range(2) == 0) ? 4'hF : 4'($urandom);
endfunction

// Random data that often holds whole zero or all-ones bytes.
function automatic logic [31:0] regs_data();
  logic [31:0] data;
  int unsigned pick;
  data = $urandom;
  for (int index = 0; index < 4; index++) begin
    pick = $urandom_range(5);
    case (pick)
      0: data[8*index+:8] = 8'h00;
      1: data[8*index+:8] = 8'hFF;
      default: ;
    endcase
  end
  return data;
endfunction

// ADDRESS LISTS
function automatic void regs_rw_list(output logic [15:0] list[$]);
  list.delete();
  foreach (regs_model.fields[addr]) list.push_back(addr);
endfunction

function automatic void regs_mapped_list(output logic [15:0] list[$]);
  regs_rw_list(list);
  list.push_back(REG_ID);
  list.push_back(REG_VERSION);
  list.push_back(REG_STATUS);
  list.push_back(REG_IRQ_STATUS);
  list.push_back(REG_JOB_SUBMIT);
  list.push_back(REG_CPL_HEAD);
  list.push_back(REG_CPL_POP);
  list.push_back(REG_MATRIX_COMMIT);
  list.push_back(REG_MATRIX_STATUS);
  list.push_back(REG_STAT_CLEAR);
  for (int unsigned index = 0; index < NUM_STATS; index++) list.push_back(16'(stat_address(index)));
endfunction

function automatic logic [15:0] regs_unmapped_address();
  logic [15:0] addr;
  int unsigned pick;
  kind_e access;
  do begin
    pick = $urandom_range(3);
    case (pick)
      0: addr = 16'($urandom_range(16'h0FFF)) & 16'hFFFC;
      1: addr = 16'($urandom_range(16'h01FF)) & 16'hFFFC;
      default: addr = 16'($urandom) & 16'hFFFC;
    endcase
    access = regs_model.kind(addr);
  end while (access != KIND_UNMAPPED);
  return addr;
endfunction

// START OF A TEST
task automatic regs_begin(input bit flush_held);
  if (regs_model == null) regs_model = new();
  flash.ack_flush_enable = !flush_held;
  reset_dut(8);
  regs_model.reset(flush_held);
  if (!flush_held) regs_wait_flushed();
endtask

task automatic regs_wait_flushed();
  logic [31:0] status;
  for (int poll = 0; poll < REGS_POLLS; poll++) begin
    regs_read(REG_STATUS, status);
    if (status[STATUS_SENSE_FLUSHED]) return;
    apb.wait_cycles(8);
  end
  tb_error("regs: STATUS.SENSE_FLUSHED never set");
endtask

// MATRIX IMAGES
function automatic void regs_team_matrix(output logic [31:0] image[$]);
  if (read_matrix_file(matrix_path, image) <= 0) tb_error({"regs: cannot read ", matrix_path});
endfunction

// Builds layers of the given sizes from consecutive columns, so a layer never holds a column
// twice and every column is used once the image has 144 edges. A column listed in skip is
// never used, and open_tail entries without a closing flag follow the last layer.
function automatic void regs_build_matrix(input int unsigned sizes[$], input int skip,
                                          input int unsigned open_tail,
                                          output logic [31:0] image[$]);
  int unsigned column;
  column = $urandom_range(NUM_COLS - 1);
  image.delete();
  foreach (sizes[layer]) begin
    for (int unsigned position = 0; position < sizes[layer]; position++) begin
      if (int'(column) == skip) column = (column + 1) % NUM_COLS;
      image.push_back(matrix_word(column, $urandom_range(255), position == sizes[layer] - 1));
      column = (column + 1) % NUM_COLS;
    end
  end
  repeat (open_tail) begin
    if (int'(column) == skip) column = (column + 1) % NUM_COLS;
    image.push_back(matrix_word(column, $urandom_range(255), 1'b0));
    column = (column + 1) % NUM_COLS;
  end
endfunction

function automatic void regs_sizes(input int unsigned size, output int unsigned sizes[$]);
  sizes.delete();
  repeat (NUM_LAYERS) sizes.push_back(size);
endfunction

// Random layer sizes with one layer at each limit. Layers are trimmed until the image holds at
// most four edges a column, since regs_build_matrix deals the columns out in turn.
function automatic void regs_valid_sizes(output int unsigned sizes[$]);
  int unsigned total;
  int unsigned layer;
  sizes.delete();
  repeat (NUM_LAYERS) sizes.push_back($urandom_range(MIN_LAYER_EDGES + 1, 40));
  sizes[$urandom_range(15)] = MIN_LAYER_EDGES;
  sizes[$urandom_range(15)] = MAX_LAYER_EDGES;
  total = sizes.sum();
  while (total > NUM_COLS * MAX_COLUMN_WEIGHT) begin
    layer = $urandom_range(15);
    if (sizes[layer] > MIN_LAYER_EDGES + 1 && sizes[layer] < MAX_LAYER_EDGES) begin
      sizes[layer]--;
      total--;
    end
  end
endfunction

task automatic regs_load(input logic [31:0] image[$]);
  foreach (image[entry]) regs_write(16'(matrix_address(entry)), image[entry], 4'hF, 0);
endtask

task automatic regs_wait_check(output logic [31:0] status);
  for (int poll = 0; poll < REGS_POLLS; poll++) begin
    regs_read(REG_MATRIX_STATUS, status);
    if (!status[1]) return;
  end
  tb_error("regs: MATRIX_STATUS.CHECKING never clears");
endtask

// Commits what was loaded and checks the outcome against the expectation of the test as well
// as the model.
task automatic regs_commit(input int unsigned code, input int edges = -1);
  logic [31:0] status;
  logic [31:0] pending;
  regs_write(REG_MATRIX_COMMIT, $urandom, 4'hF, 0);
  regs_wait_check(status);
  if (status[0] !== (code == CHECK_NONE) || status[7:4] != code) begin
    tb_error($sformatf(
             "regs: matrix check gave MATRIX_STATUS 0x%08h, expected error %0d", status, code));
  end
  if (edges >= 0 && status[25:16] != edges) begin
    tb_error($sformatf("regs: matrix check gave EDGES %0d, expected %0d", status[25:16], edges));
  end
  regs_read(REG_IRQ_STATUS, pending);
  if (code != CHECK_NONE && !pending[IRQ_MATRIX_ERROR]) begin
    tb_error("regs: IRQ_STATUS.MATRIX_ERROR not set by a failed check");
  end
endtask

task automatic regs_load_team();
  logic [31:0] image[$];
  regs_team_matrix(image);
  regs_load(image);
  regs_commit(CHECK_NONE, image.size());
endtask

// JOBS
task automatic regs_submit(input logic [7:0] tag, input logic [29:0] key,
                           input int unsigned page_type, input int unsigned first_step,
                           input int unsigned last_step, input int expect_error = -1);
  regs_write(REG_JOB_KEY, 32'(key), 4'hF, 0);
  regs_write(REG_JOB_SUBMIT, submit_word(tag, page_type, first_step, last_step, $urandom), 4'hF,
             expect_error);
endtask

// Pops completions as they arrive until count were taken, then waits for the block to go idle.
task automatic regs_drain(input int unsigned count, ref logic [31:0] entries[$]);
  logic [31:0] status;
  logic [31:0] head;
  longint start;
  start = cycle;
  while (count > 0 && cycle - start < REGS_DRAIN_CYCLES) begin
    regs_read(REG_STATUS, status);
    if (status[STATUS_CPL_LEVEL+:5] != 0) begin
      regs_read(REG_CPL_HEAD, head);
      if (head == '0) tb_error("regs: CPL_HEAD reads zero with CPL_LEVEL set");
      if ($urandom_range(7) == 0) begin
        regs_write(REG_IRQ_STATUS, 32'h1, 4'hF, 0);
        regs_touch(REG_IRQ_STATUS);
      end
      if ($urandom_range(3) == 0) regs_write(REG_CPL_POP, 32'h1, regs_partial_strobe(), 1);
      regs_write(REG_CPL_POP, $urandom, 4'hF, 0);
      entries.push_back(head);
      count--;
      regs_check_irq();
    end else begin
      apb.wait_cycles($urandom_range(64));
    end
  end
  if (count > 0) begin
    tb_error($sformatf("regs: %0d completions missing after %0d cycles", count, cycle - start));
    return;
  end
  for (int poll = 0; poll < REGS_POLLS; poll++) begin
    regs_read(REG_STATUS, status);
    if (!status[STATUS_BUSY]) return;
    apb.wait_cycles(32);
  end
  tb_error("regs: STATUS.BUSY stays set after every completion was popped");
endtask

task automatic regs_read_all();
  logic [15:0] list[$];
  regs_mapped_list(list);
  list.shuffle();
  foreach (list[index]) regs_touch(list[index]);
endtask

// TESTS

task automatic regs_test_reset_values();
  logic [15:0] list[$];
  logic [31:0] data;

  regs_begin(1'b0);
  regs_mapped_list(list);
  foreach (list[index]) regs_touch(list[index]);

  // explicit values, independent of the model
  regs_read(REG_ID, data, 0);
  if (data != 32'h42534C44) tb_error($sformatf("regs: ID 0x%08h", data));
  regs_read(REG_VERSION, data, 0);
  if (data != 32'h00010000) tb_error($sformatf("regs: VERSION 0x%08h", data));
  regs_read(REG_ITER_LIMITS, data, 0);
  if (data != 32'h14141414) tb_error($sformatf("regs: ITER_LIMITS 0x%08h", data));
  regs_read(REG_STATUS, data, 0);
  if (data != 32'h8) tb_error($sformatf("regs: STATUS 0x%08h after the flush", data));
  for (int unsigned page_type = 0; page_type < 4; page_type++) begin
    regs_read(16'(llr_address(page_type, 2)), data, 0);
    if (data != 32'hFDCB1345) tb_error($sformatf("regs: 3-bit table %0d 0x%08h", page_type, data));
  end
  regs_check_irq();
  if (irq !== 1'b0) tb_error("regs: irq set after reset");

  // a second reset with the flush held
  regs_begin(1'b1);
  foreach (list[index]) regs_touch(list[index]);
  regs_read(REG_STATUS, data, 0);
  if (data != 32'h0) tb_error($sformatf("regs: STATUS 0x%08h with the flush held", data));
  apb.wait_cycles(200);
  regs_touch(REG_STATUS);
  flash.ack_flush_enable = 1'b1;
  regs_model.release_flush();
  regs_wait_flushed();
endtask

task automatic regs_test_rw_fields();
  logic [15:0] list[$];
  logic [31:0] data;

  regs_begin(1'b0);
  regs_rw_list(list);

  // reserved bits and all-ones
  foreach (list[index]) begin
    regs_write(list[index], 32'hFFFF_FFFF, 4'hF, 0);
    regs_read(list[index], data, 0);
    if (data != regs_model.fields[list[index]]) begin
      tb_error($sformatf("regs: 0x%04h reads 0x%08h after all ones", list[index], data));
    end
  end

  // random data under random strobes
  repeat (40) begin
    list.shuffle();
    foreach (list[index]) begin
      regs_write(list[index], regs_data(), 4'($urandom));
      regs_touch(list[index]);
    end
  end

  // zero fields of ITER_LIMITS and SENSE_TIMEOUT, by data and by strobes
  regs_write(REG_ITER_LIMITS, 32'h0102_0304, 4'hF, 0);
  for (int field = 0; field < 4; field++) begin
    data = 32'h3F3F_3F3F;
    data[8*field+:8] = 8'h00;
    regs_write(REG_ITER_LIMITS, data, 4'hF, 1);
    regs_write(REG_ITER_LIMITS, 32'h0, 4'b0001 << field, 1);
    regs_write(REG_ITER_LIMITS, 32'hC0C0_C0C0, 4'b0001 << field, 1);
    regs_write(REG_ITER_LIMITS, 32'h3F3F_3F3F, 4'b0001 << field, 0);
    regs_touch(REG_ITER_LIMITS);
  end
  regs_write(REG_ITER_LIMITS, 32'h0101_0101, 4'hF, 0);
  regs_write(REG_ITER_LIMITS, 32'hFFFF_FFFF, 4'h0, 0);
  regs_touch(REG_ITER_LIMITS);

  regs_write(REG_SENSE_TIMEOUT, 32'h0000_0000, 4'hF, 1);
  regs_write(REG_SENSE_TIMEOUT, 32'hFF00_0000, 4'hF, 1);
  regs_write(REG_SENSE_TIMEOUT, 32'h0000_0001, 4'hF, 0);
  regs_write(REG_SENSE_TIMEOUT, 32'h0000_0000, 4'b0001, 1);
  regs_write(REG_SENSE_TIMEOUT, 32'h0001_0000, 4'b0100, 0);
  regs_write(REG_SENSE_TIMEOUT, 32'h0000_0000, 4'b0011, 0);
  regs_write(REG_SENSE_TIMEOUT, 32'h0000_0000, 4'b0100, 1);
  regs_touch(REG_SENSE_TIMEOUT);
  regs_write(REG_SENSE_TIMEOUT, 32'h00FF_FFFF, 4'hF, 0);
  regs_touch(REG_SENSE_TIMEOUT);

  // IRQ_ENABLE and the line
  for (int unsigned value = 0; value < 16; value++) begin
    regs_write(REG_IRQ_ENABLE, value, 4'hF, 0);
    regs_check_irq();
  end
  regs_read_all();
endtask

task automatic regs_test_access_errors();
  logic [15:0] list[$];
  logic [31:0] data;
  logic [31:0] image[$];
  int unsigned sizes[$];
  logic [15:0] addr;

  regs_begin(1'b0);

  // unmapped addresses, named and random
  list.delete();
  foreach (REGS_HOLES[index]) list.push_back(REGS_HOLES[index]);
  repeat (150) list.push_back(regs_unmapped_address());
  foreach (list[index]) begin
    regs_read(list[index], data, 1);
    regs_write(list[index], regs_data(), regs_any_strobe(), 1);
  end
  regs_read_all();

  // read-only registers refuse writes under any strobes
  regs_mapped_list(list);
  foreach (list[index]) begin
    if (regs_model.kind(list[index]) == KIND_RO) begin
      regs_write(list[index], regs_data(), 4'hF, 1);
      regs_write(list[index], regs_data(), 4'($urandom), 1);
    end
  end

  // write-only commands read as zero
  regs_read(REG_JOB_SUBMIT, data, 0);
  regs_read(REG_CPL_POP, data, 0);
  regs_read(REG_MATRIX_COMMIT, data, 0);
  regs_read(REG_STAT_CLEAR, data, 0);

  // partial strobes on commands change nothing
  regs_load_team();
  repeat (8) begin
    regs_write(REG_JOB_KEY, $urandom, 4'hF, 0);
    regs_write(REG_JOB_SUBMIT, submit_word(8'($urandom), 0, 0, 0, 1'b0), regs_partial_strobe(), 1);
    regs_write(REG_MATRIX_COMMIT, $urandom, regs_partial_strobe(), 1);
    regs_write(REG_STAT_CLEAR, $urandom, regs_partial_strobe(), 1);
    regs_write(REG_CPL_POP, $urandom, regs_partial_strobe(), 1);
    regs_read(REG_STATUS, data, 0);
    if (data[STATUS_JOB_LEVEL+:5] != 0 || data[STATUS_BUSY] || data[STATUS_MATRIX_CHECKING]) begin
      tb_error($sformatf("regs: STATUS 0x%08h after refused commands", data));
    end
  end

  // partial strobes on the matrix window leave the entry and VALID alone
  repeat (16) begin
    addr = 16'(matrix_address($urandom_range(MAX_EDGES - 1)));
    regs_write(addr, $urandom, regs_partial_strobe(), 1);
    regs_touch(addr);
  end
  regs_read(REG_MATRIX_STATUS, data, 0);
  if (!data[0]) tb_error("regs: VALID cleared by a refused matrix write");

  // W1C and read-only bit of IRQ_STATUS
  regs_sizes(36, sizes);
  sizes[3] = 7;
  regs_build_matrix(sizes, -1, 0, image);
  regs_load(image);
  regs_commit(CHECK_LAYER_SIZE);
  regs_write(REG_IRQ_ENABLE, 32'h2, 4'hF, 0);
  regs_check_irq();
  if (irq !== 1'b1) tb_error("regs: irq low with MATRIX_ERROR enabled");
  regs_write(REG_IRQ_STATUS, 32'hFFFF_FFFD, 4'hF, 0);
  regs_touch(REG_IRQ_STATUS);
  regs_write(REG_IRQ_STATUS, 32'h2, 4'b1110, 0);
  regs_touch(REG_IRQ_STATUS);
  regs_check_irq();
  regs_write(REG_IRQ_STATUS, 32'h2, 4'b0001, 0);
  regs_read(REG_IRQ_STATUS, data, 0);
  if (data[IRQ_MATRIX_ERROR]) tb_error("regs: MATRIX_ERROR survives its W1C");
  regs_check_irq();
  if (irq !== 1'b0) tb_error("regs: irq stays high after the W1C");
  regs_read_all();
endtask

task automatic regs_test_matrix_load();
  logic [31:0] image[$];
  logic [31:0] data;
  int unsigned sizes[$];
  int unsigned entry;

  regs_begin(1'b0);

  // team matrix and its readback
  regs_team_matrix(image);
  if (image.size() != 576) tb_error($sformatf("regs: team matrix has %0d entries", image.size()));
  regs_load(image);
  regs_read(REG_MATRIX_STATUS, data, 0);
  if (data[0]) tb_error("regs: VALID set before the commit");
  regs_commit(CHECK_NONE, 576);
  foreach (image[index]) begin
    regs_read(16'(matrix_address(index)), data, 0);
    if (data != image[index]) begin
      tb_error($sformatf(
               "regs: matrix entry %0d reads 0x%08h, wrote 0x%08h", index, data, image[index]));
    end
  end

  // every accepted matrix write clears VALID, even with the same data
  repeat (6) begin
    entry = $urandom_range(image.size() - 1);
    regs_write(16'(matrix_address(entry)), image[entry], 4'hF, 0);
    regs_read(REG_MATRIX_STATUS, data, 0);
    if (data[0]) tb_error("regs: VALID survives a matrix write");
    regs_read(REG_STATUS, data, 0);
    if (data[STATUS_MATRIX_VALID]) tb_error("regs: STATUS.MATRIX_VALID survives a matrix write");
    regs_commit(CHECK_NONE, 576);
  end

  // entries past the 16th layer are ignored
  for (int unsigned index = image.size(); index < MAX_EDGES; index++) begin
    regs_write(16'(matrix_address(index)), $urandom, 4'hF, 0);
  end
  regs_commit(CHECK_NONE, 576);
  for (int unsigned index = image.size(); index < MAX_EDGES; index++) begin
    regs_touch(16'(matrix_address(index)));
  end

  // smallest, largest and uneven valid matrices
  regs_sizes(9, sizes);
  regs_build_matrix(sizes, -1, 0, image);
  regs_load(image);
  regs_commit(CHECK_NONE, 144);

  regs_sizes(36, sizes);
  sizes[2] = MAX_LAYER_EDGES;
  sizes[13] = 24;
  regs_build_matrix(sizes, -1, 0, image);
  regs_load(image);
  regs_commit(CHECK_NONE, 576);

  repeat (4) begin
    regs_valid_sizes(sizes);
    regs_build_matrix(sizes, -1, 0, image);
    regs_load(image);
    regs_commit(CHECK_NONE, image.size());
  end

  regs_read(REG_IRQ_STATUS, data, 0);
  if (data[IRQ_MATRIX_ERROR]) tb_error("regs: MATRIX_ERROR set by valid matrices");
  regs_load_team();
  regs_read_all();
endtask

task automatic regs_test_matrix_errors();
  logic [31:0] image[$];
  logic [31:0] original[$];
  logic [31:0] team[$];
  logic [31:0] status;
  int unsigned sizes[$];
  int unsigned layer;
  int unsigned entry;
  int unsigned first;
  int unsigned last;
  int unsigned column;
  bit duplicate;

  regs_begin(1'b0);
  regs_write(REG_IRQ_ENABLE, 32'h2, 4'hF, 0);
  regs_team_matrix(team);

  // 1: fewer than 16 layers, no layer over 48 edges
  regs_sizes(40, sizes);
  void'(sizes.pop_back());
  regs_build_matrix(sizes, -1, 40, image);
  regs_load(image);
  regs_commit(CHECK_FEW_LAYERS);
  regs_check_irq();
  if (irq !== 1'b1) tb_error("regs: irq low after a failed check");
  regs_write(REG_IRQ_STATUS, 32'h2, 4'hF, 0);
  regs_check_irq();

  // 2: a layer of 7 edges and a layer of 49
  for (int round = 0; round < 2; round++) begin
    regs_sizes(36, sizes);
    sizes[$urandom_range(15)] = 7;
    regs_build_matrix(sizes, -1, 0, image);
    regs_load(image);
    regs_commit(CHECK_LAYER_SIZE);
    regs_sizes(36, sizes);
    sizes[$urandom_range(15)] = 49;
    regs_build_matrix(sizes, -1, 0, image);
    regs_load(image);
    regs_commit(CHECK_LAYER_SIZE);
    regs_write(REG_IRQ_STATUS, 32'hE, 4'hF, 0);
  end

  // 3: a column of 144 or more
  regs_load(team);
  for (int round = 0; round < 3; round++) begin
    entry = $urandom_range(team.size() - 1);
    regs_write(16'(matrix_address(entry)), {
               team[entry][31:8], 8'(round == 0 ? 144 : $urandom_range(145, 255))}, 4'hF, 0);
    regs_commit(CHECK_COLUMN_RANGE);
    regs_write(16'(matrix_address(entry)), team[entry], 4'hF, 0);
  end
  regs_commit(CHECK_NONE, 576);

  // 4: a column twice in one layer
  for (int round = 0; round < 3; round++) begin
    first = 0;
    layer = $urandom_range(15);
    for (int index = 0; index < team.size() && layer > 0; index++) begin
      if (team[index][16]) begin
        layer--;
        first = index + 1;
      end
    end
    entry = first + $urandom_range(1, 7);
    regs_write(16'(matrix_address(entry)), {team[entry][31:8], team[first][7:0]}, 4'hF, 0);
    regs_commit(CHECK_COLUMN_TWICE);
    regs_write(16'(matrix_address(entry)), team[entry], 4'hF, 0);
  end

  // 5: a column in no layer
  for (int round = 0; round < 2; round++) begin
    regs_sizes(36, sizes);
    regs_build_matrix(sizes, $urandom_range(NUM_COLS - 1), 0, image);
    regs_load(image);
    regs_commit(CHECK_COLUMN_UNUSED);
  end

  // 6: a column in five layers, judged after the scan and after code 5
  for (int round = 0; round < 3; round++) begin
    entry = $urandom_range(team.size() - 1);
    first = entry;
    while (first > 0 && !team[first-1][16]) first--;
    last = first;
    while (!team[last][16]) last++;
    do begin
      column = $urandom_range(NUM_COLS - 1);
      duplicate = 1'b0;
      for (int index = first; index <= last; index++) begin
        if (team[index][7:0] == column) duplicate = 1'b1;
      end
    end while (duplicate);
    regs_load(team);
    regs_write(16'(matrix_address(entry)), {team[entry][31:8], 8'(column)}, 4'hF, 0);
    regs_commit(CHECK_COLUMN_WEIGHT);
  end
  regs_sizes(40, sizes);
  regs_build_matrix(sizes, -1, 0, image);
  regs_load(image);
  regs_commit(CHECK_COLUMN_WEIGHT, 640);
  regs_load(team);
  regs_commit(CHECK_NONE, 576);

  // the first failing entry decides, and code 5 comes after the scan
  regs_sizes(36, sizes);
  sizes[10] = 7;
  regs_build_matrix(sizes, 5, 0, image);
  original = image;
  image[2*36+4] = {original[2*36+4][31:8], original[2*36+1][7:0]};
  image[6*36+9] = {original[6*36+9][31:8], 8'd200};
  regs_load(image);
  regs_commit(CHECK_COLUMN_TWICE);
  regs_write(16'(matrix_address(2 * 36 + 4)), {original[2*36+4][31:8], 8'(NUM_COLS + 3)}, 4'hF, 0);
  regs_commit(CHECK_COLUMN_RANGE);
  regs_write(16'(matrix_address(2 * 36 + 4)), original[2*36+4], 4'hF, 0);
  regs_write(16'(matrix_address(6 * 36 + 9)), original[6*36+9], 4'hF, 0);
  regs_commit(CHECK_LAYER_SIZE);
  regs_write(16'(matrix_address(10 * 36 + 6)), original[10*36+6] & ~32'h1_0000, 4'hF, 0);
  regs_write(16'(matrix_address(10 * 36 + 7)), original[10*36+7] | 32'h1_0000, 4'hF, 0);
  regs_commit(CHECK_COLUMN_UNUSED);

  // a passing check after failures keeps MATRIX_ERROR until it is cleared
  regs_load_team();
  regs_read(REG_IRQ_STATUS, status, 0);
  if (!status[IRQ_MATRIX_ERROR]) tb_error("regs: MATRIX_ERROR lost by a passing check");
  regs_write(REG_IRQ_STATUS, 32'h2, 4'hF, 0);
  regs_check_irq();

  // accesses while the check runs
  apb.idle_max = 0;
  regs_write(REG_MATRIX_COMMIT, 32'h1, 4'hF, 0);
  regs_read(REG_MATRIX_STATUS, status, 0);
  if (!status[1]) tb_error("regs: CHECKING clear right after MATRIX_COMMIT");
  regs_write(16'(matrix_address(3)), team[3], 4'hF, 1);
  regs_read(16'(matrix_address(5)), status, 1);
  regs_write(REG_MATRIX_COMMIT, 32'h1, 4'hF, 1);
  regs_write(REG_JOB_SUBMIT, submit_word(8'h5A, 0, 0, 0, 1'b0), 4'hF, 1);
  regs_read(REG_STATUS, status, 0);
  if ((status & 32'h0000_1F07) != 32'h2) begin
    tb_error($sformatf("regs: STATUS 0x%08h while checking", status));
  end
  apb.idle_max = 3;
  regs_wait_check(status);
  if (!status[0]) tb_error("regs: team matrix not valid after a check with refused accesses");

  // reset during a check
  regs_write(REG_MATRIX_COMMIT, 32'h1, 4'hF, 0);
  apb.wait_cycles($urandom_range(20, 200));
  flash.ack_flush_enable = 1'b1;
  reset_dut(4);
  regs_model.reset(1'b0);
  regs_read(REG_MATRIX_STATUS, status, 0);
  if (status != 0)
    tb_error($sformatf("regs: MATRIX_STATUS 0x%08h after a reset in a check", status));
  regs_wait_flushed();
  regs_read_all();
endtask

// DR7 of the design review.
task automatic regs_test_dr7();
  logic [31:0] image[$];
  logic [31:0] entries[$];
  logic [31:0] status;
  logic [29:0] key;
  int unsigned entry;

  require_pool(1);
  regs_begin(1'b1);
  regs_team_matrix(image);
  regs_load(image);
  regs_commit(CHECK_NONE, 576);

  // a queued job locks the matrix
  key = 30'($urandom);
  regs_submit(8'h31, key, 0, STEP_HARD, STEP_HARD, 0);
  entry = $urandom_range(image.size() - 1);
  regs_write(16'(matrix_address(entry)), image[entry] ^ 32'h0000_0101, 4'hF, 1);
  regs_read(REG_MATRIX_STATUS, status, 0);
  if (!status[0]) tb_error("regs: VALID cleared by a refused matrix write");
  regs_read(16'(matrix_address(entry)), status, 1);
  regs_write(REG_MATRIX_COMMIT, 32'h1, 4'hF, 1);
  regs_read(REG_STATUS, status, 0);
  if (!status[STATUS_BUSY] || status[STATUS_JOB_LEVEL+:5] != 1) begin
    tb_error($sformatf("regs: STATUS 0x%08h with one job queued", status));
  end

  // the job runs on the matrix as committed
  flash.ack_flush_enable = 1'b1;
  regs_model.release_flush();
  regs_drain(1, entries);
  regs_read(16'(matrix_address(entry)), status, 0);
  if (status != image[entry]) tb_error("regs: refused matrix write reached the RAM");

  // a submit between a matrix write and its commit
  regs_write(16'(matrix_address(entry)), image[entry], 4'hF, 0);
  regs_submit(8'h32, key, 0, STEP_HARD, STEP_HARD, 1);
  regs_read(REG_STATUS, status, 0);
  if (status[STATUS_BUSY] || status[STATUS_JOB_LEVEL+:5] != 0) begin
    tb_error($sformatf("regs: STATUS 0x%08h after a refused submit", status));
  end
  regs_write(REG_MATRIX_COMMIT, 32'h1, 4'hF, 0);
  regs_submit(8'h33, key, 0, STEP_HARD, STEP_HARD, 1);
  regs_wait_check(status);
  regs_submit(8'h34, key, 0, STEP_HARD, STEP_HARD, 0);
  regs_drain(1, entries);
  if (entries[1][7:0] != 8'h34) tb_error($sformatf("regs: completion 0x%08h", entries[1]));
  regs_read_all();
endtask

task automatic regs_test_busy_errors();
  logic [15:0] list[$];
  logic [31:0] status;
  int unsigned tag;

  regs_begin(1'b1);

  // no valid matrix, empty completion queue
  regs_submit(8'h01, 30'($urandom), 0, STEP_HARD, STEP_HARD, 1);
  regs_write(REG_CPL_POP, 32'h1, 4'hF, 1);
  regs_load_team();

  // first step after the last, never queued
  tag = 1;
  for (int first = 0; first < 4; first++) begin
    for (int last = 0; last < 4; last++) begin
      regs_submit(8'(tag), 30'($urandom), $urandom_range(3), first, last, first > last);
      tag++;
    end
  end
  regs_read(REG_STATUS, status, 0);
  if (status[STATUS_JOB_LEVEL+:5] != 10) tb_error($sformatf("regs: STATUS 0x%08h", status));

  // fill the queue, then one more
  while (tag <= 22) begin
    regs_submit(8'(tag), 30'($urandom), $urandom_range(3), 0, $urandom_range(3), 0);
    tag++;
  end
  regs_read(REG_STATUS, status, 0);
  if (status[STATUS_JOB_LEVEL+:5] != 16 || !status[STATUS_BUSY]) begin
    tb_error($sformatf("regs: STATUS 0x%08h with the queue full", status));
  end
  regs_submit(8'(tag), 30'($urandom), 0, 0, 0, 1);
  regs_submit(8'(tag), 30'($urandom), 0, 3, 0, 1);
  regs_write(REG_CPL_POP, 32'h1, 4'hF, 1);

  // locked registers refuse writes, unlocked ones take them
  regs_rw_list(list);
  repeat (3) begin
    foreach (list[index]) begin
      regs_write(list[index], regs_data(), regs_any_strobe(),
                 regs_model.locked[list[index]] ? 1 : -1);
      regs_touch(list[index]);
    end
  end
  regs_write(REG_ITER_LIMITS, 32'h0, 4'hF, 1);
  regs_write(REG_SENSE_TIMEOUT, 32'h0, 4'hF, 1);

  // matrix window and commit while busy
  repeat (4) begin
    regs_write(16'(matrix_address($urandom_range(MAX_EDGES - 1))), $urandom, 4'hF, 1);
    regs_read(16'(matrix_address($urandom_range(MAX_EDGES - 1))), status, 1);
  end
  regs_write(REG_MATRIX_COMMIT, 32'h1, 4'hF, 1);
  regs_read(REG_MATRIX_STATUS, status, 0);
  if (status[0] != 1'b1) tb_error("regs: VALID lost while busy");
  regs_read_all();

  // reset drops the queued jobs, and the locked registers open again
  reset_dut(3);
  regs_model.reset(1'b1);
  regs_read(REG_STATUS, status, 0);
  if (status != 0) tb_error($sformatf("regs: STATUS 0x%08h after reset with jobs queued", status));
  regs_read(REG_CPL_HEAD, status, 0);
  foreach (list[index]) begin
    if (list[index] != REG_ITER_LIMITS && list[index] != REG_SENSE_TIMEOUT) begin
      regs_write(list[index], regs_data(), 4'hF, 0);
    end
  end
  regs_read_all();
  flash.ack_flush_enable = 1'b1;
  regs_model.release_flush();
  regs_wait_flushed();
endtask

function automatic bit regs_has_key(logic [29:0] keys[$], logic [29:0] key);
  foreach (keys[index]) if (keys[index] == key) return 1'b1;
  return 1'b0;
endfunction

// Statistics, the completion queue and the interrupt line under traffic.
task automatic regs_test_stats_irq();
  logic [31:0] entries[$];
  logic [31:0] data;
  logic [29:0] keys[$];
  logic [29:0] key;
  int unsigned count;
  int unsigned status;
  int unsigned planted[4] = '{0, STATUS_ERASED, STATUS_TRUNCATED, STATUS_OVERRUN};

  require_pool(1);
  regs_begin(1'b1);
  regs_load_team();
  regs_write(REG_IRQ_ENABLE, 32'h5, 4'hF, 0);

  // one erased page, one truncated read, one overrun, one stray packet, the rest ordinary
  count = 10;
  while (keys.size() < count) begin
    key = 30'($urandom);
    if (!regs_has_key(keys, key)) keys.push_back(key);
  end
  flash.set_erased(keys[0], 0);
  flash.add_fault(keys[1], FAULT_TRUNCATE, 100);
  flash.add_fault(keys[2], FAULT_OVERRUN, 3);
  flash.add_fault(keys[3], FAULT_WRONG_TID);
  for (int index = 0; index < count; index++) begin
    regs_submit(8'(index + 1), keys[index], $urandom_range(3), STEP_HARD, STEP_HARD, 0);
  end
  regs_read(REG_STATUS, data, 0);
  regs_check_irq();
  regs_write(REG_CPL_POP, 32'h1, 4'hF, 1);
  regs_write(REG_STAT_CLEAR, 32'h1, 4'hF, 0);

  flash.ack_flush_enable = 1'b1;
  regs_model.release_flush();
  regs_drain(count, entries);

  // entries of the planted cases
  foreach (entries[index]) begin
    status = entries[index][11:8];
    if (status > STATUS_TIMEOUT || entries[index][19:14] > 20 || entries[index][31:24] != 0) begin
      tb_error($sformatf("regs: completion 0x%08h out of range", entries[index]));
    end
    if (entries[index][7:0] inside {[1 : 3]} && status != planted[entries[index][7:0]]) begin
      tb_error($sformatf("regs: planted fault %0d ended 0x%08h", entries[index][7:0], entries[index]
               ));
    end
  end

  // statistics follow from the completions
  regs_model.stats_from_completions(entries, 1'b1, 1);
  for (int unsigned index = 0; index < NUM_STATS; index++) regs_touch(16'(stat_address(index)));
  regs_read(16'(stat_address(STAT_JOBS_DONE)), data, 0);
  if (data != count) tb_error($sformatf("regs: JOBS_DONE %0d, expected %0d", data, count));
  regs_read(REG_IRQ_STATUS, data, 0);
  if (!data[IRQ_SENSE_ERROR]) tb_error("regs: SENSE_ERROR not set by a truncated read");
  regs_check_irq();

  // STAT_CLEAR needs full strobes, STAT registers refuse writes
  regs_write(REG_STAT_CLEAR, 32'h1, regs_partial_strobe(), 1);
  regs_write(16'(stat_address(STAT_JOBS_DONE)), 32'h0, 4'hF, 1);
  regs_read(16'(stat_address(STAT_JOBS_DONE)), data, 0);
  if (data != count) tb_error("regs: JOBS_DONE changed by a refused write");
  regs_write(REG_STAT_CLEAR, $urandom, 4'hF, 0);
  for (int unsigned index = 0; index < NUM_STATS; index++) begin
    regs_read(16'(stat_address(index)), data, 0);
    if (data != 0) tb_error($sformatf("regs: STAT %0d is %0d after STAT_CLEAR", index, data));
  end

  // SENSE_ERROR is sticky and cleared by writing one
  regs_write(REG_IRQ_STATUS, 32'h0, 4'hF, 0);
  regs_write(REG_IRQ_STATUS, 32'h4, 4'b1110, 0);
  regs_check_irq();
  if (irq !== 1'b1) tb_error("regs: irq low with SENSE_ERROR enabled");
  regs_write(REG_IRQ_STATUS, 32'h4, 4'b0001, 0);
  regs_read(REG_IRQ_STATUS, data, 0);
  if (data != 0) tb_error($sformatf("regs: IRQ_STATUS 0x%08h after W1C", data));
  regs_check_irq();
  if (irq !== 1'b0) tb_error("regs: irq high with nothing pending");
  regs_read_all();
endtask

function automatic bit regs_judge(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                                  logic error);
  if (write) return regs_model.check_write(addr, data, strb, error);
  return regs_model.check_read(addr, data, error);
endfunction

// Reset alone with registers written, accesses in the first cycle after reset, and resets
// that fall into an APB transfer.
task automatic regs_test_reset();
  logic [15:0] list[$];
  logic [31:0] image[$];
  logic [31:0] data;
  logic [15:0] addr;
  logic [3:0] strb;
  logic error;
  int unsigned sizes[$];
  longint low_cycle;
  bit low_seen;
  bit write;
  int unsigned completed_first;
  int unsigned held;

  regs_begin(1'b1);
  regs_rw_list(list);

  // every register away from its reset value, MATRIX_ERROR pending and enabled, jobs queued
  foreach (list[index]) regs_write(list[index], regs_data() | 32'h0101_0101, 4'hF, 0);
  regs_write(REG_IRQ_ENABLE, 32'hF, 4'hF, 0);
  regs_sizes(36, sizes);
  regs_build_matrix(sizes, 17, 0, image);
  regs_load(image);
  regs_commit(CHECK_COLUMN_UNUSED);
  regs_load_team();
  regs_submit(8'h71, 30'($urandom), 0, STEP_HARD, STEP_HARD, 0);
  regs_submit(8'h72, 30'($urandom), 1, STEP_SOFT2, STEP_MASK, 0);
  regs_write(REG_STAT_CLEAR, 32'h1, 4'hF, 0);
  regs_check_irq();
  if (irq !== 1'b1) tb_error("regs: irq low before the reset");

  // reset alone, then a read in the first cycle out of reset
  addr = list[$urandom_range(list.size()-1)];
  fork
    reset_dut($urandom_range(2, 10));
    apb.read_at_release(addr, data, error);
  join
  if (!apb.release_on_time) tb_error("regs: the read at release missed the first cycle");
  regs_model.reset(1'b1);
  regs_model.now = apb.last_end_cycle;
  if (!regs_model.check_read(addr, data, error))
    tb_error({"regs: first read after reset: ", regs_model.last_message});
  regs_check_irq();
  if (irq !== 1'b0) tb_error("regs: irq set after reset");
  regs_read_all();

  // a write in the first cycle out of reset
  repeat (4) begin
    addr = list[$urandom_range(list.size() - 1)];
    data = regs_data() | 32'h0101_0101;
    fork
      reset_dut($urandom_range(1, 6));
      apb.write_at_release(addr, data, 4'hF, error);
    join
    if (!apb.release_on_time) tb_error("regs: the write at release missed the first cycle");
    regs_model.reset(1'b1);
    regs_model.now = apb.last_end_cycle;
    if (!regs_model.check_write(addr, data, 4'hF, error)) begin
      tb_error({"regs: first write after reset: ", regs_model.last_message});
    end
    if (error !== 1'b0)
      tb_error($sformatf("regs: first write after reset to 0x%04h refused", addr));
    regs_touch(addr);
  end

  // resets that meet a transfer in any phase
  completed_first = 0;
  held = 0;
  repeat (24) begin
    addr = list[$urandom_range(list.size() - 1)];
    data = regs_data() | 32'h0101_0101;
    strb = regs_any_strobe();
    write = $urandom_range(1);
    low_seen = 1'b0;
    low_cycle = 0;
    fork
      begin
        if (write) apb.write(addr, data, strb, error);
        else apb.read(addr, data, error);
      end
      begin
        apb.wait_cycles($urandom_range(6));
        reset_dut($urandom_range(1, 4));
      end
      begin
        while (!low_seen) begin
          @(posedge clk);
          if (rst_n !== 1'b1) begin
            low_seen = 1'b1;
            low_cycle = apb.cycle;
          end
        end
      end
    join
    regs_model.now = apb.last_end_cycle;
    if (apb.last_saw_reset) held++;
    if (apb.last_end_cycle < low_cycle) begin
      completed_first++;
      if (!regs_judge(write, addr, data, strb, error)) begin
        tb_error({"regs: transfer before reset: ", regs_model.last_message});
      end
      regs_model.reset(1'b1);
    end else begin
      regs_model.reset(1'b1);
      if (!regs_judge(write, addr, data, strb, error)) begin
        tb_error({"regs: transfer held through reset: ", regs_model.last_message});
      end
    end
    regs_touch(addr);
  end
  $display("regs: of 24 transfers %0d ended before a reset and %0d were held through one",
           completed_first, held);
  if (completed_first == 0 || held == 0) tb_error("regs: the resets missed the transfers");
  regs_read_all();
  flash.ack_flush_enable = 1'b1;
  regs_model.release_flush();
  regs_wait_flushed();
endtask

// TRANSFERS CUT BY RESET
// Holds rst_n low for one cycle from now, checks the outputs that reset holds low, and returns the
// number of the first cycle after reset.
task automatic regs_pulse_reset(output longint first);
  rst_n <= 1'b0;
  @(posedge clk);
  if (pready !== 1'b0 || irq !== 1'b0 || sense_flush_req !== 1'b0) begin
    tb_error(
        $sformatf(
        "regs: pready %b, irq %b, sense_flush_req %b in a reset cycle", pready, irq, sense_flush_req
        ));
  end
  if (model != null) model.reset();
  flash.timeout_cycles = RESET_SENSE_TIMEOUT;
  first = apb.cycle + 1;
  rst_n <= 1'b1;
  @(posedge clk);
  if (sense_flush_req !== 1'b1)
    tb_error("regs: sense_flush_req low in the first cycle after reset");
endtask

// Makes the reset cycle the one that lies phase cycles after the setup phase of the next
// transfer, 0 being the setup phase itself.
task automatic regs_cut_reset(input int unsigned phase, output longint first);
  @(posedge psel);
  repeat (phase) @(posedge clk);
  regs_pulse_reset(first);
endtask

// A transfer whose setup phase, decode cycle, wait cycles or last cycle is a reset cycle, and an
// access in the first cycle after reset. Each ends two cycles after that first cycle, or five for
// a matrix window read, judged on the state after reset.
task automatic regs_test_reset_cut();
  logic [31:0] data;
  logic [31:0] expected;
  logic [15:0] addr;
  logic error;
  bit write;
  int unsigned phases;
  int unsigned ends_after;
  longint first;

  regs_begin(1'b1);
  for (int kind = 0; kind < 4; kind++) begin
    phases = (kind == 3) ? 6 : 3;
    for (int unsigned phase = 0; phase < phases; phase++) begin
      // registers away from their reset values, and a valid matrix for the submit
      regs_write(REG_IRQ_ENABLE, 32'hA, 4'hF, 0);
      regs_write(REG_DEC_CFG, 32'h0000_0003, 4'hF, 0);
      if (kind == 2) regs_load_team();
      apb.wait_cycles(2);

      case (kind)
        0: begin
          write = 1'b1;
          addr = REG_IRQ_ENABLE;
          data = 32'h5;
        end
        1: begin
          write = 1'b0;
          addr = REG_DEC_CFG;
        end
        2: begin
          write = 1'b1;
          addr = REG_JOB_SUBMIT;
          data = submit_word(8'h33, 0, STEP_HARD, STEP_HARD, 1'b0);
        end
        default: begin
          write = 1'b0;
          addr = 16'(matrix_address($urandom_range(MAX_EDGES - 1)));
        end
      endcase
      ends_after = (kind == 3) ? 5 : 2;
      fork
        if (write) apb.write(addr, data, 4'hF, error);
        else apb.read(addr, data, error);
        regs_cut_reset(phase, first);
      join
      if (apb.last_end_cycle != first + ends_after) begin
        tb_error($sformatf(
                 "regs: %0s 0x%04h cut in phase %0d ended %0d cycles after reset",
                 write ? "write" : "read",
                 addr,
                 phase,
                 apb.last_end_cycle - first
                 ));
      end

      // the reset state decides, the submit is refused because the matrix is not valid
      regs_model.reset(1'b1);
      regs_model.now = apb.last_end_cycle;
      if (!regs_judge(write, addr, data, 4'hF, error)) begin
        tb_error($sformatf("regs: transfer cut in phase %0d: %s", phase, regs_model.last_message));
      end
      expected = (kind == 2) ? 1 : 0;
      if (error !== expected[0]) begin
        tb_error($sformatf("regs: 0x%04h cut in phase %0d: pslverr %b", addr, phase, error));
      end
      if (kind == 1 && data != 32'h0000_0101) begin
        tb_error($sformatf("regs: DEC_CFG cut in phase %0d read 0x%08h", phase, data));
      end
      regs_read(REG_IRQ_ENABLE, data, 0);
      if (data != ((kind == 0) ? 32'h5 : 32'h0)) begin
        tb_error($sformatf("regs: IRQ_ENABLE 0x%08h after a cut in phase %0d", data, phase));
      end
      regs_read(REG_STATUS, data, 0);
    end
  end

  // accesses whose setup phase is the first cycle after reset
  for (int kind = 0; kind < 2; kind++) begin
    regs_write(REG_IRQ_ENABLE, 32'hA, 4'hF, 0);
    regs_write(REG_DEC_CFG, 32'h0000_0003, 4'hF, 0);
    fork
      if (kind == 0) apb.write_at_release(REG_IRQ_ENABLE, 32'h5, 4'hF, error);
      else apb.read_at_release(REG_DEC_CFG, data, error);
      begin
        apb.wait_cycles(2);
        regs_pulse_reset(first);
      end
    join
    if (!apb.release_on_time) tb_error("regs: the access at release missed the first cycle");
    regs_model.reset(1'b1);
    regs_model.now = apb.last_end_cycle;
    if (kind == 0) begin
      if (!regs_model.check_write(REG_IRQ_ENABLE, 32'h5, 4'hF, error)) begin
        tb_error({"regs: write in the first cycle: ", regs_model.last_message});
      end
    end else begin
      if (!regs_model.check_read(REG_DEC_CFG, data, error)) begin
        tb_error({"regs: read in the first cycle: ", regs_model.last_message});
      end
    end
    if (apb.last_end_cycle != first + 2) begin
      tb_error($sformatf(
               "regs: access at release ended %0d cycles after reset", apb.last_end_cycle - first));
    end
    regs_touch(REG_IRQ_ENABLE);
  end
  regs_read_all();
endtask

// WHEN A WRITE TAKES EFFECT
// irq follows IRQ_ENABLE and the W1C clear from the cycle after the last cycle of the write, and
// a MATRIX_STATUS read right behind a MATRIX_COMMIT finds the check running and VALID clear.
task automatic regs_irq_around_end(output logic at_end, output logic after_end);
  do @(posedge clk); while (!(psel === 1'b1 && penable === 1'b1 && pready === 1'b1));
  at_end = irq;
  @(posedge clk);
  after_end = irq;
endtask

task automatic regs_commit_then_status(input bit expect_valid_before);
  logic [31:0] status;
  longint committed;
  regs_read(REG_MATRIX_STATUS, status, 0);
  if (status[0] !== expect_valid_before) tb_error("regs: VALID wrong ahead of the commit");
  regs_write(REG_MATRIX_COMMIT, $urandom, 4'hF, 0);
  committed = apb.last_end_cycle;
  regs_read(REG_MATRIX_STATUS, status, 0);
  if (apb.last_end_cycle != committed + 3) begin
    tb_error($sformatf(
             "regs: status read ended %0d cycles after the commit, expected 3",
             apb.last_end_cycle - committed
             ));
  end
  if (status[1:0] !== 2'b10) begin
    tb_error($sformatf("regs: MATRIX_STATUS 0x%08h right after MATRIX_COMMIT", status));
  end
  regs_wait_check(status);
endtask

task automatic regs_test_write_effect();
  logic [31:0] image[$];
  int unsigned sizes[$];
  logic at_end;
  logic after_end;

  regs_begin(1'b1);
  regs_sizes(36, sizes);
  regs_build_matrix(sizes, 17, 0, image);
  regs_load(image);
  regs_commit(CHECK_COLUMN_UNUSED);
  apb.idle_max = 0;

  // enable and clear of a pending MATRIX_ERROR
  fork
    regs_write(REG_IRQ_ENABLE, 32'h2, 4'hF, 0);
    regs_irq_around_end(at_end, after_end);
  join
  if (at_end !== 1'b0 || after_end !== 1'b1) begin
    tb_error($sformatf(
             "regs: irq %b in the last cycle of the enable and %b after it", at_end, after_end));
  end
  fork
    regs_write(REG_IRQ_STATUS, 32'h2, 4'hF, 0);
    regs_irq_around_end(at_end, after_end);
  join
  if (at_end !== 1'b1 || after_end !== 1'b0) begin
    tb_error($sformatf(
             "regs: irq %b in the last cycle of the clear and %b after it", at_end, after_end));
  end

  // a commit after a failed check, then after a passing one
  regs_commit_then_status(1'b0);
  regs_load_team();
  regs_commit_then_status(1'b1);
  apb.idle_max = 3;
  regs_read_all();
endtask

// A full completion queue holds finished jobs in their slots, which keeps the block busy.
task automatic regs_test_cpl_full();
  logic [31:0] entries[$];
  logic [31:0] status;
  logic [31:0] head;
  bit seen[int unsigned];
  int unsigned tag;
  longint start;

  require_pool(1);
  regs_begin(1'b1);
  regs_load_team();
  regs_write(REG_IRQ_ENABLE, 32'h1, 4'hF, 0);
  for (tag = 1; tag <= JOB_QUEUE_DEPTH; tag++) begin
    regs_submit(8'(tag), 30'($urandom), $urandom_range(3), STEP_HARD, STEP_HARD, 0);
  end
  flash.ack_flush_enable = 1'b1;
  regs_model.release_flush();

  // three more jobs as soon as the queue has room
  start = cycle;
  while (tag <= JOB_QUEUE_DEPTH + 3 && cycle - start < REGS_DRAIN_CYCLES) begin
    regs_read(REG_STATUS, status);
    if (status[STATUS_JOB_LEVEL+:5] < JOB_QUEUE_DEPTH) begin
      regs_submit(8'(tag), 30'($urandom), $urandom_range(3), STEP_HARD, STEP_HARD);
      tag++;
    end
  end

  // no pops until the queue is full and stays full
  start = cycle;
  do begin
    apb.wait_cycles(256);
    regs_read(REG_STATUS, status);
  end while (status[STATUS_CPL_LEVEL+:5] < CPL_QUEUE_DEPTH && cycle - start < REGS_DRAIN_CYCLES);
  apb.wait_cycles(20000);
  regs_read(REG_STATUS, status);
  if (status[STATUS_CPL_LEVEL+:5] != CPL_QUEUE_DEPTH || !status[STATUS_BUSY] ||
      status[STATUS_JOB_LEVEL+:5] != 0) begin
    tb_error($sformatf("regs: STATUS 0x%08h with 19 jobs done and none popped", status));
  end
  regs_check_irq();
  if (irq !== 1'b1) tb_error("regs: irq low with completions pending");

  // jobs held in their slots still lock the configuration and the matrix
  regs_write(REG_DEC_CFG, 32'h0000_0003, 4'hF, 1);
  regs_write(REG_LEARN_CFG, 32'h0, 4'b0001, 1);
  regs_write(16'(matrix_address(0)), 32'h0, 4'hF, 1);
  regs_write(REG_MATRIX_COMMIT, 32'h1, 4'hF, 1);
  regs_read(REG_CPL_HEAD, head, 0);

  // every job comes out exactly once
  regs_drain(JOB_QUEUE_DEPTH + 3, entries);
  foreach (entries[index]) begin
    if (seen.exists(entries[index][7:0])) begin
      tb_error($sformatf("regs: tag %0d popped twice", entries[index][7:0]));
    end
    seen[entries[index][7:0]] = 1'b1;
  end
  if (seen.num() != JOB_QUEUE_DEPTH + 3) tb_error($sformatf("regs: %0d tags popped", seen.num()));
  regs_check_irq();
  if (irq !== 1'b0) tb_error("regs: irq high with the completion queue empty");
  regs_read_all();
endtask

// Pops that land on the cycles around a completion push. The push follows the status beat of
// the job, so a pop is started a swept number of cycles after each status beat.
int unsigned regs_status_beats;
bit regs_counting;

task automatic regs_test_pop_push();
  logic [31:0] entries[$];
  logic [31:0] status;
  logic [31:0] head;
  int unsigned submitted;
  int unsigned seen;
  int unsigned total;
  int unsigned delay;
  longint start;

  require_pool(1);
  regs_begin(1'b0);
  regs_load_team();
  regs_status_beats = 0;
  regs_counting = 1'b1;
  fork
    while (regs_counting) begin
      @(posedge clk);
      if (m_out_tvalid === 1'b1 && m_out_tready === 1'b1 && m_out_tlast === 1'b1) begin
        regs_status_beats++;
      end
    end
  join_none

  total = 28;
  submitted = 0;
  delay = 0;
  while (submitted < JOB_QUEUE_DEPTH) begin
    regs_submit(8'(submitted + 1), 30'($urandom), $urandom_range(3), STEP_HARD, STEP_HARD, 0);
    submitted++;
  end

  start = cycle;
  seen = 0;
  regs_read(REG_CPL_HEAD, head);
  while (seen < total && cycle - start < REGS_DRAIN_CYCLES) begin
    while (regs_status_beats == seen && cycle - start < REGS_DRAIN_CYCLES) @(posedge clk);
    seen++;

    // a pop only while an entry is known to wait, so that it is always accepted
    apb.idle_max = 0;
    apb.wait_cycles(delay);
    if (head != '0) begin
      regs_write(REG_CPL_POP, 32'h1, 4'hF, 0);
      entries.push_back(head);
    end
    regs_read(REG_CPL_HEAD, head);
    apb.idle_max = 3;
    delay = (delay + 1) % 12;

    regs_read(REG_STATUS, status);
    if (submitted < total && status[STATUS_JOB_LEVEL+:5] < JOB_QUEUE_DEPTH) begin
      regs_submit(8'(submitted + 1), 30'($urandom), $urandom_range(3), STEP_HARD, STEP_HARD, 0);
      submitted++;
    end
  end
  regs_counting = 1'b0;
  if (seen < total) tb_error($sformatf("regs: %0d of %0d status beats seen", seen, total));
  if (submitted < total) tb_error($sformatf("regs: only %0d jobs submitted", submitted));
  regs_drain(submitted - entries.size(), entries);
  if (entries.size() != submitted) begin
    tb_error($sformatf("regs: %0d of %0d jobs popped", entries.size(), submitted));
  end
  regs_read_all();
endtask

// Random accesses over the whole map with the flush held, so submitted jobs stay queued.
task automatic regs_fill_matrix();
  for (int unsigned entry = 0; entry < MAX_EDGES; entry++) begin
    regs_write(16'(matrix_address(entry)), regs_random_entry(), 4'hF);
  end
endtask

function automatic logic [31:0] regs_random_entry();
  logic [31:0] word;
  word = regs_data();
  word[7:0] = 8'($urandom_range(NUM_COLS + 8));
  word[16] = ($urandom_range(5) == 0);
  return word;
endfunction

task automatic regs_test_random();
  logic [15:0] rw[$];
  logic [15:0] mapped[$];
  logic [31:0] image[$];
  logic [31:0] data;
  logic [31:0] status;
  int unsigned sizes[$];
  int unsigned operations;
  int unsigned choice;

  regs_begin(1'b1);
  regs_rw_list(rw);
  regs_mapped_list(mapped);
  regs_fill_matrix();
  operations = 1500;
  void'($value$plusargs("OPS=%d", operations));

  repeat (operations) begin
    choice = $urandom_range(99);
    if (choice < 24) begin
      regs_write(rw[$urandom_range(rw.size()-1)], regs_data(), regs_any_strobe());
    end else if (choice < 44) begin
      regs_touch(mapped[$urandom_range(mapped.size()-1)]);
    end else if (choice < 50) begin
      if ($urandom_range(1)) regs_touch(regs_unmapped_address());
      else regs_write(regs_unmapped_address(), regs_data(), regs_any_strobe());
    end else if (choice < 55) begin
      regs_write(mapped[$urandom_range(mapped.size()-1)], regs_data(), regs_any_strobe());
    end else if (choice < 58) begin
      regs_write(REG_IRQ_STATUS, regs_data(), regs_any_strobe());
    end else if (choice < 68) begin
      regs_write(16'(matrix_address($urandom_range(MAX_EDGES - 1))), regs_random_entry(),
                 ($urandom_range(7) == 0) ? regs_partial_strobe() : 4'hF);
    end else if (choice < 73) begin
      regs_touch(16'(matrix_address($urandom_range(MAX_EDGES - 1))));
    end else if (choice < 77) begin
      regs_write(REG_MATRIX_COMMIT, $urandom, regs_any_strobe());
    end else if (choice < 83) begin
      regs_write(REG_JOB_KEY, $urandom, 4'hF);
      regs_write(REG_JOB_SUBMIT, $urandom, regs_any_strobe());
    end else if (choice < 86) begin
      regs_write(REG_CPL_POP, $urandom, regs_any_strobe());
    end else if (choice < 88) begin
      regs_write(REG_STAT_CLEAR, $urandom, regs_any_strobe());
    end else if (choice < 90) begin
      // a valid matrix of random layer sizes, when the block takes it
      regs_read(REG_STATUS, status);
      if (!status[STATUS_BUSY] && !status[STATUS_MATRIX_CHECKING]) begin
        regs_valid_sizes(sizes);
        regs_build_matrix(sizes, -1, 0, image);
        regs_load(image);
        regs_commit(CHECK_NONE, image.size());
      end
    end else if (choice < 91) begin
      reset_dut($urandom_range(1, 5));
      regs_model.reset(1'b1);
      regs_fill_matrix();
    end else if (choice < 95) begin
      regs_wait_check(status);
    end else begin
      regs_write(REG_IRQ_ENABLE, 32'($urandom_range(15)), 4'hF);
      regs_check_irq();
    end
  end

  // no queued job may outlive the test
  reset_dut(2);
  regs_model.reset(1'b1);
  regs_read_all();
  flash.ack_flush_enable = 1'b1;
  regs_model.release_flush();
  regs_wait_flushed();
endtask

// DISPATCH
// TEST PROCESSES
`BS_TEST("regs_reset_values", regs_test_reset_values)
`BS_TEST("regs_rw_fields", regs_test_rw_fields)
`BS_TEST("regs_access_errors", regs_test_access_errors)
`BS_TEST("regs_matrix_load", regs_test_matrix_load)
`BS_TEST("regs_matrix_errors", regs_test_matrix_errors)
`BS_TEST("regs_dr7", regs_test_dr7)
`BS_TEST("regs_busy_errors", regs_test_busy_errors)
`BS_TEST("regs_stats_irq", regs_test_stats_irq)
`BS_TEST("regs_cpl_full", regs_test_cpl_full)
`BS_TEST("regs_pop_push", regs_test_pop_push)
`BS_TEST("regs_reset", regs_test_reset)
`BS_TEST("regs_reset_cut", regs_test_reset_cut)
`BS_TEST("regs_write_effect", regs_test_write_effect)
`BS_TEST("regs_random", regs_test_random)
