// CRC-16/CCITT-FALSE register advanced by one 128-bit beat a cycle, byte 0 first, each byte MSB first.
module bs_crc16_128 (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         clear,     // load the initial value, with no beat in flight
    input  logic         in_valid,
    input  logic         in_last,
    input  logic [127:0] in_data,
    output logic         out_last,  // the beat marked last has been absorbed into crc
    output logic [ 15:0] crc
);

  localparam int unsigned CRC_W = 16;
  localparam int unsigned DATA_W = 128;
  localparam logic [CRC_W-1:0] POLY = 16'h1021;
  localparam logic [CRC_W-1:0] INITIAL = '1;

  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;  // [result bit][register bit]
  typedef logic [CRC_W-1:0][DATA_W-1:0] data_matrix_t;  // [result bit][data bit]

  // UPDATE MATRICES
  function automatic logic [CRC_W-1:0] serial_update(logic [CRC_W-1:0] state,
                                                     logic [DATA_W-1:0] data);
    logic feedback;
    for (int byte_index = 0; byte_index < DATA_W / 8; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        feedback = state[CRC_W-1] ^ data[8*byte_index+bit_index];
        state = (state << 1) ^ (feedback ? POLY : '0);
      end
    end
    return state;
  endfunction

  function automatic state_matrix_t state_matrix();
    state_matrix_t matrix;
    logic [CRC_W-1:0] column;
    for (int input_bit = 0; input_bit < CRC_W; input_bit++) begin
      column = serial_update(CRC_W'(1) << input_bit, '0);
      for (int result_bit = 0; result_bit < CRC_W; result_bit++) begin
        matrix[result_bit][input_bit] = column[result_bit];
      end
    end
    return matrix;
  endfunction

  function automatic data_matrix_t data_matrix();
    data_matrix_t matrix;
    logic [CRC_W-1:0] column;
    for (int input_bit = 0; input_bit < DATA_W; input_bit++) begin
      column = serial_update('0, DATA_W'(1) << input_bit);
      for (int result_bit = 0; result_bit < CRC_W; result_bit++) begin
        matrix[result_bit][input_bit] = column[result_bit];
      end
    end
    return matrix;
  endfunction

  localparam state_matrix_t STATE_MATRIX = state_matrix();
  localparam data_matrix_t DATA_MATRIX = data_matrix();

  // DATA TERM
  // Formed a cycle ahead, so only a 16-input XOR stays in the loop.
  logic [CRC_W-1:0] data_term;
  logic [CRC_W-1:0] data_term_q;
  logic             term_valid_q;
  logic             term_last_q;

  always_comb begin
    for (int result_bit = 0; result_bit < CRC_W; result_bit++) begin
      data_term[result_bit] = ^(DATA_MATRIX[result_bit] & in_data);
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
      state_term[result_bit] = ^(STATE_MATRIX[result_bit] & crc);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc      <= INITIAL;
      out_last <= 1'b0;
    end else begin
      out_last <= term_last_q;
      if (clear) begin
        crc <= INITIAL;
      end else if (term_valid_q) begin
        crc <= state_term ^ data_term_q;
      end
    end
  end

endmodule
