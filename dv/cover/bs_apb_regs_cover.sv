// Cover points of the register file: refused accesses and queue events that meet a transfer.
module bs_apb_regs_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        setup,
    input logic        pready,
    input logic        decode,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic        is_matrix,
    input logic        locked,
    input logic        busy,
    input logic        matrix_valid,
    input logic        job_full,
    input logic        job_take,
    input logic        cpl_empty,
    input logic        cpl_pop,
    input logic        cpl_push
);

  localparam logic [15:0] ADDR_JOB_SUBMIT = 16'h0044;
  localparam logic [15:0] ADDR_CPL_POP = 16'h004C;
  localparam logic [15:0] ADDR_MATRIX_COMMIT = 16'h0050;

  logic write;

  assign write = decode && pwrite;

  // REQUEST TIMING
  request_after_response :
  cover property (@(posedge clk) disable iff (!rst_n) pready ##1 setup);

  // MEETINGS OF THE REGISTER MAP
  meet_submit_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      write && paddr == ADDR_JOB_SUBMIT && job_full);
  meet_pop_empty :
  cover property (@(posedge clk) disable iff (!rst_n) write && paddr == ADDR_CPL_POP && cpl_empty);
  meet_push_at_pop :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_pop && cpl_push);
  meet_take_at_submit :
  cover property (@(posedge clk) disable iff (!rst_n)
      write && paddr == ADDR_JOB_SUBMIT && job_take);
  meet_matrix_write_busy :
  cover property (@(posedge clk) disable iff (!rst_n) write && is_matrix && busy);
  meet_matrix_commit_busy :
  cover property (@(posedge clk) disable iff (!rst_n) write && paddr == ADDR_MATRIX_COMMIT && busy);
  meet_submit_matrix_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
      write && paddr == ADDR_JOB_SUBMIT && !matrix_valid);
  meet_locked_busy :
  cover property (@(posedge clk) disable iff (!rst_n) write && locked && busy);

endmodule

bind bs_apb_regs bs_apb_regs_cover u_apb_regs_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .setup       (setup),
    .pready      (pready),
    .decode      (decode),
    .pwrite      (pwrite_q),
    .paddr       (addr_q),
    .is_matrix   (is_matrix),
    .locked      (locked),
    .busy        (busy),
    .matrix_valid(matrix_valid_q),
    .job_full    (job_full),
    .job_take    (job.job_valid && job.job_ready),
    .cpl_empty   (cpl_empty),
    .cpl_pop     (cpl_pop),
    .cpl_push    (job.cpl_valid && job.cpl_ready)
);
