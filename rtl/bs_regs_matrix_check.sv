// Commit check of the matrix RAM, one entry a cycle from entry 0.
module bs_regs_matrix_check (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,        // one cycle, only while idle
    output logic                      checking,
    output logic                      read_en,
    output logic [bs_pkg::EDGE_W-1:0] read_addr,
    input  logic [ bs_pkg::COL_W-1:0] read_column,  // MATRIX_RD_LAT cycles after read_en
    input  logic                      read_last,
    output logic                      done,         // one cycle, with the result below
    output logic [               3:0] error,
    output logic [bs_pkg::EDGE_W-1:0] edges
);
  import bs_pkg::*;

  localparam int unsigned ERROR_W = 4;
  localparam logic [ERROR_W-1:0] ERROR_NONE = 4'd0;
  localparam logic [ERROR_W-1:0] ERROR_LAYERS = 4'd1;
  localparam logic [ERROR_W-1:0] ERROR_LAYER_SIZE = 4'd2;
  localparam logic [ERROR_W-1:0] ERROR_COLUMN_RANGE = 4'd3;
  localparam logic [ERROR_W-1:0] ERROR_COLUMN_TWICE = 4'd4;
  localparam logic [ERROR_W-1:0] ERROR_COLUMN_UNUSED = 4'd5;
  localparam logic [ERROR_W-1:0] ERROR_COLUMN_WEIGHT = 4'd6;

  localparam int unsigned LAYER_COUNT_W = LAYER_W + 1;
  localparam int unsigned LAYER_EDGES_W = EDGE_POS_W;
  localparam logic [LAYER_EDGES_W-1:0] LAYER_EDGES_CAP = LAYER_EDGES_W'(MAX_LAYER_EDGES + 1);
  localparam int unsigned WEIGHT_W = $clog2(MAX_COLUMN_WEIGHT + 2);  // counts up to one too many

  // ISSUE
  logic issuing_q;
  logic [EDGE_W-1:0] issue_index_q;
  logic scan_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing_q     <= 1'b0;
      issue_index_q <= '0;
    end else if (start) begin
      issuing_q     <= 1'b1;
      issue_index_q <= '0;
    end else if (issuing_q) begin
      if (scan_done_q || (32'(issue_index_q) == MAX_EDGES - 1)) begin
        issuing_q <= 1'b0;
      end
      issue_index_q <= issue_index_q + 1'b1;
    end
  end

  assign read_en   = issuing_q;
  assign read_addr = issue_index_q;

  // READ RETURN
  // Reads issued after the closing entry are still in the pipe when the scan ends, and their data
  // is dropped by the scanning flag.
  logic [MATRIX_RD_LAT-1:0] return_valid_q;
  logic [EDGE_W-1:0] return_index_q [MATRIX_RD_LAT];
  logic entry_valid_q;
  logic [EDGE_W-1:0] entry_index_q;
  logic [COL_W-1:0] entry_column_q;
  logic entry_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      return_valid_q <= '0;
      entry_valid_q  <= 1'b0;
    end else begin
      return_valid_q <= {return_valid_q[MATRIX_RD_LAT-2:0], read_en};
      entry_valid_q  <= return_valid_q[MATRIX_RD_LAT-1];
    end
  end

  always_ff @(posedge clk) begin
    return_index_q[0] <= issue_index_q;
    for (int unsigned stage = 1; stage < MATRIX_RD_LAT; stage++) begin
      return_index_q[stage] <= return_index_q[stage-1];
    end
    entry_index_q <= return_index_q[MATRIX_RD_LAT-1];
    entry_column_q <= read_column;
    entry_last_q <= read_last;
  end

  // SCAN
  logic scanning_q;
  logic [LAYER_COUNT_W-1:0] layer_count_q;
  logic [LAYER_EDGES_W-1:0] layer_edges_q;
  logic [NUM_COLS-1:0] seen_in_layer_q;
  logic [NUM_COLS-1:0] seen_at_all_q;
  logic [WEIGHT_W-1:0] column_weight_q[NUM_COLS];
  logic [ERROR_W-1:0] first_error_q;
  logic [EDGE_W-1:0] edges_q;

  logic scan_entry;
  logic column_in_range;
  logic [NUM_COLS-1:0] column_bit;
  logic [NUM_COLS-1:0] column_heavy;
  logic [LAYER_EDGES_W-1:0] layer_edges;
  logic layer_size_bad;
  logic [ERROR_W-1:0] entry_error;
  logic closes_last_layer;
  logic last_entry;

  assign scan_entry = scanning_q && entry_valid_q;
  assign column_in_range = (32'(entry_column_q) < NUM_COLS);
  assign column_bit = column_in_range ? (NUM_COLS'(1) << entry_column_q) : '0;
  assign layer_edges = (layer_edges_q == LAYER_EDGES_CAP) ? layer_edges_q : layer_edges_q + 1'b1;
  assign layer_size_bad = (32'(layer_edges) > MAX_LAYER_EDGES) ||
      (entry_last_q && (32'(layer_edges) < MIN_LAYER_EDGES));
  assign closes_last_layer = entry_last_q && (32'(layer_count_q) == NUM_LAYERS - 1);
  assign last_entry = (32'(entry_index_q) == MAX_EDGES - 1);

  always_comb begin
    for (int unsigned column = 0; column < NUM_COLS; column++) begin
      column_heavy[column] = (32'(column_weight_q[column]) > MAX_COLUMN_WEIGHT);
    end
  end

  // An entry that breaks several rules reports the lowest code.
  always_comb begin
    if (layer_size_bad) begin
      entry_error = ERROR_LAYER_SIZE;
    end else if (!column_in_range) begin
      entry_error = ERROR_COLUMN_RANGE;
    end else if ((seen_in_layer_q & column_bit) != '0) begin
      entry_error = ERROR_COLUMN_TWICE;
    end else begin
      entry_error = ERROR_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scanning_q      <= 1'b0;
      scan_done_q     <= 1'b0;
      layer_count_q   <= '0;
      layer_edges_q   <= '0;
      seen_in_layer_q <= '0;
      seen_at_all_q   <= '0;
      column_weight_q <= '{default: '0};
      first_error_q   <= ERROR_NONE;
      edges_q         <= '0;
    end else if (start) begin
      scanning_q      <= 1'b1;
      scan_done_q     <= 1'b0;
      layer_count_q   <= '0;
      layer_edges_q   <= '0;
      seen_in_layer_q <= '0;
      seen_at_all_q   <= '0;
      column_weight_q <= '{default: '0};
      first_error_q   <= ERROR_NONE;
      edges_q         <= '0;
    end else begin
      scan_done_q <= 1'b0;
      if (scan_entry) begin
        edges_q <= entry_index_q + 1'b1;
        seen_at_all_q <= seen_at_all_q | column_bit;
        for (int unsigned column = 0; column < NUM_COLS; column++) begin
          if (column_bit[column] && !column_heavy[column]) begin
            column_weight_q[column] <= column_weight_q[column] + 1'b1;
          end
        end
        if (first_error_q == ERROR_NONE) begin
          first_error_q <= entry_error;
        end
        if (entry_last_q) begin
          layer_count_q   <= layer_count_q + 1'b1;
          layer_edges_q   <= '0;
          seen_in_layer_q <= '0;
        end else begin
          layer_edges_q   <= layer_edges;
          seen_in_layer_q <= seen_in_layer_q | column_bit;
        end
        if (closes_last_layer || last_entry) begin
          scanning_q  <= 1'b0;
          scan_done_q <= 1'b1;
          if (!closes_last_layer && (first_error_q == ERROR_NONE) &&
              (entry_error == ERROR_NONE)) begin
            first_error_q <= ERROR_LAYERS;
          end
        end
      end
    end
  end

  // RESULT
  // Unused and heavy columns are judged the cycle after the scan, from the registered state. A
  // column in a fifth layer is refused, because the clipping bound of the APP arithmetic holds for
  // at most four check-node messages a column.
  assign checking = scanning_q || scan_done_q;
  assign done = scan_done_q;
  assign edges = edges_q;

  always_comb begin
    if (first_error_q != ERROR_NONE) begin
      error = first_error_q;
    end else if (seen_at_all_q != '1) begin
      error = ERROR_COLUMN_UNUSED;
    end else if (column_heavy != '0) begin
      error = ERROR_COLUMN_WEIGHT;
    end else begin
      error = ERROR_NONE;
    end
  end

endmodule
