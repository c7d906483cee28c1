// Formal harness of the mask path through the decoder front end, with a model of the M plane.
module bs_dec_front_formal
  import bs_pkg::*;
  import bs_dec_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input llr_tables_t                llr_tables,
    input logic        [OFFSET_W-1:0] offset,
    input logic                       s1_valid,
    input edge_front_t                s1,
    input app_t        [       Z-1:0] app_rdata,
    input logic        [       Z-1:0] sign_rdata,
    input check_t      [       Z-1:0] record_current,
    input logic [NUM_PLANES-1:0][Z-1:0] plane_data   // plane words other than the watched bit
);

  bs_slot_if plane_read ();

  logic                  app_ren;
  logic [   COL_W-1:0]   app_raddr;
  logic                  sign_ren;
  logic [  EDGE_W-1:0]   sign_raddr;
  logic                  record_advance;
  logic                  record_load;
  logic [ LAYER_W-1:0]   record_load_layer;
  logic                  pop_start;
  logic [EDGE_POS_W-1:0] pop_last_position;
  logic                  s7_valid;
  edge_meta_t            s7_meta;
  logic [  COPIES-1:0]   s7_first;
  logic [ LAYER_W-1:0]   s7_layer;
  app_t [       Z-1:0]   s7_q;
  mag_t [       Z-1:0]   s7_magnitude;
  logic [       Z-1:0]   s7_erase;
  logic [       Z-1:0]   s7_hd;

  bs_dec_front u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .llr_tables       (llr_tables),
      .offset           (offset),
      .s1_valid         (s1_valid),
      .s1               (s1),
      .s1_app_column    (s1.meta.column),
      .s1_plane_column  (s1.meta.column),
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

  // WATCHED POSITION
  // One slot, column and lane are chosen freely at the start and held. Their M bit is set.
  logic [SLOT_W-1:0]    watch_slot_q;
  logic [ COL_W-1:0]    watch_column_q;
  logic [$clog2(Z)-1:0] watch_lane_q;

  always_ff @(posedge clk) begin
    watch_slot_q   <= watch_slot_q;
    watch_column_q <= watch_column_q;
    watch_lane_q   <= watch_lane_q;
  end

  // M PLANE MODEL
  // A read of the watched slot and column returns the set bit SLOT_RD_LAT cycles later, and every
  // other bit of every plane is free.
  logic [SLOT_RD_LAT-1:0] watched_read_q;

  always_ff @(posedge clk) begin
    watched_read_q <= {
      watched_read_q[SLOT_RD_LAT-2:0],
      plane_read.en && !plane_read.we && plane_read.planes[PLANE_M] &&
                       plane_read.slot == watch_slot_q && plane_read.addr == watch_column_q
    };
  end

  always_comb begin
    plane_read.rdata = plane_data;
    if (watched_read_q[SLOT_RD_LAT-1]) begin
      plane_read.rdata[PLANE_M][watch_lane_q] = 1'b1;
    end
  end

  // RESET
  logic started_q = 1'b0;
  logic out_of_reset_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    out_of_reset_q <= rst_n;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (32'(watch_slot_q) < NUM_SLOTS);
    assume (32'(watch_column_q) < NUM_COLS);
    assume (32'(watch_lane_q) < Z);
  end

  // PROPERTY
  // Mirrors masked_lane_enters_zero of the block checker: in stage 3, a first touch of the watched
  // column of the watched slot in a masked decode enters with the watched lane at zero.
  always_comb begin
    if (rst_n && out_of_reset_q && u_front.s3_valid && u_front.s3.first_touch &&
        u_front.s3.meta.pass.slot == watch_slot_q && u_front.s3.meta.column == watch_column_q &&
        u_front.u_mapper.mask_used_q) begin
      assert (u_front.value_bit[watch_lane_q] == '0);
    end
  end

  // The stage-3 decode used the mask exactly when its stage-1 edge asked for it.
  logic [1:0] use_mask_q;

  always_ff @(posedge clk) begin
    use_mask_q <= {use_mask_q[0], s1_valid && s1.use_mask};
  end

  always_comb begin
    if (rst_n && out_of_reset_q && u_front.s3_valid && u_front.s3.first_touch && started_q) begin
      assert (u_front.u_mapper.mask_used_q == use_mask_q[1]);
    end
  end

endmodule
