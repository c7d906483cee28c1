rtl/bs_sched_pkg.sv
rtl/bs_fifo.sv
rtl/bs_regs_matrix_check.sv
rtl/bs_apb_regs.sv
rtl/bs_sched_order.sv
rtl/bs_job_scheduler.sv
