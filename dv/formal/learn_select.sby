[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DBS_Z=16 bs_pkg.sv bs_defect_pkg.sv bs_learn_select.sv bs_learn_select_formal.sv --top bs_learn_select_formal
prep -top bs_learn_select_formal

[files]
rtl/bs_pkg.sv
rtl/bs_defect_pkg.sv
rtl/bs_learn_select.sv
dv/formal/bs_learn_select_formal.sv
