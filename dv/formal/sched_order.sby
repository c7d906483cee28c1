[tasks]
count3
count4

[options]
mode prove

[engines]
abc pdr

[script]
count3: read_slang -G COUNT=3 bs_sched_order.sv bs_sched_order_checker.sv bs_sched_order_formal.sv --top bs_sched_order_formal
count4: read_slang -G COUNT=4 bs_sched_order.sv bs_sched_order_checker.sv bs_sched_order_formal.sv --top bs_sched_order_formal
prep -top bs_sched_order_formal

[files]
rtl/bs_sched_order.sv
rtl/checkers/bs_sched_order_checker.sv
dv/formal/bs_sched_order_formal.sv
