[tasks]
ownership
lookup
order

[options]
ownership: mode prove
ownership: depth 4
lookup: mode prove
order: mode bmc
order: depth 20

[engines]
ownership: smtbmc bitwuzla
lookup: abc pdr
order: smtbmc bitwuzla

[script]
ownership: read_slang -G GROUP=0 bs_pkg.sv bs_defect_pkg.sv bs_sched_pkg.sv bs_job_if.sv bs_sense_req_if.sv bs_rx_if.sv bs_dec_if.sv bs_drain_if.sv bs_defect_if.sv bs_learn_job_if.sv bs_fifo.sv bs_sched_order.sv bs_job_scheduler.sv bs_job_scheduler_formal.sv --top bs_job_scheduler_formal
lookup: read_slang -G GROUP=1 bs_pkg.sv bs_defect_pkg.sv bs_sched_pkg.sv bs_job_if.sv bs_sense_req_if.sv bs_rx_if.sv bs_dec_if.sv bs_drain_if.sv bs_defect_if.sv bs_learn_job_if.sv bs_fifo.sv bs_sched_order.sv bs_job_scheduler.sv bs_job_scheduler_formal.sv --top bs_job_scheduler_formal
order: read_slang -G GROUP=2 bs_pkg.sv bs_defect_pkg.sv bs_sched_pkg.sv bs_job_if.sv bs_sense_req_if.sv bs_rx_if.sv bs_dec_if.sv bs_drain_if.sv bs_defect_if.sv bs_learn_job_if.sv bs_fifo.sv bs_sched_order.sv bs_job_scheduler.sv bs_job_scheduler_formal.sv --top bs_job_scheduler_formal
prep -top bs_job_scheduler_formal

[files]
rtl/bs_pkg.sv
rtl/bs_defect_pkg.sv
rtl/bs_sched_pkg.sv
rtl/bs_job_if.sv
rtl/bs_sense_req_if.sv
rtl/bs_rx_if.sv
rtl/bs_dec_if.sv
rtl/bs_drain_if.sv
rtl/bs_defect_if.sv
rtl/bs_learn_job_if.sv
rtl/bs_fifo.sv
rtl/bs_sched_order.sv
rtl/bs_job_scheduler.sv
dv/formal/bs_job_scheduler_formal.sv
