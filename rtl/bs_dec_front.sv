// Decoder front end from the APP and plane reads to Q and its magnitude.
module bs_dec_front
  import bs_pkg::*;
  import bs_dec_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  llr_tables_t                llr_tables,
    input  logic        [OFFSET_W-1:0] offset,
    // ISSUED EDGE
    input  logic                       s1_valid,
    input  edge_front_t                s1,
    input  logic        [   COL_W-1:0] s1_app_column,    // copies of s1.meta.column
    input  logic        [   COL_W-1:0] s1_plane_column,
    // READS
    output logic                       app_ren,
    output logic        [   COL_W-1:0] app_raddr,
    input  app_t        [       Z-1:0] app_rdata,
    output logic                       sign_ren,
    output logic        [  EDGE_W-1:0] sign_raddr,
    input  logic        [       Z-1:0] sign_rdata,
    bs_slot_if.client                  plane_read,
    // RECORDS
    output logic                       record_advance,  // first edge of a pass takes the loaded record
    output logic                       record_load,
    output logic        [ LAYER_W-1:0] record_load_layer,
    input  check_t      [       Z-1:0] record_current,
    // TO THE CHECK NODE AND THE Q FIFO
    output logic                       pop_start,
    output logic     [EDGE_POS_W-1:0]  pop_last_position,
    output logic                       s7_valid,
    output edge_meta_t                 s7_meta,
    output logic        [  COPIES-1:0] s7_first,         // position 0, one copy per lane group
    output logic        [ LAYER_W-1:0] s7_layer,
    output app_t        [       Z-1:0] s7_q,
    output mag_t        [       Z-1:0] s7_magnitude,
    output logic        [       Z-1:0] s7_erase,         // the magnitude enters the check node as 0
    output logic        [       Z-1:0] s7_hd
);

  localparam int unsigned SUM_W = APP_W + 1;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [MAG_W:0] message_t;  // -7 to 7

  typedef struct packed {
    edge_meta_t         meta;
    logic [LAYER_W-1:0] layer;
    logic               first_touch;
    logic               old_iteration;
  } select_stage_t;

  typedef struct packed {
    edge_meta_t         meta;
    logic [LAYER_W-1:0] layer;
    logic               old_iteration;
  } message_stage_t;

  typedef struct packed {
    edge_meta_t         meta;
    logic [LAYER_W-1:0] layer;
  } edge_stage_t;

  logic           s2_valid;
  logic           s3_valid;
  logic           s4_valid;
  logic           s5_valid;
  logic           s6_valid;
  edge_front_t    s2;
  select_stage_t  s3;
  message_stage_t s4;
  edge_stage_t    s5;
  edge_stage_t    s6;

  // STAGE VALID BITS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      s6_valid <= 1'b0;
      s7_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
      s6_valid <= s5_valid;
      s7_valid <= s6_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2               <= s1;
    s3.meta          <= s2.meta;
    s3.layer         <= s2.layer;
    s3.first_touch   <= s2.first_touch;
    s3.old_iteration <= s2.old_iteration;
    s4.meta          <= s3.meta;
    s4.layer         <= s3.layer;
    s4.old_iteration <= s3.old_iteration;
    s5.meta          <= s4.meta;
    s5.layer         <= s4.layer;
    s6               <= s5;
    s7_meta          <= s6.meta;
    s7_layer         <= s6.layer;
  end

  // S1 READS
  // A first touch in iteration 0 reads the slot planes and skips the APP RAM. The enables are
  // gated by reset, because the stage valid bits hold no defined value before the first reset edge.
  assign app_ren    = rst_n && s1_valid && !s1.first_touch;
  assign app_raddr  = s1_app_column;
  assign sign_ren   = rst_n && s1_valid && s1.old_iteration;
  assign sign_raddr = s1.meta.number;

  logic [NUM_PLANES-1:0] planes;

  always_comb begin
    planes           = '0;
    planes[PLANE_H]  = 1'b1;
    planes[PLANE_S1] = s1.mode == READ_SOFT2 || s1.mode == READ_SOFT3;
    planes[PLANE_S2] = s1.mode == READ_SOFT3;
    planes[PLANE_M]  = s1.use_mask;
  end

  assign plane_read.en     = rst_n && s1_valid && s1.first_touch;
  assign plane_read.we     = 1'b0;
  assign plane_read.slot   = s1.meta.pass.slot;
  assign plane_read.planes = planes;
  assign plane_read.addr   = s1_plane_column;
  assign plane_read.wdata  = '0;

  // S2 RAM OUTPUT REGISTERS
  app_t [Z-1:0] app_q;
  logic [Z-1:0] sign_q;

  always_ff @(posedge clk) begin
    app_q  <= app_rdata;
    sign_q <= sign_rdata;
  end

  assign record_advance    = s2_valid && s2.meta.position == '0;
  assign record_load       = record_advance && s2.record_ahead;
  assign record_load_layer = s2.layer + 1'b1;

  // S3 CHANNEL VALUE AND SELECT
  app_t [Z-1:0] channel;
  app_t [Z-1:0] value_bit;
  app_t [Z-1:0] value_bit_q;

  bs_llr_mapper u_mapper (
      .clk      (clk),
      .tables   (llr_tables),
      .page_type(s2.page_type),
      .mode     (s2.mode),
      .use_mask (s2.use_mask),
      .hard     (plane_read.rdata[PLANE_H]),
      .soft1    (plane_read.rdata[PLANE_S1]),
      .soft2    (plane_read.rdata[PLANE_S2]),
      .mask     (plane_read.rdata[PLANE_M]),
      .channel  (channel)
  );

  always_comb begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      value_bit[lane] = s3.first_touch ? channel[lane] : app_q[lane];
    end
  end

  always_ff @(posedge clk) begin
    value_bit_q <= value_bit;
  end

  // S4 AND S5 FORWARD SHIFT
  // Row r of the layer reads bit (r + shift) mod Z of the column.
  app_t [Z-1:0] value_row;

  bs_dec_rotate #(
      .WIDTH  (APP_W),
      .LANES  (Z),
      .INVERSE(1'b0)
  ) u_rotate (
      .clk         (clk),
      .in_data     (value_bit_q),
      .amount_ahead(s3.meta.shift[ROTATE_W-1:0]),
      .out_data    (value_row)
  );

  // S3 TO S5 OLD MESSAGE
  mag_t     [Z-1:0] chosen_q;
  logic     [Z-1:0] nonzero_q;  // the old message of the edge was not zero
  logic     [Z-1:0] total_q;  // sign product of the old pass
  logic     [Z-1:0] sign_s4_q;
  mag_t     [Z-1:0] magnitude;
  message_t [Z-1:0] message;
  message_t [Z-1:0] old_message_q;  // R_old
  message_t [Z-1:0] old_message_s6_q;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      chosen_q[lane] <= (s3.meta.position == record_current[lane].record.idx) ?
          record_current[lane].record.min2 : record_current[lane].record.min1;
      nonzero_q[lane] <= (s3.meta.position == record_current[lane].record.idx) ?
          record_current[lane].record.min1 != '0 : record_current[lane].record.min2 != '0;
      total_q[lane] <= record_current[lane].sign;
    end
    sign_s4_q <= sign_q;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      if (OFFSET_W'(chosen_q[lane]) > offset) begin
        magnitude[lane] = mag_t'(OFFSET_W'(chosen_q[lane]) - offset);
      end else begin
        magnitude[lane] = mag_t'(chosen_q[lane] != '0);
      end
      if (!s4.old_iteration) begin
        message[lane] = '0;
      end else if (sign_s4_q[lane]) begin
        message[lane] = -$signed({1'b0, magnitude[lane]});
      end else begin
        message[lane] = $signed({1'b0, magnitude[lane]});
      end
    end
  end

  always_ff @(posedge clk) begin
    old_message_q    <= message;
    old_message_s6_q <= old_message_q;
  end

  // S4 TO S6 SELF-CORRECTION
  // The hard decision of the old Q is the old sign product XOR the stored sign. A Q whose sign
  // changed since then, where the old message was not zero, enters the check node as zero.
  logic [Z-1:0] erasable;
  logic [Z-1:0] erasable_q;
  logic [Z-1:0] erasable_s6_q;
  logic [Z-1:0] old_hd;
  logic [Z-1:0] old_hd_q;
  logic [Z-1:0] old_hd_s6_q;

  always_comb begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      erasable[lane] = s4.old_iteration && nonzero_q[lane];
      old_hd[lane]   = total_q[lane] ^ sign_s4_q[lane];
    end
  end

  always_ff @(posedge clk) begin
    erasable_q    <= erasable;
    erasable_s6_q <= erasable_q;
    old_hd_q      <= old_hd;
    old_hd_s6_q   <= old_hd_q;
  end

  // S6 Q AND ITS MAGNITUDE
  // Q - R_old and R_old - Q are formed side by side, so the magnitude needs no second add.
  sum_t [Z-1:0] difference;
  sum_t [Z-1:0] negated;
  app_t [Z-1:0] q;
  mag_t [Z-1:0] q_magnitude;

  always_comb begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      difference[lane] = SUM_W'($signed(value_row[lane])) - SUM_W'($signed(old_message_s6_q[lane]));
      negated[lane] = SUM_W'($signed(old_message_s6_q[lane])) - SUM_W'($signed(value_row[lane]));

      if ($signed(difference[lane]) > $signed(SUM_W'(APP_MAX))) begin
        q[lane] = app_t'(APP_MAX);
      end else if ($signed(difference[lane]) < -$signed(SUM_W'(APP_MAX))) begin
        q[lane] = -app_t'(APP_MAX);
      end else begin
        q[lane] = app_t'(difference[lane]);
      end

      if (difference[lane][SUM_W-1]) begin
        q_magnitude[lane] = ($signed(negated[lane]) > $signed(SUM_W'(MAG_MAX))) ? mag_t'(MAG_MAX) :
            mag_t'(negated[lane]);
      end else begin
        q_magnitude[lane] = ($signed(difference[lane]) > $signed(SUM_W'(MAG_MAX))) ?
            mag_t'(MAG_MAX) : mag_t'(difference[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    s7_q         <= q;
    s7_magnitude <= q_magnitude;
    for (int unsigned lane = 0; lane < Z; lane++) begin
      s7_erase[lane] <= erasable_s6_q[lane] && (difference[lane][SUM_W-1] != old_hd_s6_q[lane]);
    end
    for (int unsigned lane = 0; lane < Z; lane++) begin
      s7_hd[lane] <= value_row[lane][APP_W-1];
    end
  end

  // The first-edge flag selects the check-node base in every lane. It is registered once per
  // lane group and kept, so that synthesis does not merge the copies into one wide net.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_first
    (* keep *) logic first_q;

    always_ff @(posedge clk) begin
      first_q <= s6.meta.position == '0;
    end

    assign s7_first[copy] = first_q;
  end

  // BACK-END START
  // The pops of a pass begin while its last edge is in S6, so its first Q leaves the FIFO
  // register in the cycle its record becomes final.
  assign pop_start = s6_valid && s6.meta.last;
  assign pop_last_position = s6.meta.position;

endmodule
