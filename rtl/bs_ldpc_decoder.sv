// Layered offset min-sum decoder, one circulant a cycle across Z lanes.
module bs_ldpc_decoder
  import bs_pkg::*;
  import bs_dec_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The decoder reads only the offset, the early-termination bit and the LLR tables.
    input  bs_pkg::cfg_t                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    bs_dec_if.decoder                    dec,
    bs_matrix_if.ram                     matrix,
    bs_slot_if.client                    plane_read,
    bs_slot_if.client                    plane_write,
    output logic [bs_pkg::NUM_STATS-1:0] stat_event
);

  // EDGE STREAM
  logic                           head_valid;
  matrix_entry_t                  head;
  logic          [    EDGE_W-1:0] head_number;
  logic                           head_pop;
  logic                           fetch_enable;
  logic                           fetch_restart;
  logic          [     COL_W-1:0] pop_column;
  logic          [     COL_W-1:0] hold_column;

  bs_dec_fetch u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .matrix     (matrix),
      .enable     (fetch_enable),
      .restart    (fetch_restart),
      .pop        (head_pop),
      .head_valid (head_valid),
      .head       (head),
      .head_number(head_number),
      .pop_column (pop_column),
      .hold_column(hold_column)
  );

  // ISSUE
  logic                           record_full;
  logic          [   LAYER_W-1:0] record_layer;
  logic                           clear_valid;
  logic          [     COL_W-1:0] clear_column;
  logic                           end_valid;
  logic                           end_tag;
  logic                           s1_valid;
  edge_front_t                    s1;
  logic          [     COL_W-1:0] s1_app_column;
  logic          [     COL_W-1:0] s1_plane_column;
  logic                           stall;

  bs_dec_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (dec.start_valid),
      .start_ready     (dec.start_ready),
      .start_slot      (dec.start_slot),
      .start_mode      (dec.start_mode),
      .start_page_type (dec.start_page_type),
      .start_use_mask  (dec.start_use_mask),
      .start_iter_limit(dec.start_iter_limit),
      .head_valid      (head_valid),
      .head            (head),
      .head_number     (head_number),
      .head_pop        (head_pop),
      .fetch_enable    (fetch_enable),
      .fetch_restart   (fetch_restart),
      .pop_column      (pop_column),
      .hold_column     (hold_column),
      .record_full     (record_full),
      .record_layer    (record_layer),
      .clear_valid     (clear_valid),
      .clear_column    (clear_column),
      .end_valid       (end_valid),
      .end_tag         (end_tag),
      .s1_valid        (s1_valid),
      .s1              (s1),
      .s1_app_column   (s1_app_column),
      .s1_plane_column (s1_plane_column),
      .stall           (stall)
  );

  // FRONT END
  logic                           app_ren;
  logic          [     COL_W-1:0] app_raddr;
  app_t          [         Z-1:0] app_rdata;
  logic                           sign_ren;
  logic          [    EDGE_W-1:0] sign_raddr;
  logic          [         Z-1:0] sign_rdata;
  logic                           record_advance;
  logic                           record_load;
  logic          [   LAYER_W-1:0] record_load_layer;
  check_t        [         Z-1:0] record_current;
  logic                           pop_start;
  logic          [EDGE_POS_W-1:0] pop_last_position;
  logic                           s7_valid;
  edge_meta_t                     s7_meta;
  logic          [    COPIES-1:0] s7_first;
  logic          [   LAYER_W-1:0] s7_layer;
  app_t          [         Z-1:0] s7_q;
  mag_t          [         Z-1:0] s7_magnitude;
  logic          [         Z-1:0] s7_erase;
  logic          [         Z-1:0] s7_hd;

  bs_dec_front u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .llr_tables       (cfg.llr_tables),
      .offset           (cfg.offset),
      .s1_valid         (s1_valid),
      .s1               (s1),
      .s1_app_column    (s1_app_column),
      .s1_plane_column  (s1_plane_column),
      .app_ren          (app_ren),
      .app_raddr        (app_raddr),
      .app_rdata        (app_rdata),
      .sign_ren         (sign_ren),
      .sign_raddr       (sign_raddr),
      .sign_rdata       (sign_rdata),
      .plane_read       (plane_read),
      .record_advance   (record_advance),
      .record_load      (record_load),
      .record_load_layer(record_load_layer),
      .record_current       (record_current),
      .pop_start        (pop_start),
      .pop_last_position(pop_last_position),
      .s7_valid         (s7_valid),
      .s7_meta          (s7_meta),
      .s7_first         (s7_first),
      .s7_layer         (s7_layer),
      .s7_q             (s7_q),
      .s7_magnitude     (s7_magnitude),
      .s7_erase         (s7_erase),
      .s7_hd            (s7_hd)
  );

  // CHECK NODE
  check_t        [         Z-1:0] active;
  logic          [   LAYER_W-1:0] active_layer;
  logic                           active_loaded;
  logic          [         Z-1:0] s7_q_sign;

  always_comb begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      s7_q_sign[lane] = s7_q[lane][APP_W-1];
    end
  end

  bs_dec_check_node u_check_node (
      .clk          (clk),
      .rst_n        (rst_n),
      .s7_valid     (s7_valid),
      .s7_position  (s7_meta.position),
      .s7_first     (s7_first),
      .s7_last      (s7_meta.last),
      .s7_layer     (s7_layer),
      .s7_magnitude (s7_magnitude),
      .s7_erase     (s7_erase),
      .s7_q_sign    (s7_q_sign),
      .active       (active),
      .active_layer (active_layer),
      .active_loaded(active_loaded)
  );

  // RECORDS
  bs_dec_record u_record (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (record_advance),
      .load         (record_load),
      .load_layer   (record_load_layer),
      .record_current   (record_current),
      .full         (record_full),
      .full_layer   (record_layer),
      .active       (active),
      .active_layer (active_layer),
      .active_loaded(active_loaded)
  );

  // Q FIFO
  q_word_t                        push_word;
  logic                           be0_valid;
  q_word_t                        be0_word;

  always_comb begin
    push_word.meta = s7_meta;
    for (int unsigned lane = 0; lane < Z; lane++) begin
      push_word.lanes[lane].hd = s7_hd[lane];
      push_word.lanes[lane].q  = s7_q[lane];
    end
  end

  bs_dec_qfifo u_qfifo (
      .clk              (clk),
      .rst_n            (rst_n),
      .push             (s7_valid),
      .push_word        (push_word),
      .pop_start        (pop_start),
      .pop_last_position(pop_last_position),
      .be0_valid        (be0_valid),
      .be0_word         (be0_word)
  );

  // WRITE-BACK
  logic                           sign_wen;
  logic          [    EDGE_W-1:0] sign_waddr;
  logic          [         Z-1:0] sign_wdata;
  logic                           app_wen;
  logic          [     COL_W-1:0] app_waddr;
  app_t          [         Z-1:0] app_wdata;
  logic                           x_allowed;
  logic                           b4_valid;
  logic                           b4_last;
  pass_info_t                     b4_pass;
  logic                           flip_edge;
  logic                           parity_nonzero;

  bs_dec_back u_back (
      .clk           (clk),
      .rst_n         (rst_n),
      .offset        (cfg.offset),
      .be0_valid     (be0_valid),
      .be0_word      (be0_word),
      .active        (active),
      .sign_wen      (sign_wen),
      .sign_waddr    (sign_waddr),
      .sign_wdata    (sign_wdata),
      .clear_valid   (clear_valid),
      .clear_column  (clear_column),
      .app_wen       (app_wen),
      .app_waddr     (app_waddr),
      .app_wdata     (app_wdata),
      .x_allowed     (x_allowed),
      .plane_write   (plane_write),
      .b4_valid      (b4_valid),
      .b4_last       (b4_last),
      .b4_pass       (b4_pass),
      .flip_edge     (flip_edge),
      .parity_nonzero(parity_nonzero)
  );

  // TERMINATION
  logic [NUM_STATS-1:0] term_stat;

  bs_dec_term u_term (
      .clk            (clk),
      .rst_n          (rst_n),
      .early_term     (cfg.early_term),
      .b4_valid       (b4_valid),
      .b4_last        (b4_last),
      .b4_pass        (b4_pass),
      .flip_edge      (flip_edge),
      .parity_nonzero (parity_nonzero),
      .x_allowed      (x_allowed),
      .end_valid      (end_valid),
      .end_tag        (end_tag),
      .done_valid     (dec.done_valid),
      .done_slot      (dec.done_slot),
      .done_success   (dec.done_success),
      .done_iterations(dec.done_iterations),
      .stat_event     (term_stat)
  );

  // APP AND SIGN RAMS
  bs_ram_1r1w #(
      .WIDTH(Z * APP_W),
      .DEPTH(NUM_COLS)
  ) u_app (
      .clk  (clk),
      .wen  (app_wen),
      .waddr(app_waddr),
      .wdata(app_wdata),
      .ren  (app_ren),
      .raddr(app_raddr),
      .rdata(app_rdata)
  );

  bs_ram_1r1w #(
      .WIDTH(Z),
      .DEPTH(MAX_EDGES)
  ) u_sign (
      .clk  (clk),
      .wen  (sign_wen),
      .waddr(sign_waddr),
      .wdata(sign_wdata),
      .ren  (sign_ren),
      .raddr(sign_raddr),
      .rdata(sign_rdata)
  );

  // STATISTICS
  logic [NUM_STATS-1:0] issue_stat;

  always_comb begin
    issue_stat                    = '0;
    issue_stat[STAT_STALL_CYCLES] = stall;
  end

  assign stat_event = issue_stat | term_stat;

endmodule
