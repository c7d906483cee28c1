// Access rules of the RAM wrappers.
module bs_ram_checker #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = 6
) (
    input logic              clk,
    input logic              write_en,
    input logic [ADDR_W-1:0] write_addr,
    input logic              read_en,
    input logic [ADDR_W-1:0] read_addr
);

  // The wrappers have no reset, so the first clock edge goes unchecked. The users' control
  // registers take their reset values only at that edge. A bit starts at zero in every simulator.
  bit started;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // ADDRESS RANGE
  write_in_range :
  assert property (@(posedge clk) disable iff (!started) write_en |-> 32'(write_addr) < DEPTH)
  else $error("write address %0d past depth %0d", write_addr, DEPTH);

  read_in_range :
  assert property (@(posedge clk) disable iff (!started) read_en |-> 32'(read_addr) < DEPTH)
  else $error("read address %0d past depth %0d", read_addr, DEPTH);

  // SAME ADDRESS COLLISION
  no_read_write_collision :
  assert property (@(posedge clk) disable iff (!started)
      read_en && write_en |-> read_addr != write_addr)
  else $error("read and write of address %0d in one cycle", read_addr);

endmodule

bind bs_ram_1rw bs_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_checker (
    .clk       (clk),
    .write_en  (en && we),
    .write_addr(addr),
    .read_en   (en && !we),
    .read_addr (addr)
);

bind bs_ram_1r1w bs_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_checker (
    .clk       (clk),
    .write_en  (wen),
    .write_addr(waddr),
    .read_en   (ren),
    .read_addr (raddr)
);
