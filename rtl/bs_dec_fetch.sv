// Matrix RAM and the edge prefetch queue in front of the issue stage.
module bs_dec_fetch
  import bs_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    bs_matrix_if.ram          matrix,
    input  logic              enable,       // a frame is being issued
    input  logic              restart,      // the next edge is edge 0
    input  logic              pop,
    output logic              head_valid,
    output matrix_entry_t     head,
    output logic [EDGE_W-1:0] head_number,
    output logic [ COL_W-1:0] pop_column,   // head column after a pop
    output logic [ COL_W-1:0] hold_column   // head column without a pop
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  matrix_entry_t                     entry_q            [DEPTH];
  logic          [       EDGE_W-1:0] number_q           [DEPTH];
  logic          [        PTR_W-1:0] read_ptr_q;
  logic          [        PTR_W-1:0] write_ptr_q;
  logic          [          PTR_W:0] count_q;
  logic                              pending_q;
  logic          [       EDGE_W-1:0] pending_number_q;
  logic          [       EDGE_W-1:0] address_q;
  logic                              known_q;
  logic          [       EDGE_W-1:0] edge_count_q;
  logic          [      LAYER_W-1:0] pop_layer_q;
  matrix_entry_t                     ram_rdata;
  matrix_entry_t                     rdata_q;
  matrix_entry_t                     head_q;
  logic          [       EDGE_W-1:0] head_number_q;
  logic          [        PTR_W-1:0] read_ptr_next;
  logic                              learn;
  logic                              flush;
  logic                              push;
  logic                              room;
  logic                              reading;

  assign head_valid  = count_q != '0;
  assign head        = head_q;
  assign head_number = head_number_q;

  // EDGE COUNT
  // After idle the matrix may have changed, so the first pass fetches on past its end. When the
  // edge closing the 16th layer is popped the count is known, and the entries behind it are
  // dropped and fetch restarts at edge 0.
  assign learn = pop && head.last && pop_layer_q == '1 && !known_q;
  assign flush = restart || learn;
  assign push = pending_q && !flush;
  assign room = 32'(count_q) + 32'(pending_q) < DEPTH;

  // The RAM enable stays off the issue decision. A read launched in a flush cycle is dropped when
  // it lands, because the flush clears the pending flag.
  assign reading = rst_n && enable && !matrix.en && room && (known_q || 32'(address_q) < MAX_EDGES);

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      pending_q   <= 1'b0;
      address_q   <= '0;
      known_q     <= 1'b0;
      pop_layer_q <= '0;
    end else if (flush) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      pending_q   <= 1'b0;
      address_q   <= '0;
      pop_layer_q <= '0;
      if (learn) begin
        known_q <= 1'b1;
      end
    end else begin
      pending_q <= reading;
      if (reading) begin
        address_q <= (known_q && address_q == edge_count_q - 1'b1) ? '0 : address_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
        if (head.last) begin
          pop_layer_q <= pop_layer_q + 1'b1;
        end
      end
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      count_q <= count_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
    end
  end

  // QUEUE HEAD
  // The head register always equals entry_q[read_ptr_q], so the issue decision starts at a flop
  // and not behind the pointer mux.
  always_comb begin
    if (!rst_n || !enable || flush) begin
      read_ptr_next = '0;
    end else if (pop) begin
      read_ptr_next = read_ptr_q + 1'b1;
    end else begin
      read_ptr_next = read_ptr_q;
    end
  end

  // The issue stage looks up the hazard of the next head a cycle ahead. Neither column is needed
  // after a flush, which leaves the queue empty.
  logic [PTR_W-1:0] follow_ptr;

  assign follow_ptr  = read_ptr_q + 1'b1;
  assign pop_column  = (pending_q && write_ptr_q == follow_ptr) ? ram_rdata.column :
      entry_q[follow_ptr].column;
  assign hold_column = (pending_q && write_ptr_q == read_ptr_q) ? ram_rdata.column : head_q.column;

  always_ff @(posedge clk) begin
    if (push && write_ptr_q == read_ptr_next) begin
      head_q        <= ram_rdata;
      head_number_q <= pending_number_q;
    end else begin
      head_q        <= entry_q[read_ptr_next];
      head_number_q <= number_q[read_ptr_next];
    end
  end

  always_ff @(posedge clk) begin
    if (learn) begin
      edge_count_q <= head_number + 1'b1;
    end
    if (reading) begin
      pending_number_q <= address_q;
    end
    if (push) begin
      entry_q[write_ptr_q]  <= ram_rdata;
      number_q[write_ptr_q] <= pending_number_q;
    end
    rdata_q <= ram_rdata;
  end

  // MATRIX RAM
  bs_ram_1rw #(
      .WIDTH(MATRIX_ENTRY_W),
      .DEPTH(MAX_EDGES)
  ) u_matrix (
      .clk  (clk),
      .en   (matrix.en || reading),
      .we   (matrix.en && matrix.we),
      .addr (matrix.en ? matrix.addr : address_q),
      .wdata(matrix.wdata),
      .rdata(ram_rdata)
  );

  assign matrix.rdata = rdata_q;

endmodule
