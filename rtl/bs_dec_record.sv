// Check-node record RAM with its quarter-word writer and the record loader of the next pass.
module bs_dec_record
  import bs_pkg::*;
  import bs_dec_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // FRONT END
    input  logic                         advance,        // a pass takes the loaded record
    input  logic                         load,           // and the pass after it needs one
    input  logic          [ LAYER_W-1:0] load_layer,
    output check_t        [       Z-1:0] record_current,
    output logic                         full,
    output logic          [ LAYER_W-1:0] full_layer,
    // BACK END
    input  check_t        [       Z-1:0] active,
    input  logic          [ LAYER_W-1:0] active_layer,
    input  logic                         active_loaded
);

  localparam int unsigned RAM_W = QUARTER_LANES * RECORD_W;
  localparam int unsigned RAM_DEPTH = NUM_LAYERS * QUARTERS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned LEFT_W = QUARTER_W + 1;

  typedef check_t [QUARTER_LANES-1:0] quarter_t;

  logic     [     LEFT_W-1:0] write_left_q;
  logic     [    LAYER_W-1:0] write_layer_q;
  logic     [     LEFT_W-1:0] read_left_q;
  logic     [    LAYER_W-1:0] read_layer_q;
  logic                        full_q;
  logic                        landing_q;
  logic     [  QUARTER_W-1:0] landing_quarter_q;
  check_t   [          Z-1:0] record_next_q;
  check_t   [          Z-1:0] record_current_q;
  logic                        writing;
  logic                        reading;
  logic     [  QUARTER_W-1:0] write_quarter;
  logic     [  QUARTER_W-1:0] read_quarter;
  quarter_t                    write_data;
  quarter_t                    ram_rdata;
  logic     [ RAM_ADDR_W-1:0] address;

  // PORT SCHEDULE
  // Writes go first: the active record must be stored before the next pass replaces it, while a
  // late load only holds the issue of the pass that needs it.
  assign writing       = write_left_q != '0;
  assign reading       = read_left_q != '0 && !writing;
  assign write_quarter = QUARTER_W'(QUARTERS - 32'(write_left_q));
  assign read_quarter  = QUARTER_W'(QUARTERS - 32'(read_left_q));
  assign address       = writing ? {write_layer_q, write_quarter} : {read_layer_q, read_quarter};

  always_comb begin
    for (int unsigned lane = 0; lane < QUARTER_LANES; lane++) begin
      write_data[lane] = active[32'(write_quarter)*QUARTER_LANES+lane];
    end
  end

  // WRITER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_left_q  <= '0;
      write_layer_q <= '0;
    end else if (active_loaded) begin
      write_left_q  <= LEFT_W'(QUARTERS);
      write_layer_q <= active_layer;
    end else if (writing) begin
      write_left_q <= write_left_q - 1'b1;
    end
  end

  // LOADER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_left_q       <= '0;
      read_layer_q      <= '0;
      full_q            <= 1'b0;
      landing_q         <= 1'b0;
      landing_quarter_q <= '0;
    end else begin
      landing_q         <= reading;
      landing_quarter_q <= read_quarter;
      if (advance) begin
        full_q       <= 1'b0;
        read_left_q  <= load ? LEFT_W'(QUARTERS) : '0;
        read_layer_q <= load_layer;
      end else if (reading) begin
        read_left_q <= read_left_q - 1'b1;
        if (read_left_q == LEFT_W'(1)) begin
          full_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (landing_q) begin
      record_next_q[32'(landing_quarter_q)*QUARTER_LANES+:QUARTER_LANES] <= ram_rdata;
    end
    if (advance) begin
      record_current_q <= record_next_q;
    end
  end

  assign record_current = record_current_q;
  assign full       = full_q;
  assign full_layer = read_layer_q;

  // RECORD RAM
  bs_ram_1rw #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (rst_n && (writing || reading)),
      .we   (writing),
      .addr (address),
      .wdata(write_data),
      .rdata(ram_rdata)
  );

endmodule
