// APB response rules, queue handshakes and matrix port use of bs_apb_regs.
module bs_apb_regs_checker
  import bs_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,

    input logic decode,
    input logic window_read,

    input logic job_valid,
    input logic job_ready,
    input job_t job,
    input logic busy,

    input logic matrix_en,
    input logic matrix_we,
    input logic checking,
    input logic matrix_valid,

    input logic       irq,
    input logic [3:0] irq_status,
    input logic [3:0] irq_enable,

    input logic write_pending,
    input logic write_one_hot
);

  localparam int unsigned MAX_WAIT_STATES = MATRIX_RD_LAT + 2;
  localparam int unsigned MAX_CHECK_CYCLES = 700;

  // A testbench may move the reset on the clock edge, so checks also wait for the first edge on
  // which the reset was already high.
  logic out_of_reset_q;

  always_ff @(posedge clk) begin
    out_of_reset_q <= rst_n;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || !out_of_reset_q);

  // APB RESPONSE
  response_in_transfer :
  assert property (pready |-> psel)
  else $error("PREADY outside a transfer");

  error_with_ready :
  assert property (pslverr |-> pready)
  else $error("PSLVERR without PREADY");

  refused_read_is_zero :
  assert property (pready && pslverr && !pwrite |-> prdata == '0)
  else $error("refused read returned %h", prdata);

  // A transfer held through reset is registered from its access phase in the first cycle after
  // reset, which then serves as its setup phase, so the bound starts at the next edge.
  wait_states_bounded :
  assert property (psel && penable && out_of_reset_q |-> ##[0:MAX_WAIT_STATES] pready)
  else $error("APB access waited more than %0d cycles", MAX_WAIT_STATES);

  // REQUEST TIMING
  no_ready_after_setup :
  assert property (psel && !penable |=> !pready)
  else $error("PREADY in the cycle after the setup phase");

  register_one_wait_state :
  assert property (decode && !window_read |=> pready)
  else $error("register access not completed in the cycle after its decode");

  window_read_latency :
  assert property (window_read |=> !pready [* MATRIX_RD_LAT + 1] ##1 pready)
  else $error("matrix window read not completed %0d cycles after its decode", MATRIX_RD_LAT + 2);

  // REGISTERED WRITES
  write_one_target :
  assert property (write_one_hot)
  else $error("registered write selects more than one target");

  write_in_response :
  assert property (write_pending |-> pready && pwrite && !pslverr)
  else $error("registered write outside the response of an accepted write");

  // JOB QUEUE HEAD
  job_head_held :
  assert property (job_valid && !job_ready |=> job_valid && $stable(job))
  else $error("job queue head changed before it was taken");

  // MATRIX PORT
  matrix_port_idle_engine :
  assert property (matrix_en |-> !busy)
  else $error("matrix RAM accessed while a job is queued or active");

  matrix_write_clears_valid :
  assert property (matrix_en && matrix_we |-> !matrix_valid)
  else $error("matrix written while VALID is set");

  valid_clear_while_checking :
  assert property (checking |-> !matrix_valid)
  else $error("matrix VALID set during its check");

  int unsigned check_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !checking) begin
      check_cycles_q <= 0;
    end else begin
      check_cycles_q <= check_cycles_q + 1;
    end
  end

  check_time_bounded :
  assert property (check_cycles_q < MAX_CHECK_CYCLES)
  else $error("matrix check ran past %0d cycles", MAX_CHECK_CYCLES);

  // INTERRUPT
  irq_level :
  assert property (irq == ((irq_status & irq_enable) != '0))
  else $error("irq %b with status %b and enable %b", irq, irq_status, irq_enable);

endmodule
