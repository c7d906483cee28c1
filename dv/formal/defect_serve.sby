[tasks]
bound
reach

[options]
bound: mode prove
bound: depth 1
reach: mode cover
reach: depth 30

[engines]
smtbmc bitwuzla

[script]
bound: read_slang bs_pkg.sv bs_defect_pkg.sv bs_defect_lru.sv bs_defect_tags.sv bs_defect_serve_formal.sv --top bs_defect_serve_formal
reach: read_slang -DBS_Z=16 -DBS_CACHE_WAYS=2 -DBS_CACHE_SETS=2 -DBS_NUM_MSHRS=2 bs_pkg.sv bs_defect_pkg.sv bs_defect_lru.sv bs_defect_tags.sv bs_defect_serve_formal.sv --top bs_defect_serve_formal -G EXPAND_CYCLES=4 -G LOAD_CYCLES=2
prep -top bs_defect_serve_formal

[files]
rtl/bs_pkg.sv
rtl/bs_defect_pkg.sv
rtl/bs_defect_lru.sv
rtl/bs_defect_tags.sv
dv/formal/bs_defect_serve_formal.sv
