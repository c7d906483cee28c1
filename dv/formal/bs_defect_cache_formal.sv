// Formal harness of the defect-map cache's lines and miss registers at a reduced geometry.
module bs_defect_cache_formal
  import bs_pkg::*;
  import bs_defect_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input cfg_t                            cfg,
    input logic                            lookup_valid,
    input key_t                            lookup_key,
    input logic                            lookup_prefetch,
    input tid_t                            lookup_tid,
    input logic [NUM_SLOTS-1:0]            slot_live,
    input logic [NUM_SLOTS-1:0][GEN_W-1:0] slot_gen,
    input logic                            arready,
    input logic                            rvalid,
    input logic [AXI_ID_W-1:0]             rid,
    input logic [AXI_DATA_W-1:0]           rdata,
    input logic [1:0]                      rresp,
    input logic                            awready,
    input logic                            wready
);

  localparam int unsigned NUM_LINES = CACHE_WAYS * CACHE_SETS;
  localparam int unsigned NUM_IDS = 2 ** AXI_ID_W;
  localparam logic [1:0] LINE_FILLING = 2'd1;
  localparam logic [1:0] LINE_VALID = 2'd2;

  // DESIGN
  // The learner port stays idle, so no write-back runs.
  bs_defect_if lookup ();
  bs_learn_if learn ();
  bs_slot_if mask_port ();
  bs_axi_if axi ();

  logic [NUM_STATS-1:0] stat_event;
  logic                 rlast;

  assign lookup.lookup_valid    = lookup_valid;
  assign lookup.lookup_key      = lookup_key;
  assign lookup.lookup_prefetch = lookup_prefetch;
  assign lookup.lookup_tid      = lookup_tid;
  assign lookup.slot_live       = slot_live;
  assign lookup.slot_gen        = slot_gen;
  assign learn.lookup_valid     = 1'b0;
  assign learn.lookup_key       = '0;
  assign learn.commit_valid     = 1'b0;
  assign learn.commit_data      = '0;
  assign learn.commit_last      = 1'b0;
  assign learn.abandon          = 1'b0;
  assign mask_port.rdata        = '0;
  assign axi.arready            = arready;
  assign axi.rvalid             = rvalid;
  assign axi.rid                = rid;
  assign axi.rdata              = rdata;
  assign axi.rresp              = rresp;
  assign axi.rlast              = rlast;
  assign axi.awready            = awready;
  assign axi.wready             = wready;
  assign axi.bvalid             = 1'b0;
  assign axi.bid                = '0;
  assign axi.bresp              = '0;

  bs_defect_cache u_cache (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .lookup    (lookup),
      .learn     (learn),
      .mask_port (mask_port),
      .axi       (axi),
      .stat_event(stat_event)
  );

  // RESET
  logic started_q = 1'b0;
  logic out_of_reset_q;
  logic checking;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    out_of_reset_q <= rst_n;
  end

  assign checking = rst_n && out_of_reset_q;

  // DRAM READS
  // The same in-flight view as the checker's read_id_free, with a beat count per ID so that the
  // slave ends every burst on its seventeenth beat.
  logic [  NUM_IDS-1:0] read_in_flight_q;
  logic [BEAT_INDEX_W-1:0] read_beats_q[NUM_IDS];

  assign rlast = read_beats_q[rid] == BEAT_INDEX_W'(ENTRY_BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_in_flight_q <= '0;
      for (int index = 0; index < NUM_IDS; index++) begin
        read_beats_q[index] <= '0;
      end
    end else begin
      if (rvalid && axi.rready) begin
        read_beats_q[rid] <= rlast ? '0 : read_beats_q[rid] + 1'b1;
        if (rlast) begin
          read_in_flight_q[rid] <= 1'b0;
        end
      end
      if (axi.arvalid && arready) begin
        read_in_flight_q[axi.arid] <= 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // The configuration is locked while jobs run. The scheduler holds a lookup until it is taken
  // (lookup_held) and names slots in range. The slave answers only reads in flight and holds a
  // beat that waits. Live bits and generations are free.
  cfg_t                                                    cfg_q;
  logic                                                    lookup_wait_q;
  logic [$bits({lookup_key, lookup_prefetch, lookup_tid})-1:0] lookup_q;
  logic                                                    r_wait_q;
  logic [AXI_ID_W+AXI_DATA_W+1:0]                          r_beat_q;

  always_ff @(posedge clk) begin
    cfg_q <= cfg;
    lookup_wait_q <= rst_n && lookup_valid && !lookup.lookup_ready;
    lookup_q <= {lookup_key, lookup_prefetch, lookup_tid};
    r_wait_q <= rst_n && rvalid && !axi.rready;
    r_beat_q <= {rid, rdata, rresp};
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (cfg == cfg_q);
    end
    assume (32'(lookup_tid.slot) < NUM_SLOTS);
    if (rst_n) begin
      assume (!lookup_wait_q || (lookup_valid && {lookup_key, lookup_prefetch, lookup_tid} == lookup_q));
      assume (!rvalid || read_in_flight_q[rid]);
      assume (!r_wait_q || (rvalid && {rid, rdata, rresp} == r_beat_q));
    end
  end

  // PROPERTIES
  // Mirrors mshr_unique and line_unique of bs_defect_cache_checker. A fill takes eighteen cycles or
  // more, so read_id_free and line_not_in_flight could not fail within the bound and are left out.
  logic [NUM_LINES-1:0] line_valid;
  logic [NUM_LINES-1:0] line_filling;

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      line_valid[line] = u_cache.u_tags.line_state_view[line] == LINE_VALID;
      line_filling[line] = u_cache.u_tags.line_state_view[line] == LINE_FILLING;
    end
  end

  always_comb begin
    if (checking) begin
      for (int first = 0; first < NUM_MSHRS; first++) begin
        for (int second = first + 1; second < NUM_MSHRS; second++) begin
          // mshr_unique
          assert (!(u_cache.u_tags.mshr_valid_q[first] && u_cache.u_tags.mshr_valid_q[second]) ||
                  u_cache.u_tags.mshr_addr_view[first] != u_cache.u_tags.mshr_addr_view[second]);
        end
      end
      for (int line = 0; line < NUM_LINES; line++) begin
        for (int other = line + 1; other < NUM_LINES; other++) begin
          if ((line >> WAY_W) == (other >> WAY_W)) begin
            // line_unique
            assert (!((line_valid[line] || line_filling[line]) &&
                      (line_valid[other] || line_filling[other])) ||
                    u_cache.u_tags.line_tag_view[line] != u_cache.u_tags.line_tag_view[other]);
          end
        end
      end
    end
  end

endmodule
