// Two-stage cyclic lane rotator of the decoder datapath.
module bs_dec_rotate #(
    parameter  int unsigned WIDTH    = 6,
    parameter  int unsigned LANES    = 256,
    parameter  bit          INVERSE  = 1'b0,  // out[j] = in[j - amount] instead of in[j + amount]
    localparam int unsigned AMOUNT_W = $clog2(LANES)
) (
    input  logic                        clk,
    input  logic [LANES-1:0][WIDTH-1:0] in_data,
    input  logic [ AMOUNT_W-1:0]        amount_ahead,  // amount of the in_data of the next cycle
    output logic [LANES-1:0][WIDTH-1:0] out_data  // two cycles after in_data
);

  localparam int unsigned FINE_W = AMOUNT_W / 2;
  localparam int unsigned COARSE_W = AMOUNT_W - FINE_W;
  localparam int unsigned FINE_STEPS = 1 << FINE_W;
  localparam int unsigned COARSE_STEPS = 1 << COARSE_W;
  localparam int unsigned BITS = LANES * WIDTH;

  typedef logic [BITS-1:0] lanes_t;

  function automatic lanes_t rotated(lanes_t data, int unsigned distance);
    lanes_t doubled_low;
    lanes_t doubled_high;
    if (distance == 0) begin
      return data;
    end
    if (INVERSE) begin
      doubled_low  = data << (distance * WIDTH);
      doubled_high = data >> ((LANES - distance) * WIDTH);
    end else begin
      doubled_low  = data >> (distance * WIDTH);
      doubled_high = data << ((LANES - distance) * WIDTH);
    end
    return doubled_low | doubled_high;
  endfunction

  logic [COARSE_STEPS-1:0] coarse_select_q;
  logic [      FINE_W-1:0] fine_ahead_q;
  lanes_t                  coarse;
  lanes_t                  coarse_q;
  logic [      FINE_W-1:0] fine_amount_q;
  lanes_t                  fine;

  // The coarse select is decoded a cycle early, so that the wide AND-OR starts at flops.
  always_ff @(posedge clk) begin
    for (int unsigned step = 0; step < COARSE_STEPS; step++) begin
      coarse_select_q[step] <= 32'(amount_ahead[AMOUNT_W-1:FINE_W]) == step;
    end
    fine_ahead_q <= amount_ahead[FINE_W-1:0];
  end

  // COARSE STAGE
  // AND-OR selection over the fixed rotations keeps the mux tree balanced.
  always_comb begin
    coarse = '0;
    for (int unsigned step = 0; step < COARSE_STEPS; step++) begin
      coarse = coarse | (rotated(in_data, step * FINE_STEPS) & {BITS{coarse_select_q[step]}});
    end
  end

  always_ff @(posedge clk) begin
    coarse_q      <= coarse;
    fine_amount_q <= fine_ahead_q;
  end

  // FINE STAGE
  always_comb begin
    fine = '0;
    for (int unsigned step = 0; step < FINE_STEPS; step++) begin
      fine = fine | (rotated(coarse_q, step) & {BITS{32'(fine_amount_q) == step}});
    end
  end

  always_ff @(posedge clk) begin
    out_data <= fine;
  end

endmodule
