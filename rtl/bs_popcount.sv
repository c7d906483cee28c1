// Two-stage population count with a valid bit and a tag carried alongside.
module bs_popcount #(
    parameter  int unsigned WIDTH   = 128,
    parameter  int unsigned GROUP   = 16,                   // bits summed in the first stage
    parameter  int unsigned TAG_W   = 1,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [  WIDTH-1:0] in_data,
    input  logic [  TAG_W-1:0] in_tag,
    output logic               mid_valid,  // first stage holds a word
    output logic [  TAG_W-1:0] mid_tag,
    output logic               out_valid,
    output logic [  TAG_W-1:0] out_tag,
    output logic [COUNT_W-1:0] out_count
);

  localparam int unsigned GROUPS = WIDTH / GROUP;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP + 1);

  if (GROUPS * GROUP != WIDTH) begin : g_bad_group
    $error("WIDTH %0d is not a multiple of GROUP %0d", WIDTH, GROUP);
  end

  // GROUP SUMS
  // Each group is summed as a balanced tree held in heap order, leaves at the end.
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_count;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      logic [2*GROUP-2:0][GROUP_COUNT_W-1:0] node;
      for (int bit_index = 0; bit_index < GROUP; bit_index++) begin
        node[GROUP-1+bit_index] = GROUP_COUNT_W'(in_data[group*GROUP+bit_index]);
      end
      for (int index = GROUP - 2; index >= 0; index--) begin
        node[index] = node[2*index+1] + node[2*index+2];
      end
      group_count[group] = node[0];
    end
  end

  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_valid <= 1'b0;
    end else begin
      mid_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      group_count_q <= group_count;
      mid_tag       <= in_tag;
    end
  end

  // TOTAL
  logic [COUNT_W-1:0] total;

  always_comb begin
    logic [2*GROUPS-2:0][COUNT_W-1:0] node;
    for (int group = 0; group < GROUPS; group++) begin
      node[GROUPS-1+group] = COUNT_W'(group_count_q[group]);
    end
    for (int index = GROUPS - 2; index >= 0; index--) begin
      node[index] = node[2*index+1] + node[2*index+2];
    end
    total = node[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= mid_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mid_valid) begin
      out_count <= total;
      out_tag   <= mid_tag;
    end
  end

endmodule
