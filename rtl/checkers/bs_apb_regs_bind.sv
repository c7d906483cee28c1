// Checker of the register file.
bind bs_apb_regs bs_apb_regs_checker u_apb_regs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pready       (pready),
    .prdata       (prdata),
    .pslverr      (pslverr),
    .job_valid    (job.job_valid),
    .job_ready    (job.job_ready),
    .job          (job.job),
    .busy         (busy),
    .matrix_en    (matrix.en),
    .matrix_we    (matrix.we),
    .checking     (checking),
    .matrix_valid (matrix_valid_q),
    .irq          (irq),
    .irq_status   (irq_status),
    .irq_enable   (irq_enable_q),
    .write_pending(write_q != '0),
    .write_one_hot($onehot0(write_q))
);
