// Usage rules and data order of bs_fifo.
module bs_fifo_checker #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned LEVEL_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic [  WIDTH-1:0] head,
    input logic               empty,
    input logic               full,
    input logic [LEVEL_W-1:0] level
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // A testbench may move the reset on the clock edge, so checks also wait for the first edge on
  // which the reset was already high.
  logic out_of_reset_q;

  always_ff @(posedge clk) begin
    out_of_reset_q <= rst_n;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || !out_of_reset_q);

  // USAGE
  no_push_when_full :
  assert property (push |-> !full)
  else $error("push into a full FIFO");

  no_pop_when_empty :
  assert property (pop |-> !empty)
  else $error("pop from an empty FIFO");

  // OCCUPANCY
  level_in_range :
  assert property (32'(level) <= DEPTH)
  else $error("FIFO level %0d past depth %0d", level, DEPTH);

  full_matches_level :
  assert property (full == (32'(level) == DEPTH))
  else $error("FIFO full flag disagrees with level %0d", level);

  empty_matches_level :
  assert property (empty == (level == '0))
  else $error("FIFO empty flag disagrees with level %0d", level);

  // DATA ORDER
  // A shadow queue of the same depth predicts every head that is popped.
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

  head_in_order :
  assert property (pop && !empty |-> head == shadow[shadow_read_q])
  else $error("FIFO popped %h, expected %h", head, shadow[shadow_read_q]);

endmodule
