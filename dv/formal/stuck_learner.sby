[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DBS_Z=16 bs_pkg.sv bs_defect_pkg.sv bs_learn_job_if.sv bs_learn_if.sv bs_slot_if.sv bs_crc16_128.sv bs_learn_scan.sv bs_learn_lists.sv bs_learn_select.sv bs_stuck_learner.sv bs_stuck_learner_formal.sv --top bs_stuck_learner_formal
prep -top bs_stuck_learner_formal
# The outputs of the lists, the selection and the CRC are cut to free values, which only widens
# what the run sequence can see.
cutpoint w:u_learner.old_position w:u_learner.new_full w:u_learner.new_count w:u_learner.alive_count w:u_learner.candidate_valid w:u_learner.candidate_key w:u_learner.merge_busy w:u_learner.merged_slot w:u_learner.merged_count w:u_learner.select_busy w:u_learner.keep w:u_learner.crc_last w:u_learner.crc
opt_clean

[files]
rtl/bs_pkg.sv
rtl/bs_defect_pkg.sv
rtl/bs_learn_job_if.sv
rtl/bs_learn_if.sv
rtl/bs_slot_if.sv
rtl/bs_crc16_128.sv
rtl/bs_learn_scan.sv
rtl/bs_learn_lists.sv
rtl/bs_learn_select.sv
rtl/bs_stuck_learner.sv
dv/formal/bs_stuck_learner_formal.sv
