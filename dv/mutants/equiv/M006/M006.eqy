[gold]
read_slang gold/bs_pkg.sv gold/bs_dec_pkg.sv gold/bs_dec_issue.sv --top bs_dec_issue
prep -top bs_dec_issue
memory_map
setundef -undriven -zero

[gate]
read_slang gate/bs_pkg.sv gate/bs_dec_pkg.sv gate/bs_dec_issue.sv --top bs_dec_issue
prep -top bs_dec_issue
memory_map
setundef -undriven -zero

# The reset value of next_slot_q is read only after a start handshake has loaded the register.
# next_valid_q and load stay unmatched, so the partition of slot_q holds the whole next-frame
# register and its proof can see that link.
[match *]
gold-nomatch next_slot_q
gold-nomatch next_valid_q
gold-nomatch load

# Both strategies prove without a bound: k-induction up to 5 steps, then PDR.
[strategy induction]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
