# The ports' virtual clock takes the tree's arrival at the registers of the mode of commands, at every
# later step of the session.
align_virtual_clocks -follow
