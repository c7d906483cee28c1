// LLR tables of the register file, one hard, 2-bit and 3-bit table for each page type.
module bs_regs_llr_tables
  import bs_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              write,
    input  logic [       1:0] write_page,
    input  logic [       1:0] write_mode,
    input  logic [      31:0] write_data,
    input  logic [      31:0] write_mask,
    input  logic [       1:0] read_page,
    input  logic [       1:0] read_mode,
    output logic [      31:0] read_value,
    output llr_tables_t       tables
);

  localparam int unsigned HARD_W = 8;
  localparam int unsigned SOFT2_W = 16;
  localparam logic [31:0] HARD_RESET = 32'h000000C4;
  localparam logic [31:0] SOFT2_RESET = 32'h0000EA26;
  localparam logic [31:0] SOFT3_RESET = 32'hFDCB1345;

  logic [HARD_W-1:0]  hard_q [4];
  logic [SOFT2_W-1:0] soft2_q[4];
  logic [31:0]        soft3_q[4];

  function automatic logic [31:0] merge(logic [31:0] current, logic [31:0] written,
                                        logic [31:0] mask);
    return (current & ~mask) | (written & mask);
  endfunction

  // WRITE
  always_ff @(posedge clk) begin
    for (int unsigned page = 0; page < 4; page++) begin
      if (!rst_n) begin
        hard_q[page]  <= HARD_RESET[HARD_W-1:0];
        soft2_q[page] <= SOFT2_RESET[SOFT2_W-1:0];
        soft3_q[page] <= SOFT3_RESET;
      end else if (write && (write_page == 2'(page))) begin
        case (write_mode)
          READ_HARD: hard_q[page] <= HARD_W'(merge(32'(hard_q[page]), write_data, write_mask));
          READ_SOFT2: soft2_q[page] <= SOFT2_W'(merge(32'(soft2_q[page]), write_data, write_mask));
          default: soft3_q[page] <= merge(soft3_q[page], write_data, write_mask);
        endcase
      end
    end
  end

  // READ
  always_comb begin
    read_value = '0;
    case (read_mode)
      READ_HARD: read_value[HARD_W-1:0] = hard_q[read_page];
      READ_SOFT2: read_value[SOFT2_W-1:0] = soft2_q[read_page];
      default: read_value = soft3_q[read_page];
    endcase
  end

  // TABLES OUT
  always_comb begin
    for (int unsigned page = 0; page < 4; page++) begin
      for (int unsigned entry = 0; entry < 2; entry++) begin
        tables[page].hard[entry] = hard_q[page][4*entry+:LLR_W];
      end
      for (int unsigned entry = 0; entry < 4; entry++) begin
        tables[page].soft2[entry] = soft2_q[page][4*entry+:LLR_W];
      end
      for (int unsigned entry = 0; entry < 8; entry++) begin
        tables[page].soft3[entry] = soft3_q[page][4*entry+:LLR_W];
      end
    end
  end

endmodule
