# The ports' virtual clock takes the tree's arrival at the registers from here on, at every step and
# in every SDC written. The setting is kept in the database.
align_virtual_clocks -follow
