// Defect-map cache with its DRAM master, entry checks, mask expander and learner entry port.
module bs_defect_cache
  import bs_pkg::*;
  import bs_defect_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  cfg_t                 cfg,
    bs_defect_if.cache           lookup,
    bs_learn_if.cache            learn,
    bs_slot_if.client            mask_port,
    bs_axi_if.master             axi,
    output logic [NUM_STATS-1:0] stat_event
);

  localparam int unsigned NUM_LINES = CACHE_WAYS * CACHE_SETS;
  localparam int unsigned RAM_DEPTH = NUM_LINES * ENTRY_BEATS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam logic [1:0] SOURCE_SCHED = 2'd0;
  localparam logic [1:0] SOURCE_PREFETCH = 2'd1;
  localparam logic [1:0] SOURCE_LEARN = 2'd2;
  localparam logic [1:0] SOURCE_LEARN_AGAIN = 2'd3;

  // ADDRESS STAGE
  // The learner goes first. The table address is formed on the way to the tag stage.
  logic              address_valid_q;
  logic        [1:0] address_source_q;
  key_t              address_key_q;
  tid_t              address_tid_q;
  logic              address_room;
  logic              tag_empty;
  logic              tag_ready;
  logic              take_learn;
  logic              take_sched;
  entry_addr_t       table_addr;

  assign address_room = !address_valid_q || tag_empty;
  assign learn.lookup_ready = rst_n && address_room;
  assign lookup.lookup_ready = rst_n && address_room && !learn.lookup_valid;
  assign take_learn = learn.lookup_valid && learn.lookup_ready;
  assign take_sched = lookup.lookup_valid && lookup.lookup_ready;

  // A scheduler lookup whose slot is no longer live is dropped here too. The stages judge on the
  // live bits of the cycle before, because the bits arrive late. The expander still judges its
  // writes and its result on the bits of the same cycle.
  logic [NUM_SLOTS-1:0]            slot_live_q;
  logic [NUM_SLOTS-1:0][GEN_W-1:0] slot_gen_q;
  logic                            address_stale;
  logic                            address_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_live_q <= '0;
    end else begin
      slot_live_q <= lookup.slot_live;
    end
  end

  always_ff @(posedge clk) begin
    slot_gen_q <= lookup.slot_gen;
  end

  always_comb begin
    address_live = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (address_tid_q.slot == SLOT_W'(slot)) begin
        address_live = slot_live_q[slot] && slot_gen_q[slot] == address_tid_q.gen;
      end
    end
  end

  assign address_stale = address_source_q == SOURCE_SCHED && !address_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_valid_q <= 1'b0;
    end else if (take_learn || take_sched) begin
      address_valid_q <= 1'b1;
    end else if (tag_ready || address_stale) begin
      address_valid_q <= 1'b0;
    end
  end

  // The masked hash is registered with the key, so only the base add is left for the next stage.
  // With a zero base the address function gives the index alone.
  key_t              taken_key;
  logic [HASH_W-1:0] address_index_q;

  assign taken_key = take_learn ? learn.lookup_key : lookup.lookup_key;

  always_ff @(posedge clk) begin
    if (take_learn || take_sched) begin
      address_key_q   <= taken_key;
      address_index_q <= HASH_W'(entry_addr('0, cfg.defect_size_log2, taken_key));
    end
    if (take_learn) begin
      address_source_q <= learn.lookup_again ? SOURCE_LEARN_AGAIN : SOURCE_LEARN;
      address_tid_q <= '0;
    end else if (take_sched) begin
      address_source_q <= lookup.lookup_prefetch ? SOURCE_PREFETCH : SOURCE_SCHED;
      address_tid_q <= lookup.lookup_tid;
    end
  end

  // The base is a locked register, so local copies a cycle late are safe and keep the add short.
  // The sum feeds the tag stage's compares in the same cycle, so the upper half of the index is
  // added both with and without the carry of the lower half, and the base above the index is
  // kept both with and without a carry.
  localparam int unsigned LOW_W = HASH_W / 2;
  localparam int unsigned HIGH_W = HASH_W - LOW_W;
  localparam int unsigned ADDR_W = $bits(entry_addr_t);
  localparam int unsigned TOP_W = ADDR_W - HASH_W;

  entry_addr_t              table_base_q;
  logic        [ TOP_W-1:0] table_top_carry_q;
  logic        [   LOW_W:0] low_sum;
  logic        [  HIGH_W:0] high_sum;
  logic        [  HIGH_W:0] high_sum_carry;
  logic        [  HIGH_W:0] high_pick;
  logic        [ TOP_W-1:0] top_pick;

  always_ff @(posedge clk) begin
    table_base_q <= entry_addr_t'(cfg.defect_base >> ENTRY_STRIDE_LOG2);
    table_top_carry_q <= TOP_W'(cfg.defect_base >> (ENTRY_STRIDE_LOG2 + HASH_W)) + 1'b1;
  end

  assign low_sum = {1'b0, table_base_q[LOW_W-1:0]} + {1'b0, address_index_q[LOW_W-1:0]};
  assign high_sum = {1'b0, table_base_q[HASH_W-1:LOW_W]} + {1'b0, address_index_q[HASH_W-1:LOW_W]};
  assign high_sum_carry = {1'b0, table_base_q[HASH_W-1:LOW_W]} +
      {1'b0, address_index_q[HASH_W-1:LOW_W]} + 1'b1;
  assign high_pick = low_sum[LOW_W] ? high_sum_carry : high_sum;
  assign top_pick = high_pick[HIGH_W] ? table_top_carry_q : table_base_q[ADDR_W-1:HASH_W];
  assign table_addr = {top_pick, high_pick[HIGH_W-1:0], low_sum[LOW_W-1:0]};

  // TAG STAGE
  logic                     alloc_valid;
  logic        [MSHR_W-1:0] alloc_mshr;
  entry_addr_t              alloc_addr;
  logic        [LINE_W-1:0] alloc_line;
  logic                     fill_done;
  logic        [MSHR_W-1:0] fill_done_mshr;
  logic                     fill_done_bad;
  logic                     fill_done_corrupt;
  logic        [LINE_W-1:0] fill_done_line;
  logic                     expander_idle;
  logic                     expander_pin;
  logic        [LINE_W-1:0] expander_pin_line;
  logic                     expander_start;
  logic                     expander_bad;
  logic        [LINE_W-1:0] expander_line;
  key_t                     expander_key;
  tid_t                     expander_tid;
  logic                     answer_idle;
  logic                     answer_pin;
  logic        [LINE_W-1:0] answer_pin_line;
  logic                     answer_start;
  logic                     answer_bad;
  logic                     answer_corrupt;
  logic        [LINE_W-1:0] answer_line;
  key_t                     answer_key;
  logic                     commit_start;
  logic                     commit_busy;
  logic                     response_error;
  logic                     refill_room;
  logic                     hold;
  logic        [LINE_W-1:0] hold_line;
  entry_addr_t              hold_addr;
  logic                     hold_owned;
  logic                     count_hit;
  logic                     count_miss;

  bs_defect_tags u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (address_valid_q && !address_stale),
      .in_ready         (tag_ready),
      .in_empty         (tag_empty),
      .in_source        (address_source_q),
      .in_key           (address_key_q),
      .in_tid           (address_tid_q),
      .in_addr          (table_addr),
      .slot_live        (slot_live_q),
      .slot_gen         (slot_gen_q),
      .alloc_valid      (alloc_valid),
      .alloc_mshr       (alloc_mshr),
      .alloc_addr       (alloc_addr),
      .alloc_line       (alloc_line),
      .fill_done        (fill_done),
      .fill_done_mshr   (fill_done_mshr),
      .fill_done_bad    (fill_done_bad),
      .fill_done_corrupt(fill_done_corrupt),
      .fill_done_line   (fill_done_line),
      .expander_idle    (expander_idle),
      .expander_pin     (expander_pin),
      .expander_pin_line(expander_pin_line),
      .expander_start   (expander_start),
      .expander_bad     (expander_bad),
      .expander_line    (expander_line),
      .expander_key     (expander_key),
      .expander_tid     (expander_tid),
      .answer_idle      (answer_idle),
      .answer_pin       (answer_pin),
      .answer_pin_line  (answer_pin_line),
      .answer_start     (answer_start),
      .answer_bad       (answer_bad),
      .answer_corrupt   (answer_corrupt),
      .answer_line      (answer_line),
      .answer_key       (answer_key),
      .abandon          (learn.abandon),
      .commit_start     (commit_start),
      .commit_busy      (commit_busy),
      .commit_done      (learn.commit_done),
      .commit_error     (learn.commit_error),
      .response_error   (response_error),
      .refill_room      (refill_room),
      .hold             (hold),
      .hold_line        (hold_line),
      .hold_addr        (hold_addr),
      .hold_owned       (hold_owned),
      .count_hit        (count_hit),
      .count_miss       (count_miss)
  );

  // LINE RAM
  logic                  ram_write;
  logic [RAM_ADDR_W-1:0] ram_write_addr;
  logic [AXI_DATA_W-1:0] ram_write_data;
  logic                  ram_read;
  logic [RAM_ADDR_W-1:0] ram_read_addr;
  logic [AXI_DATA_W-1:0] ram_read_data;

  bs_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RAM_DEPTH)
  ) u_lines (
      .clk  (clk),
      .wen  (ram_write),
      .waddr(ram_write_addr),
      .wdata(ram_write_data),
      .ren  (ram_read),
      .raddr(ram_read_addr),
      .rdata(ram_read_data)
  );

  // WRITE PORT
  // Fill beats win, the commit offers its beat only when the fill leaves the port free. The write
  // is registered, because its address fans out to every macro of the line RAM. Address and data
  // load in every cycle, which keeps the commit's late handshake off their enables.
  logic                  fill_write;
  logic [RAM_ADDR_W-1:0] fill_write_addr;
  logic [AXI_DATA_W-1:0] fill_write_data;
  logic                  commit_write;
  logic [RAM_ADDR_W-1:0] commit_write_addr;
  logic [AXI_DATA_W-1:0] commit_write_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_write <= 1'b0;
    end else begin
      ram_write <= fill_write || commit_write;
    end
  end

  always_ff @(posedge clk) begin
    ram_write_addr <= fill_write ? fill_write_addr : commit_write_addr;
    ram_write_data <= fill_write ? fill_write_data : commit_write_data;
  end

  // READ PORT
  // Three readers share the port. The granted address is registered before the RAM, and the data
  // returns registered to the reader that asked, three cycles after the grant.
  localparam int unsigned READER_ANSWER = 0;
  localparam int unsigned READER_EXPANDER = 1;
  localparam int unsigned READER_WRITEBACK = 2;
  localparam int unsigned NUM_READERS = 3;

  logic [NUM_READERS-1:0]                 read_request;
  logic [NUM_READERS-1:0][RAM_ADDR_W-1:0] read_addr;
  logic [NUM_READERS-1:0]                 read_grant;
  logic [ RAM_ADDR_W-1:0]                 grant_addr;
  logic [NUM_READERS-1:0]                 read_granted_q;
  logic [NUM_READERS-1:0]                 read_issued_q;
  logic [NUM_READERS-1:0]                 read_valid_q;
  logic [ AXI_DATA_W-1:0]                 read_data_q;

  always_comb begin
    read_grant = '0;
    grant_addr = read_addr[READER_WRITEBACK];
    for (int reader = NUM_READERS - 1; reader >= 0; reader--) begin
      if (read_request[reader]) begin
        read_grant = NUM_READERS'(1) << reader;
        grant_addr = read_addr[reader];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_granted_q <= '0;
      read_issued_q  <= '0;
      read_valid_q   <= '0;
    end else begin
      read_granted_q <= read_grant;
      read_issued_q  <= read_granted_q;
      read_valid_q   <= read_issued_q;
    end
  end

  always_ff @(posedge clk) begin
    if (|read_grant) begin
      ram_read_addr <= grant_addr;
    end
    if (|read_issued_q) begin
      read_data_q <= ram_read_data;
    end
  end

  assign ram_read = |read_granted_q;

  // FILL
  bs_defect_fill #(
      .RAM_ADDR_W(RAM_ADDR_W)
  ) u_fill (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_mshr (alloc_mshr),
      .alloc_addr (alloc_addr),
      .alloc_line (alloc_line),
      .arvalid    (axi.arvalid),
      .arready    (axi.arready),
      .arid       (axi.arid),
      .araddr     (axi.araddr),
      .rvalid     (axi.rvalid),
      .rready     (axi.rready),
      .rid        (axi.rid),
      .rdata      (axi.rdata),
      .rresp      (axi.rresp),
      .rlast      (axi.rlast),
      .ram_write  (fill_write),
      .ram_addr   (fill_write_addr),
      .ram_data   (fill_write_data),
      .done       (fill_done),
      .done_mshr  (fill_done_mshr),
      .done_bad   (fill_done_bad),
      .done_corrupt(fill_done_corrupt),
      .done_line  (fill_done_line)
  );

  assign axi.arlen = 8'(ENTRY_BEATS - 1);
  assign axi.arsize = AXI_SIZE_16;
  assign axi.arburst = AXI_BURST_INCR;
  assign axi.arcache = AXI_CACHE_MODIFIABLE;
  assign axi.arprot = '0;

  // MASK EXPANDER
  logic [Z-1:0] mask_word;

  bs_mask_expander #(
      .RAM_ADDR_W(RAM_ADDR_W)
  ) u_expander (
      .clk              (clk),
      .rst_n            (rst_n),
      .promote_threshold(cfg.promote_threshold),
      .start            (expander_start),
      .start_bad        (expander_bad),
      .start_line       (expander_line),
      .start_key        (expander_key),
      .start_tid        (expander_tid),
      .idle             (expander_idle),
      .pin_valid        (expander_pin),
      .pin_line         (expander_pin_line),
      .read_request     (read_request[READER_EXPANDER]),
      .read_addr        (read_addr[READER_EXPANDER]),
      .read_grant       (read_grant[READER_EXPANDER]),
      .read_valid       (read_valid_q[READER_EXPANDER]),
      .read_data        (read_data_q),
      .slot_live        (lookup.slot_live),
      .slot_gen         (lookup.slot_gen),
      .mask_en          (mask_port.en),
      .mask_slot        (mask_port.slot),
      .mask_addr        (mask_port.addr),
      .mask_word        (mask_word),
      .result_valid     (lookup.result_valid),
      .result_tid       (lookup.result_tid),
      .result_outcome   (lookup.result_outcome)
  );

  assign mask_port.we = 1'b1;
  assign mask_port.planes = NUM_PLANES'(1) << PLANE_M;

  always_comb begin
    mask_port.wdata = '0;
    mask_port.wdata[PLANE_M] = mask_word;
  end

  // ANSWER STREAM
  bs_defect_answer #(
      .RAM_ADDR_W(RAM_ADDR_W)
  ) u_answer (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (answer_start),
      .start_bad     (answer_bad),
      .start_corrupt (answer_corrupt),
      .start_line    (answer_line),
      .start_key     (answer_key),
      .idle          (answer_idle),
      .pin_valid     (answer_pin),
      .pin_line      (answer_pin_line),
      .read_request  (read_request[READER_ANSWER]),
      .read_addr     (read_addr[READER_ANSWER]),
      .read_grant    (read_grant[READER_ANSWER]),
      .read_valid    (read_valid_q[READER_ANSWER]),
      .read_data     (read_data_q),
      .answer_valid  (learn.answer_valid),
      .answer_outcome(learn.answer_outcome),
      .beat_valid    (learn.beat_valid),
      .beat_index    (learn.beat_index),
      .beat_data     (learn.beat_data)
  );

  // COMMIT AND WRITE-BACK
  logic readers_on_line;

  // An owner whose transaction on the line has ended and that is not served yet counts as a reader.
  assign readers_on_line = hold_owned || (expander_pin && expander_pin_line == hold_line) ||
      (answer_pin && answer_pin_line == hold_line);

  bs_defect_writeback #(
      .RAM_ADDR_W(RAM_ADDR_W)
  ) u_writeback (
      .clk            (clk),
      .rst_n          (rst_n),
      .hold           (hold),
      .hold_line      (hold_line),
      .hold_addr      (hold_addr),
      .readers_on_line(readers_on_line),
      .fill_writing   (fill_write),
      .refill_room    (refill_room),
      .commit_valid   (learn.commit_valid),
      .commit_ready   (learn.commit_ready),
      .commit_data    (learn.commit_data),
      .commit_last    (learn.commit_last),
      .commit_start   (commit_start),
      .commit_busy    (commit_busy),
      .commit_done    (learn.commit_done),
      .commit_error   (learn.commit_error),
      .response_error (response_error),
      .ram_write      (commit_write),
      .ram_write_addr (commit_write_addr),
      .ram_write_data (commit_write_data),
      .read_request   (read_request[READER_WRITEBACK]),
      .read_addr      (read_addr[READER_WRITEBACK]),
      .read_grant     (read_grant[READER_WRITEBACK]),
      .read_valid     (read_valid_q[READER_WRITEBACK]),
      .read_data      (read_data_q),
      .awvalid        (axi.awvalid),
      .awready        (axi.awready),
      .awaddr         (axi.awaddr),
      .wvalid         (axi.wvalid),
      .wready         (axi.wready),
      .wdata          (axi.wdata),
      .wlast          (axi.wlast),
      .bvalid         (axi.bvalid),
      .bready         (axi.bready),
      .bid            (axi.bid),
      .bresp          (axi.bresp)
  );

  assign axi.awid = '0;
  assign axi.awlen = 8'(ENTRY_BEATS - 1);
  assign axi.awsize = AXI_SIZE_16;
  assign axi.awburst = AXI_BURST_INCR;
  assign axi.awcache = AXI_CACHE_MODIFIABLE;
  assign axi.awprot = '0;
  assign axi.wstrb = '1;

  // STATISTICS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_event <= '0;
    end else begin
      stat_event <= '0;
      stat_event[STAT_DEFECT_BAD] <= fill_done && fill_done_bad;
      stat_event[STAT_DEFECT_HITS] <= count_hit;
      stat_event[STAT_DEFECT_MISSES] <= count_miss;
    end
  end

  // UNUSED CONFIGURATION FIELDS
  logic unused_cfg;

  assign unused_cfg = ^cfg;

endmodule
