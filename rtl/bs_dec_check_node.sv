// Per-row running minimum, second minimum, index and sign product of a layer pass.
module bs_dec_check_node
  import bs_pkg::*;
  import bs_dec_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          s7_valid,
    input  logic         [EDGE_POS_W-1:0] s7_position,
    input  logic         [    COPIES-1:0] s7_first,       // s7_position is 0, per lane group
    input  logic                          s7_last,
    input  logic         [   LAYER_W-1:0] s7_layer,
    input  mag_t         [         Z-1:0] s7_magnitude,
    input  logic         [         Z-1:0] s7_erase,
    input  logic         [         Z-1:0] s7_q_sign,
    output check_t       [         Z-1:0] active,         // final record of the pass in the back end
    output logic         [   LAYER_W-1:0] active_layer,
    output logic                          active_loaded   // first cycle of a new active record
);

  check_t [Z-1:0] running_q;
  mag_t   [Z-1:0] magnitude;
  check_t [Z-1:0] base;
  check_t [Z-1:0] running_next;

  // MIN UPDATE
  always_comb begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      if (s7_first[lane/COPY_LANES]) begin
        base[lane].sign        = 1'b0;
        base[lane].record.idx  = '0;
        base[lane].record.min2 = mag_t'(MAG_MAX);
        base[lane].record.min1 = mag_t'(MAG_MAX);
      end else begin
        base[lane] = running_q[lane];
      end

      // an erased Q still counts in the sign product
      magnitude[lane] = s7_erase[lane] ? '0 : s7_magnitude[lane];
      running_next[lane] = base[lane];
      running_next[lane].sign = base[lane].sign ^ s7_q_sign[lane];
      if (magnitude[lane] < base[lane].record.min1) begin
        running_next[lane].record.min2 = base[lane].record.min1;
        running_next[lane].record.min1 = magnitude[lane];
        running_next[lane].record.idx  = s7_position;
      end else if (magnitude[lane] < base[lane].record.min2) begin
        running_next[lane].record.min2 = magnitude[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s7_valid) begin
      running_q <= running_next;
    end
    if (s7_valid && s7_last) begin
      active       <= running_next;
      active_layer <= s7_layer;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_loaded <= 1'b0;
    end else begin
      active_loaded <= s7_valid && s7_last;
    end
  end

endmodule
