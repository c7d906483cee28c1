[tasks]
order
capacity
keeps

[options]
mode prove
order: depth 1
keeps: depth 1

[engines]
order: smtbmc bitwuzla
capacity: abc pdr
keeps: smtbmc bitwuzla

[script]
order: read_slang -DBS_Z=16 -G GROUP=0 bs_pkg.sv bs_defect_pkg.sv bs_learn_lists.sv bs_learn_lists_formal.sv --top bs_learn_lists_formal
capacity: read_slang -DBS_Z=16 -G GROUP=1 bs_pkg.sv bs_defect_pkg.sv bs_learn_lists.sv bs_learn_lists_formal.sv --top bs_learn_lists_formal
keeps: read_slang -DBS_Z=16 -G GROUP=2 bs_pkg.sv bs_defect_pkg.sv bs_learn_lists.sv bs_learn_lists_formal.sv --top bs_learn_lists_formal
prep -top bs_learn_lists_formal

[files]
rtl/bs_pkg.sv
rtl/bs_defect_pkg.sv
rtl/bs_learn_lists.sv
dv/formal/bs_learn_lists_formal.sv
