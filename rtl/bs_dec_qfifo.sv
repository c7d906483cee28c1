// Q FIFO between the front end and the write-back, popped a whole pass at a time.
module bs_dec_qfifo
  import bs_pkg::*;
  import bs_dec_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        push,
    input  q_word_t                     push_word,
    input  logic                        pop_start,          // first pop of a pass
    input  logic       [EDGE_POS_W-1:0] pop_last_position,  // pops after the first
    output logic                        be0_valid,
    output q_word_t                     be0_word
);

  localparam int unsigned PTR_W = $clog2(Q_FIFO_DEPTH);

  logic    [     PTR_W-1:0] write_ptr_q;
  logic    [     PTR_W-1:0] read_ptr_q;
  logic    [ Q_LEVEL_W-1:0] level_q;
  logic    [EDGE_POS_W-1:0] pop_left_q;
  logic                     landing_q;
  logic                     pop;
  q_word_t                  ram_rdata;

  assign pop = pop_start || pop_left_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
      pop_left_q  <= '0;
      landing_q   <= 1'b0;
      be0_valid   <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      level_q <= level_q + Q_LEVEL_W'(push) - Q_LEVEL_W'(pop);

      if (pop_start) begin
        pop_left_q <= pop_last_position;
      end else if (pop_left_q != '0) begin
        pop_left_q <= pop_left_q - 1'b1;
      end

      landing_q <= pop;
      be0_valid <= landing_q;
    end
  end

  always_ff @(posedge clk) begin
    if (landing_q) begin
      be0_word <= ram_rdata;
    end
  end

  bs_ram_1r1w #(
      .WIDTH($bits(q_word_t)),
      .DEPTH(Q_FIFO_DEPTH)
  ) u_ram (
      .clk  (clk),
      .wen  (rst_n && push),
      .waddr(write_ptr_q),
      .wdata(push_word),
      .ren  (rst_n && pop),
      .raddr(read_ptr_q),
      .rdata(ram_rdata)
  );

endmodule
