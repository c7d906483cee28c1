// Single-port RAM wrapper, flops up to 4,096 bits and fakeram macros above.
module bs_ram_1rw #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,     // access this cycle
    input  logic              we,     // write when en
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata   // valid the cycle after a read, held until the next read
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // MACRO CHOICE
  // The macro with the smallest total area, each tile padded by the 2 um placement halo, wins.
  localparam int unsigned MACRO_256X256 = 0;
  localparam int unsigned MACRO_64X256 = 1;
  localparam int unsigned MACRO_128X64 = 2;
  localparam int unsigned MACRO_256X32 = 3;
  localparam int unsigned MACRO_KINDS = 4;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      MACRO_256X256: return 256;
      MACRO_64X256: return 64;
      MACRO_128X64: return 128;
      default: return 256;  // MACRO_256X32
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      MACRO_256X256: return 256;
      MACRO_64X256: return 256;
      MACRO_128X64: return 64;
      default: return 32;  // MACRO_256X32
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);  // um^2 with halo
    case (kind)
      MACRO_256X256: return 3278;
      MACRO_64X256: return 1892;
      MACRO_128X64: return 530;
      default: return 569;  // MACRO_256X32
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned kind);
    return ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + macro_width(kind) - 1) / macro_width(kind));
  endfunction

  function automatic int unsigned pick_macro();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < MACRO_KINDS; kind++) begin
      if (tile_count(kind) * macro_area(kind) < tile_count(best) * macro_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= memory[addr];
      end
    end

  end else begin : g_macros

    localparam int unsigned KIND = pick_macro();
    localparam int unsigned MACRO_DEPTH = macro_depth(KIND);
    localparam int unsigned MACRO_WIDTH = macro_width(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [WIDE_W-1:0] wide_wdata;
    logic [WIDE_W-1:0] row_rdata[1 << ROW_W];
    logic [ROW_W-1:0] read_row_q;
    logic read_valid_q;  // rewritten every cycle, so it needs no reset
    logic [WIDTH-1:0] hold_q;

    // ADDRESS SPLIT
    // Depth tiles by the address bits above the macro's own, width tiles by slices of the word.
    assign macro_addr = MACRO_ADDR_W'(addr);

    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row = '0;
    end

    // Unused tail bits of the last slice are written as zero.
    assign wide_wdata = WIDE_W'(wdata);

    // TILES
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic row_enable;

      assign row_enable = en && (row == ROW_W'(row_index));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (KIND)
          MACRO_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          MACRO_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          MACRO_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          MACRO_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    // Row numbers past the last tile read as zero.
    for (genvar row_index = ROWS; row_index < (1 << ROW_W); row_index++) begin : g_empty_row
      assign row_rdata[row_index] = '0;
    end

    // READ DATA HOLD
    // The macro output is only defined in the cycle after a read, so the wrapper keeps its own copy
    // to hold rdata until the next read.
    always_ff @(posedge clk) begin
      read_valid_q <= en && !we;
      if (en && !we) begin
        read_row_q <= row;
      end
      hold_q <= rdata;
    end

    assign rdata = read_valid_q ? row_rdata[read_row_q][WIDTH-1:0] : hold_q;

  end

endmodule
