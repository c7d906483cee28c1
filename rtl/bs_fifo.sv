// Synchronous first-word-fall-through FIFO, in flops or behind a RAM wrapper for deep queues.
module bs_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    parameter  bit          USE_RAM = (WIDTH * DEPTH > 4096),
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
    output logic [LEVEL_W-1:0] level       // entries held, including any still on their way to head
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  function automatic logic [PTR_W-1:0] next_pointer(logic [PTR_W-1:0] pointer);
    return (32'(pointer) == DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  logic [LEVEL_W-1:0] level_q;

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

  if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] entries [DEPTH];
    logic [PTR_W-1:0] write_ptr_q;
    logic [PTR_W-1:0] read_ptr_q;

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

    assign empty = (level_q == '0);

  end else begin : g_ram

    // The RAM read takes a cycle and its output is registered into a small head buffer. Three
    // buffer places cover a read in flight while the consumer pops every cycle.
    localparam int unsigned BUFFER_DEPTH = 3;
    localparam int unsigned BUFFER_PTR_W = 2;
    localparam int unsigned BUFFER_LEVEL_W = 2;

    logic [WIDTH-1:0] ram_rdata;
    logic [PTR_W-1:0] write_ptr_q;
    logic [PTR_W-1:0] read_ptr_q;
    logic [LEVEL_W-1:0] ram_level_q;  // entries in the RAM not yet read
    logic in_flight_q;
    logic ram_read;
    logic ram_write;
    logic buffer_push;
    logic [WIDTH-1:0] buffer_data;
    logic [WIDTH-1:0] buffer [BUFFER_DEPTH];
    logic [BUFFER_PTR_W-1:0] buffer_head_q;
    logic [BUFFER_PTR_W-1:0] buffer_tail_q;
    logic [BUFFER_LEVEL_W-1:0] buffer_level_q;
    logic bypass;

    function automatic logic [BUFFER_PTR_W-1:0] next_buffer_pointer(
        logic [BUFFER_PTR_W-1:0] pointer);
      return (32'(pointer) == BUFFER_DEPTH - 1) ? '0 : pointer + 1'b1;
    endfunction

    // ROUTING
    // A push goes straight to the buffer only while nothing older sits in the RAM or in flight.
    assign bypass = push && (ram_level_q == '0) && !in_flight_q &&
        (32'(buffer_level_q) < BUFFER_DEPTH);
    assign ram_write = push && !bypass;
    assign ram_read = rst_n && (ram_level_q != '0) &&
        (32'(buffer_level_q) + 32'(in_flight_q) < BUFFER_DEPTH);
    assign buffer_push = bypass || in_flight_q;
    assign buffer_data = in_flight_q ? ram_rdata : push_data;

    bs_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .wen  (ram_write),
        .waddr(write_ptr_q),
        .wdata(push_data),
        .ren  (ram_read),
        .raddr(read_ptr_q),
        .rdata(ram_rdata)
    );

    // RAM SIDE
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
        ram_level_q <= '0;
        in_flight_q <= 1'b0;
      end else begin
        if (ram_write) begin
          write_ptr_q <= next_pointer(write_ptr_q);
        end
        if (ram_read) begin
          read_ptr_q <= next_pointer(read_ptr_q);
        end
        if (ram_write && !ram_read) begin
          ram_level_q <= ram_level_q + 1'b1;
        end else if (ram_read && !ram_write) begin
          ram_level_q <= ram_level_q - 1'b1;
        end
        in_flight_q <= ram_read;
      end
    end

    // HEAD BUFFER
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        buffer_head_q  <= '0;
        buffer_tail_q  <= '0;
        buffer_level_q <= '0;
      end else begin
        if (buffer_push) begin
          buffer_tail_q <= next_buffer_pointer(buffer_tail_q);
        end
        if (pop) begin
          buffer_head_q <= next_buffer_pointer(buffer_head_q);
        end
        if (buffer_push && !pop) begin
          buffer_level_q <= buffer_level_q + 1'b1;
        end else if (pop && !buffer_push) begin
          buffer_level_q <= buffer_level_q - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (buffer_push) begin
        buffer[buffer_tail_q] <= buffer_data;
      end
    end

    always_comb begin
      head = '0;
      for (int unsigned index = 0; index < BUFFER_DEPTH; index++) begin
        if (buffer_head_q == BUFFER_PTR_W'(index)) begin
          head = buffer[index];
        end
      end
    end

    assign empty = (buffer_level_q == '0);

  end

endmodule
