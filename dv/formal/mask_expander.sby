[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -DBS_Z=16 -DBS_CACHE_WAYS=2 -DBS_CACHE_SETS=2 -DBS_NUM_MSHRS=2 bs_pkg.sv bs_defect_pkg.sv bs_mask_expander.sv bs_mask_expander_formal.sv --top bs_mask_expander_formal
prep -top bs_mask_expander_formal

[files]
rtl/bs_pkg.sv
rtl/bs_defect_pkg.sv
rtl/bs_mask_expander.sv
dv/formal/bs_mask_expander_formal.sv
