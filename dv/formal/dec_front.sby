[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang bs_pkg.sv bs_dec_pkg.sv bs_slot_if.sv bs_llr_mapper.sv bs_dec_rotate.sv bs_dec_front.sv bs_dec_front_formal.sv --top bs_dec_front_formal
prep -top bs_dec_front_formal

[files]
rtl/bs_pkg.sv
rtl/bs_dec_pkg.sv
rtl/bs_slot_if.sv
rtl/bs_llr_mapper.sv
rtl/bs_dec_rotate.sv
rtl/bs_dec_front.sv
dv/formal/bs_dec_front_formal.sv
