// Formal harness of bs_fifo at a small width and depth.
module bs_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [  WIDTH-1:0] head;
  logic               empty;
  logic               full;
  logic [LEVEL_W-1:0] level;

  bs_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head     (head),
      .empty    (empty),
      .full     (full),
      .level    (level)
  );

  // RESET
  logic started_q = 1'b0;
  logic out_of_reset_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    out_of_reset_q <= rst_n;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // USAGE
  // The checker's no_push_when_full and no_pop_when_empty are the users' side, so they are
  // assumed here.
  always_comb begin
    if (rst_n) begin
      assume (!(push && full));
      assume (!(pop && empty));
    end
  end

  // SHADOW QUEUE
  // The same shadow as the checker's head_in_order.
  logic [WIDTH-1:0] shadow [DEPTH];
  logic [PTR_W-1:0] shadow_write_q;
  logic [PTR_W-1:0] shadow_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_write_q <= '0;
      shadow_read_q  <= '0;
    end else begin
      if (push && !full) begin
        shadow[shadow_write_q] <= push_data;
        shadow_write_q <= (32'(shadow_write_q) == DEPTH - 1) ? '0 : shadow_write_q + 1'b1;
      end
      if (pop && !empty) begin
        shadow_read_q <= (32'(shadow_read_q) == DEPTH - 1) ? '0 : shadow_read_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && out_of_reset_q) begin
      assert (32'(level) <= DEPTH);  // level_in_range
      assert (full == (32'(level) == DEPTH));  // full_matches_level
      assert (empty == (level == '0));  // empty_matches_level
      if (pop && !empty) begin
        assert (head == shadow[shadow_read_q]);  // head_in_order
      end
    end
  end

endmodule
