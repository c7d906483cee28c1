// Random traffic against one bs_ram_1r1w shape, checked against a shadow array.
module tb_ram_1r1w_case #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned CYCLES = 2000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              wen;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              ren;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] shadow   [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              checking;

  bs_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  // The read samples the shadow before this cycle's write, as the RAM returns older data.
  task automatic drive(input logic read, input logic [ADDR_W-1:0] read_address, input logic write,
                       input logic [ADDR_W-1:0] write_address);
    ren   = read;
    raddr = read_address;
    wen   = write;
    waddr = write_address;
    wdata = random_word();
    if (read) begin
      expected = shadow[read_address];
      checking = 1'b1;
    end
    if (write) begin
      shadow[write_address] = wdata;
    end
  endtask

  task automatic check();
    if (checking && rdata !== expected) begin
      errors++;
      if (errors <= 5) begin
        $error("1r1w %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
  endtask

  initial begin
    int unsigned read_address;
    int unsigned write_address;

    done = 1'b0;
    errors = 0;
    checking = 1'b0;
    ren = 1'b0;
    wen = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;

    // FILL
    for (int unsigned address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      drive(1'b0, '0, 1'b1, ADDR_W'(address));
    end

    // RANDOM MIX
    // Back-to-back reads of the address written in the cycle before check write-to-read forwarding.
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check();
      read_address  = ($urandom() % 4 == 0) ? 32'(waddr) : $urandom() % DEPTH;
      write_address = $urandom() % DEPTH;
      if (DEPTH > 1 && write_address == read_address) begin
        write_address = (write_address + 1) % DEPTH;
      end
      drive(($urandom() % 3) != 0, ADDR_W'(read_address), ($urandom() % 2) != 0 && DEPTH > 1,
            ADDR_W'(write_address));
    end

    @(negedge clk);
    check();
    drive(1'b0, '0, 1'b0, '0);
    @(negedge clk);
    check();
    done = 1'b1;
  end

endmodule
