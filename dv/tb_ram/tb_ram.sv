// Self-checking testbench of the RAM wrappers in flop and macro shapes.
module tb_ram;

  localparam int unsigned CASES = 10;
  localparam time CLOCK_PERIOD = 2ns;

  logic             clk;
  logic [CASES-1:0] done;
  int               errors[CASES];

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // FLOP SHAPES
  tb_ram_1rw_case #(
      .WIDTH(32),
      .DEPTH(64)
  ) u_1rw_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_1r1w_case #(
      .WIDTH(9),
      .DEPTH(37)
  ) u_1r1w_flops (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // SINGLE-PORT MACRO SHAPES
  tb_ram_1rw_case #(
      .WIDTH(256),
      .DEPTH(144)
  ) u_1rw_plane (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ram_1rw_case #(
      .WIDTH(17),
      .DEPTH(640)
  ) u_1rw_matrix (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_ram_1rw_case #(
      .WIDTH(896),
      .DEPTH(64)
  ) u_1rw_records (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_ram_1rw_case #(
      .WIDTH(100),
      .DEPTH(120)
  ) u_1rw_narrow (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  // TWO-PORT MACRO SHAPES
  tb_ram_1r1w_case #(
      .WIDTH(1536),
      .DEPTH(144)
  ) u_1r1w_app (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  tb_ram_1r1w_case #(
      .WIDTH(256),
      .DEPTH(640)
  ) u_1r1w_signs (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  tb_ram_1r1w_case #(
      .WIDTH(1792),
      .DEPTH(128)
  ) u_1r1w_queue (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  tb_ram_1r1w_case #(
      .WIDTH(200),
      .DEPTH(30)
  ) u_1r1w_small (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9])
  );

  // RESULT
  initial begin
    int total;

    wait (&done);
    total = 0;
    for (int index = 0; index < CASES; index++) begin
      total += errors[index];
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d read mismatches", total);
    end
    $finish;
  end

endmodule
