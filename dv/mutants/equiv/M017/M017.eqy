[gold]
read_slang gold/bs_pkg.sv gold/bs_defect_pkg.sv gold/bs_sched_pkg.sv gold/bs_job_if.sv gold/bs_sense_req_if.sv gold/bs_rx_if.sv gold/bs_dec_if.sv gold/bs_drain_if.sv gold/bs_defect_if.sv gold/bs_learn_job_if.sv gold/bs_fifo.sv gold/bs_sched_order.sv gold/bs_job_scheduler.sv --top bs_job_scheduler --allow-toplevel-iface-ports
prep -top bs_job_scheduler
flatten
memory_map
setundef -undriven -zero

[gate]
read_slang gate/bs_pkg.sv gate/bs_defect_pkg.sv gate/bs_sched_pkg.sv gate/bs_job_if.sv gate/bs_sense_req_if.sv gate/bs_rx_if.sv gate/bs_dec_if.sv gate/bs_drain_if.sv gate/bs_defect_if.sv gate/bs_learn_job_if.sv gate/bs_fifo.sv gate/bs_sched_order.sv gate/bs_job_scheduler.sv --top bs_job_scheduler --allow-toplevel-iface-ports
prep -top bs_job_scheduler
flatten
memory_map
setundef -undriven -zero

# The default of ready_push_slot reaches the ready queue only with ready_push low, when the queue
# writes nothing. The push and its data stay unmatched, so each entry's partition sees both.
[match *]
gold-nomatch ready_push_slot
gold-nomatch ready_push
gold-nomatch u_ready_order.push_data
gold-nomatch u_ready_order.push

# Both strategies prove without a bound: k-induction up to 5 steps, then PDR.
[strategy induction]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
