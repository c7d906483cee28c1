// Decoder write-back from Q and the final record to the APP, sign and X writes.
module bs_dec_back
  import bs_pkg::*;
  import bs_dec_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic        [OFFSET_W-1:0] offset,
    input  logic                       be0_valid,
    input  q_word_t                    be0_word,
    input  check_t      [       Z-1:0] active,
    // SIGN WRITE
    output logic                       sign_wen,
    output logic        [  EDGE_W-1:0] sign_waddr,
    output logic        [       Z-1:0] sign_wdata,
    // SCOREBOARD
    output logic                       clear_valid,
    output logic        [   COL_W-1:0] clear_column,
    // APP AND X WRITES
    output logic                       app_wen,
    output logic        [   COL_W-1:0] app_waddr,
    output app_t        [       Z-1:0] app_wdata,
    input  logic                       x_allowed,
    bs_slot_if.client                  plane_write,
    // TO TERMINATION
    output logic                       b4_valid,
    output logic                       b4_last,
    output pass_info_t                 b4_pass,
    output logic                       flip_edge,
    output logic                       parity_nonzero
);

  localparam int unsigned SUM_W = APP_W + 1;

  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic [COL_W-1:0] column;
    logic             last;
    pass_info_t       pass;
  } write_stage_t;

  logic                 b1_valid;
  logic                 b2_valid;
  logic                 b3_valid;
  edge_meta_t           b1_meta;
  write_stage_t         b2_meta;
  write_stage_t         b3_meta;
  write_stage_t         b4_meta;
  app_t       [Z-1:0]   b1_q;
  logic       [Z-1:0]   b1_read_hd;
  mag_t       [Z-1:0]   b1_magnitude;
  logic       [Z-1:0]   b1_sign;
  app_t       [Z-1:0]   b2_app;
  logic       [Z-1:0]   b2_app_hd;
  logic       [Z-1:0]   b2_read_hd;
  logic       [Z-1:0]   parity_q;

  // STAGE VALID BITS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b1_valid <= 1'b0;
      b2_valid <= 1'b0;
      b3_valid <= 1'b0;
      b4_valid <= 1'b0;
    end else begin
      b1_valid <= be0_valid;
      b2_valid <= b1_valid;
      b3_valid <= b2_valid;
      b4_valid <= b3_valid;
    end
  end

  // The X write address has its own copy of the column, which keeps the fan-out of b4_meta to the
  // APP RAM. It is kept so that synthesis does not merge it back.
  (* keep *) logic [COL_W-1:0] b4_plane_column;

  always_ff @(posedge clk) begin
    b1_meta <= be0_word.meta;
    b2_meta.column <= b1_meta.column;
    b2_meta.last   <= b1_meta.last;
    b2_meta.pass   <= b1_meta.pass;
    b3_meta.column <= b2_meta.column;
    b3_meta.last   <= b2_meta.last;
    b3_meta.pass   <= b2_meta.pass;
    b4_meta <= b3_meta;
    b4_plane_column <= b3_meta.column;
  end

  // BE0 NEW MESSAGE
  mag_t [Z-1:0] chosen;
  mag_t [Z-1:0] magnitude;
  logic [Z-1:0] sign;

  always_comb begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      chosen[lane] = (be0_word.meta.position == active[lane].record.idx) ?
          active[lane].record.min2 : active[lane].record.min1;
      if (OFFSET_W'(chosen[lane]) > offset) begin
        magnitude[lane] = mag_t'(OFFSET_W'(chosen[lane]) - offset);
      end else begin
        magnitude[lane] = mag_t'(chosen[lane] != '0);
      end
      sign[lane] = active[lane].sign ^ be0_word.lanes[lane].q[APP_W-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      b1_q[lane]       <= be0_word.lanes[lane].q;
      b1_read_hd[lane] <= be0_word.lanes[lane].hd;
    end
    b1_magnitude <= magnitude;
    b1_sign      <= sign;
  end

  // BE1 NEW APP VALUE
  sum_t [Z-1:0] sum;
  app_t [Z-1:0] app_new;

  always_comb begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      sum[lane] = SUM_W'($signed(b1_q[lane])) +
          SUM_W'($signed({1'b0, b1_magnitude[lane]} ^ {(MAG_W + 1) {b1_sign[lane]}})) +
          SUM_W'(b1_sign[lane]);
      if ($signed(sum[lane]) > $signed(SUM_W'(APP_MAX))) begin
        app_new[lane] = app_t'(APP_MAX);
      end else if ($signed(sum[lane]) < -$signed(SUM_W'(APP_MAX))) begin
        app_new[lane] = -app_t'(APP_MAX);
      end else begin
        app_new[lane] = app_t'(sum[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    b2_app     <= app_new;
    b2_read_hd <= b1_read_hd;
  end

  assign sign_wen   = rst_n && b1_valid;
  assign sign_waddr = b1_meta.number;
  assign sign_wdata = b1_sign;

  // LAYER PARITY
  // The parity of the hard decisions read is kept per row over the pass, from the copies that
  // travel with Q.
  always_ff @(posedge clk) begin
    if (b1_valid) begin
      parity_q <= ((b1_meta.position == '0) ? '0 : parity_q) ^ b1_read_hd;
    end
  end

  // BE2 AND BE3 INVERSE SHIFT
  bs_dec_rotate #(
      .WIDTH  (APP_W),
      .LANES  (Z),
      .INVERSE(1'b1)
  ) u_rotate (
      .clk         (clk),
      .in_data     (b2_app),
      .amount_ahead(b1_meta.shift[ROTATE_W-1:0]),
      .out_data    (app_wdata)
  );

  // FLIP AND PARITY REDUCTION
  logic [Z-1:0] flips;
  logic [OR_GROUPS-1:0] flip_groups_q;
  logic [OR_GROUPS-1:0] parity_groups_q;

  always_comb begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      b2_app_hd[lane] = b2_app[lane][APP_W-1];
    end
  end

  assign flips = b2_app_hd ^ b2_read_hd;

  always_ff @(posedge clk) begin
    for (int unsigned group = 0; group < OR_GROUPS; group++) begin
      flip_groups_q[group]   <= |flips[group*OR_GROUP+:OR_GROUP];
      parity_groups_q[group] <= |parity_q[group*OR_GROUP+:OR_GROUP];
    end
  end

  always_ff @(posedge clk) begin
    flip_edge      <= |flip_groups_q;
    parity_nonzero <= |parity_groups_q;
  end

  // The mark is dropped a cycle before the APP write, because a read issued in the write cycle
  // reaches the RAM one cycle later.
  assign clear_valid  = b3_valid;
  assign clear_column = b3_meta.column;

  // BE4 WRITES
  logic [Z-1:0] decision;

  always_comb begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      decision[lane] = app_wdata[lane][APP_W-1];
    end
  end

  assign b4_last   = b4_meta.last;
  assign b4_pass   = b4_meta.pass;
  assign app_wen   = rst_n && b4_valid;
  assign app_waddr = b4_meta.column;

  always_comb begin
    plane_write.wdata          = '0;
    plane_write.wdata[PLANE_X] = decision;
    plane_write.planes         = '0;
    plane_write.planes[PLANE_X] = 1'b1;
  end

  assign plane_write.en   = rst_n && b4_valid && x_allowed;
  assign plane_write.we   = 1'b1;
  assign plane_write.slot = b4_meta.pass.slot;
  assign plane_write.addr = b4_plane_column;

endmodule
