// APP values of the channel LLRs of one block column from its read planes.
module bs_llr_mapper
  import bs_pkg::*;
  import bs_dec_pkg::*;
(
    input  logic              clk,
    input  llr_tables_t       tables,
    input  page_type_e        page_type,  // table select, one cycle ahead of the planes
    input  read_mode_e        mode,
    input  logic              use_mask,
    input  logic        [Z-1:0] hard,
    input  logic        [Z-1:0] soft1,
    input  logic        [Z-1:0] soft2,
    input  logic        [Z-1:0] mask,
    output app_t        [Z-1:0] channel
);

  localparam int unsigned ENTRIES = 8;

  llr_t [ENTRIES-1:0] entry;
  app_t [ENTRIES-1:0] table_q;
  logic               soft1_used_q;
  logic               soft2_used_q;
  logic               mask_used_q;

  // TABLE SELECT
  // Every mode is spread over an 8-entry table indexed by {H, S1, S2}, and the soft bits that the
  // mode does not read are forced to zero, which also keeps planes that were not read out.
  always_comb begin
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      unique case (mode)
        READ_SOFT3: entry[index] = tables[page_type].soft3[index];
        READ_SOFT2: entry[index] = tables[page_type].soft2[index>>1];
        default:    entry[index] = tables[page_type].hard[index>>2];
      endcase
    end
  end

  // The entries are companded as they are selected. An entry of -8 enters as -7 does.
  function automatic app_t companded(llr_t value);
    logic [LLR_W-1:0] magnitude;
    app_t             result;
    magnitude = value[LLR_W-1] ? LLR_W'(-value) : LLR_W'(value);
    result = (magnitude > LLR_W'(CHANNEL_LAST)) ? app_t'(CHANNEL_APP[CHANNEL_LAST]) :
        app_t'(CHANNEL_APP[magnitude[LLR_W-2:0]]);
    return value[LLR_W-1] ? -result : result;
  endfunction

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      table_q[index] <= companded(entry[index]);
    end
    soft1_used_q <= mode == READ_SOFT2 || mode == READ_SOFT3;
    soft2_used_q <= mode == READ_SOFT3;
    mask_used_q  <= use_mask;
  end

  // LANES
  logic [Z-1:0][2:0] index;

  always_comb begin
    for (int unsigned lane = 0; lane < Z; lane++) begin
      index[lane] = {hard[lane], soft1[lane] && soft1_used_q, soft2[lane] && soft2_used_q};
      channel[lane] = (mask[lane] && mask_used_q) ? '0 : table_q[index[lane]];
    end
  end

endmodule
