// Synchronous first-word-fall-through FIFO in flops.
module bs_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] head,       // valid while not empty
    output logic               empty,      // no head to pop
    output logic               full,
    output logic [LEVEL_W-1:0] level       // entries held
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  function automatic logic [PTR_W-1:0] next_pointer(logic [PTR_W-1:0] pointer);
    return (32'(pointer) == DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  logic [LEVEL_W-1:0] level_q;
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [  WIDTH-1:0] entries     [DEPTH];

  // OCCUPANCY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (push && !pop) begin
      level_q <= level_q + 1'b1;
    end else if (pop && !push) begin
      level_q <= level_q - 1'b1;
    end
  end

  assign level = level_q;
  assign full  = (32'(level_q) == DEPTH);
  assign empty = (level_q == '0);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= next_pointer(write_ptr_q);
      end
      if (pop) begin
        read_ptr_q <= next_pointer(read_ptr_q);
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr_q] <= push_data;
    end
  end

  always_comb begin
    head = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (read_ptr_q == PTR_W'(index)) begin
        head = entries[index];
      end
    end
  end

endmodule
