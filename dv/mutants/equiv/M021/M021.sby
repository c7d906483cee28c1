[options]
mode prove
# The two copies differ only in the zero counts of slots not armed since reset, which the miter
# states as assertions. k-induction over them proves the miter without a bound. The depth also
# bounds the base case, and the control's fault first shows two cycles after reset, so a depth
# under 3 leaves the control undecided.
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang bs_pkg.sv bs_rx_if.sv bs_slot_if.sv bs_popcount.sv gold_bs_sense_rx.sv gate_bs_sense_rx.sv bs_sense_rx_miter.sv --top bs_sense_rx_miter
prep -top bs_sense_rx_miter

[files]
bs_pkg.sv gold/bs_pkg.sv
bs_rx_if.sv gold/bs_rx_if.sv
bs_slot_if.sv gold/bs_slot_if.sv
bs_popcount.sv gold/bs_popcount.sv
gold_bs_sense_rx.sv gold/bs_sense_rx.sv
gate_bs_sense_rx.sv gate/bs_sense_rx.sv
bs_sense_rx_miter.sv bs_sense_rx_miter.sv
