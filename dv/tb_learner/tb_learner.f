rtl/bs_pkg.sv
rtl/bs_defect_pkg.sv
rtl/bs_slot_if.sv
rtl/bs_learn_if.sv
rtl/bs_learn_job_if.sv
rtl/bs_crc16_128.sv
-f rtl/bs_stuck_learner.f
rtl/checkers/bs_stuck_learner_checker.sv
rtl/checkers/bs_stuck_learner_bind.sv
dv/cover/bs_stuck_learner_cover.sv
dv/tb_learner/tb_learner_model_pkg.sv
dv/tb_learner/tb_learner.sv
