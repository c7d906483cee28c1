rtl/bs_learn_scan.sv
rtl/bs_learn_lists.sv
rtl/bs_learn_select.sv
rtl/bs_stuck_learner.sv
