module bs_tb_apb_master #(
    parameter int unsigned WAIT_LIMIT = 16,    // wait states before a transfer counts as hung
    parameter int unsigned RESET_LIMIT = 100000  // cycles a transfer may sit in reset
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [ 2:0] pprot,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  // KNOBS AND COUNTERS
  int unsigned idle_max = 3;  // random idle cycles before each transfer, 0 to idle_max
  int unsigned errors = 0;  // protocol and watchdog failures
  int unsigned transfers = 0;
  longint unsigned cycle;
  longint unsigned last_end_cycle = 0;  // cycle at which the last transfer completed
  int unsigned last_wait_states = 0;  // access cycles before pready, reset cycles excluded
  bit last_saw_reset = 1'b0;  // the last transfer saw rst_n low at one of its edges

  bit busy = 1'b0;
  int unsigned wait_count;
  int unsigned release_waiters = 0;  // transfers waiting to start in the first cycle after reset
  int unsigned cancelled = 0;  // transfers cut by a reset and started again after it
  bit cut_by_reset = 1'b0;  // the bus was dropped in reset for a transfer at release
  bit low_before = 1'b0;  // rst_n was low at the previous edge
  bit release_on_time = 1'b0;  // the last transfer at release had its setup phase right after reset

  initial begin
    cycle = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pprot = '0;
    pwdata = '0;
    pstrb = '0;
  end

  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge clk) low_before <= (rst_n !== 1'b1);

  // TRANSFER
  // Every line is driven with blocking assignments at the falling edge and every response is
  // sampled at the rising edge, which keeps the model free of races with the slave.
  realtime end_time = -1.0;

  // A module task is inlined by Verilator at every call, which made the transfer nine tenths of
  // the top-level testbench's C++. A task of a class is compiled once, so the transfer lives in one.
  class bus;
    static task automatic transfer(
        input bit write, input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
        input bit at_release, output logic [31:0] rdata, output logic err);
      int unsigned idle;
      int unsigned waited;
      int unsigned held;
      bit          hung;
      bit          cut;

      // A transfer at release claims the first cycle after the next reset, whoever holds the bus.
      // A transfer that sits in that reset gives the bus up and starts again after the claim.
      if (at_release) begin
        release_waiters++;
        while (rst_n !== 1'b0) @(negedge clk);
        while (rst_n !== 1'b1) @(negedge clk);
        release_waiters--;
        if (busy) protocol_error("bus still held in the first cycle after reset");
        while (busy) @(negedge clk);
        busy = 1'b1;
      end

      forever begin
        if (!at_release) begin
          while (busy || release_waiters != 0) @(negedge clk);
          busy = 1'b1;
          if ($realtime != end_time) @(negedge clk);
          idle = (idle_max == 0) ? 0 : $urandom_range(idle_max);
          while (idle > 0 && release_waiters == 0) begin
            @(negedge clk);
            idle--;
          end
          if (release_waiters != 0) begin
            busy = 1'b0;
            continue;
          end
        end

        // setup phase
        psel = 1'b1;
        penable = 1'b0;
        pwrite = write;
        paddr = addr;
        pwdata = write ? data : 32'($urandom);
        pstrb = write ? strb : 4'b0000;
        pprot = 3'($urandom);
        last_saw_reset = 1'b0;
        cut = 1'b0;
        @(posedge clk);
        if (at_release) release_on_time = (rst_n === 1'b1) && low_before;
        if (rst_n !== 1'b1) begin
          last_saw_reset = 1'b1;
          cut = !at_release && release_waiters != 0;
        end
        if (!cut) @(negedge clk);

        // access phase
        if (!cut) penable = 1'b1;
        if (at_release) cut_by_reset = 1'b0;
        waited = 0;
        held = 0;
        hung = 1'b0;
        while (!cut) begin
          @(posedge clk);
          if (rst_n !== 1'b1) begin
            last_saw_reset = 1'b1;
            held++;
            if (!at_release && release_waiters != 0) begin
              cut = 1'b1;
            end else if (held > RESET_LIMIT) begin
              hung = 1'b1;
              break;
            end
          end else if (pready === 1'b1) begin
            break;
          end else begin
            waited++;
            if (waited > WAIT_LIMIT) begin
              hung = 1'b1;
              break;
            end
          end
        end

        // The bus is dropped at the clock edge itself, in reset, so that it is free before the
        // claimed cycle even when the reset lasts a single cycle.
        if (cut) begin
          cut_by_reset = 1'b1;
          cancelled++;
          psel = 1'b0;
          penable = 1'b0;
          busy = 1'b0;
          continue;
        end
        break;
      end

      if (hung) begin
        errors++;
        $display("%0t apb: %0s 0x%04h not completed after %0d wait states", $time,
                 write ? "write" : "read", addr, waited);
        rdata = 'x;
        err = 1'b1;
      end else begin
        rdata = prdata;
        err = pslverr;
      end
      last_wait_states = waited;
      transfers++;
      last_end_cycle = cycle;

      // idle, with the bus lines left at random values
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'($urandom);
      paddr = 16'($urandom);
      pwdata = 32'($urandom);
      pstrb = 4'($urandom);
      end_time = $realtime;
      busy = 1'b0;
    endtask
  endclass

  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic err);
    logic [31:0] unused;
    bus::transfer(1'b1, addr, data, strb, 1'b0, unused, err);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic err);
    bus::transfer(1'b0, addr, 32'h0, 4'h0, 1'b0, data, err);
  endtask

  // Waits for the next reset and starts the transfer in the first cycle after it.
  task automatic write_at_release(input logic [15:0] addr, input logic [31:0] data,
                                  input logic [3:0] strb, output logic err);
    logic [31:0] unused;
    bus::transfer(1'b1, addr, data, strb, 1'b1, unused, err);
  endtask

  task automatic read_at_release(input logic [15:0] addr, output logic [31:0] data,
                                 output logic err);
    bus::transfer(1'b0, addr, 32'h0, 4'h0, 1'b1, data, err);
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // PROTOCOL CHECKS
  always_ff @(posedge clk) begin
    if (!rst_n || !(psel && penable) || pready) wait_count <= 0;
    else wait_count <= wait_count + 1;
  end

  property enable_needs_select;
    @(posedge clk) penable |-> psel;
  endproperty

  property setup_then_access;
    @(posedge clk) psel && !penable |=> cut_by_reset || psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    ) && $stable(
        pstrb
    ) && $stable(
        pprot
    );
  endproperty

  // A transfer given up in reset for a transfer at release ends without its access phase.
  property stable_while_waiting;
    @(posedge clk) psel && penable && !(pready && rst_n) |=> cut_by_reset || psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    ) && $stable(
        pstrb
    ) && $stable(
        pprot
    );
  endproperty

  property access_ends;
    @(posedge clk) psel && penable && pready && rst_n |=> !penable;
  endproperty

  property read_strobes_low;
    @(posedge clk) psel && !pwrite |-> pstrb == 4'b0000;
  endproperty

  property no_ready_in_reset;
    @(posedge clk) !rst_n |-> !pready;
  endproperty

  property ready_known;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(
        pready
    );
  endproperty

  // Read data is left to the caller, because an unwritten RAM word may read unknown.
  property response_known;
    @(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
        pslverr
    );
  endproperty

  property wait_limit;
    @(posedge clk) wait_count <= WAIT_LIMIT;
  endproperty

  function automatic void protocol_error(string message);
    errors++;
    $display("%0t apb: %s", $time, message);
  endfunction

  assert property (enable_needs_select)
  else protocol_error("penable without psel");

  assert property (setup_then_access)
  else protocol_error("setup phase not followed by a stable access phase");

  assert property (stable_while_waiting)
  else protocol_error("transfer changed while waiting");

  assert property (access_ends)
  else protocol_error("access phase held after pready");

  assert property (read_strobes_low)
  else protocol_error("strobes set on a read");

  assert property (no_ready_in_reset)
  else protocol_error("pready high while rst_n is low");

  assert property (ready_known)
  else protocol_error("pready unknown in the access phase");

  assert property (response_known)
  else protocol_error("pslverr unknown at the end of a transfer");

  assert property (wait_limit)
  else protocol_error($sformatf("more than %0d wait states", WAIT_LIMIT));

endmodule
