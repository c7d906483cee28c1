[options]
mode prove

[engines]
abc pdr

[script]
read_slang bs_fifo.sv bs_fifo_formal.sv --top bs_fifo_formal
prep -top bs_fifo_formal

[files]
rtl/bs_fifo.sv
dv/formal/bs_fifo_formal.sv
