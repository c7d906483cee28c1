[options]
mode prove

[engines]
abc pdr

[script]
read_slang bs_pkg.sv bs_dec_pkg.sv bs_dec_issue.sv bs_dec_term.sv bs_dec_term_formal.sv --top bs_dec_term_formal
prep -top bs_dec_term_formal

[files]
rtl/bs_pkg.sv
rtl/bs_dec_pkg.sv
rtl/bs_dec_issue.sv
rtl/bs_dec_term.sv
dv/formal/bs_dec_term_formal.sv
