// Random traffic against one bs_ram_1rw shape, checked against a shadow array.
module tb_ram_1rw_case #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned CYCLES = 2000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] shadow   [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              checking;

  bs_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  task automatic drive(input logic access, input logic write, input logic [ADDR_W-1:0] address);
    en    = access;
    we    = write;
    addr  = address;
    wdata = random_word();
    if (access && !write) begin
      expected = shadow[address];
      checking = 1'b1;
    end
    if (access && write) begin
      shadow[address] = wdata;
    end
  endtask

  task automatic check();
    if (checking && rdata !== expected) begin
      errors++;
      if (errors <= 5) begin
        $error("1rw %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    checking = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // FILL
    for (int unsigned address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      drive(1'b1, 1'b1, ADDR_W'(address));
    end

    // RANDOM MIX
    // Idle and write cycles between reads check that rdata holds.
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check();
      drive(($urandom() % 4) != 0, ($urandom() % 2) != 0, ADDR_W'($urandom() % DEPTH));
    end

    @(negedge clk);
    check();
    drive(1'b0, 1'b0, '0);
    @(negedge clk);
    check();
    done = 1'b1;
  end

endmodule
