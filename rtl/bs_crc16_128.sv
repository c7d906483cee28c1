// CRC-16/CCITT-FALSE register advanced by one 128-bit beat a cycle, byte 0 first, each byte MSB first.
module bs_crc16_128
  import bs_defect_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         clear,     // load the initial value, with no beat in flight
    input  logic         in_valid,
    input  logic         in_last,
    input  logic [127:0] in_data,
    output logic         out_last,  // the beat marked last has been absorbed into crc
    output logic [ 15:0] crc
);

  localparam int unsigned CRC_W = CRC16_W;

  // DATA TERM
  // Formed a cycle ahead, so only a 16-input XOR stays in the loop.
  logic [CRC_W-1:0] data_term;
  logic [CRC_W-1:0] data_term_q;
  logic             term_valid_q;
  logic             term_last_q;

  always_comb begin
    for (int result_bit = 0; result_bit < CRC_W; result_bit++) begin
      data_term[result_bit] = ^(CRC16_DATA_MATRIX[result_bit] & in_data);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
      term_last_q  <= 1'b0;
    end else begin
      term_valid_q <= in_valid;
      term_last_q  <= in_valid && in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      data_term_q <= data_term;
    end
  end

  // REGISTER
  logic [CRC_W-1:0] state_term;

  always_comb begin
    for (int result_bit = 0; result_bit < CRC_W; result_bit++) begin
      state_term[result_bit] = ^(CRC16_STATE_MATRIX[result_bit] & crc);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc      <= CRC16_INITIAL;
      out_last <= 1'b0;
    end else begin
      out_last <= term_last_q;
      if (clear) begin
        crc <= CRC16_INITIAL;
      end else if (term_valid_q) begin
        crc <= state_term ^ data_term_q;
      end
    end
  end

endmodule
