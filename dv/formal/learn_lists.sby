[tasks]
order
capacity

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
order: read_slang --unroll-limit=40000 -DBS_Z=16 -G GROUP=0 bs_pkg.sv bs_defect_pkg.sv bs_learn_lists.sv bs_learn_lists_formal.sv --top bs_learn_lists_formal
capacity: read_slang --unroll-limit=40000 -DBS_Z=16 -G GROUP=1 bs_pkg.sv bs_defect_pkg.sv bs_learn_lists.sv bs_learn_lists_formal.sv --top bs_learn_lists_formal
prep -top bs_learn_lists_formal

[files]
rtl/bs_pkg.sv
rtl/bs_defect_pkg.sv
rtl/bs_learn_lists.sv
dv/formal/bs_learn_lists_formal.sv
