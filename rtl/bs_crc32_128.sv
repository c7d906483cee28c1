// Reflected CRC-32 (IEEE 802.3) register advanced by 128 data bits a cycle, lowest bit first.
module bs_crc32_128 (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         clear,     // load the initial value, with no word in flight
    input  logic         in_valid,
    input  logic         in_last,
    input  logic [127:0] in_data,
    output logic         out_last,  // the word marked last has been absorbed into crc
    output logic [ 31:0] crc        // register value, before the final inversion
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned DATA_W = 128;
  localparam logic [CRC_W-1:0] POLY_REFLECTED = 32'hEDB88320;
  localparam logic [CRC_W-1:0] INITIAL = '1;

  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;  // [result bit][register bit]
  typedef logic [CRC_W-1:0][DATA_W-1:0] data_matrix_t;  // [result bit][data bit]

  // UPDATE MATRICES
  // The update is linear, so it is split into a register part and a data part. Their columns are
  // the bit-serial update of one unit vector each, worked out at elaboration.
  function automatic logic [CRC_W-1:0] serial_update(logic [CRC_W-1:0] state,
                                                     logic [DATA_W-1:0] data);
    logic feedback;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      feedback = state[0] ^ data[bit_index];
      state = (state >> 1) ^ (feedback ? POLY_REFLECTED : '0);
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
  // The data part does not depend on the register, so it is formed a cycle ahead. It is kept as
  // partial terms of 32 data bits each, which the loop adds to the register part, because one
  // 128-input XOR behind the formatter's head multiplexer leaves too little of the period.
  localparam int unsigned TERM_PARTS = 4;
  localparam int unsigned TERM_PART_W = DATA_W / TERM_PARTS;

  logic [TERM_PARTS-1:0][CRC_W-1:0] data_term;
  logic [TERM_PARTS-1:0][CRC_W-1:0] data_term_q;
  logic                             term_valid_q;
  logic                             term_last_q;

  always_comb begin
    for (int part = 0; part < TERM_PARTS; part++) begin
      for (int result_bit = 0; result_bit < CRC_W; result_bit++) begin
        data_term[part][result_bit] = ^(DATA_MATRIX[result_bit][TERM_PART_W*part+:TERM_PART_W] &
                                        in_data[TERM_PART_W*part+:TERM_PART_W]);
      end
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
  logic [CRC_W-1:0] data_sum;

  always_comb begin
    for (int result_bit = 0; result_bit < CRC_W; result_bit++) begin
      state_term[result_bit] = ^(STATE_MATRIX[result_bit] & crc);
    end
  end

  always_comb begin
    data_sum = '0;
    for (int part = 0; part < TERM_PARTS; part++) begin
      data_sum ^= data_term_q[part];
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
        crc <= state_term ^ data_sum;
      end
    end
  end

endmodule
