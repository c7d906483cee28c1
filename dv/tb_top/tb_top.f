-f rtl/bs_ldpc_top.f
rtl/checkers/bs_ram_checker.sv
rtl/checkers/bs_fifo_checker.sv
rtl/checkers/bs_fifo_bind.sv
rtl/checkers/bs_apb_regs_checker.sv
rtl/checkers/bs_apb_regs_bind.sv
rtl/checkers/bs_job_scheduler_checker.sv
rtl/checkers/bs_job_scheduler_bind.sv
rtl/checkers/bs_sense_rx_checker.sv
rtl/checkers/bs_sense_rx_bind.sv
rtl/checkers/bs_slot_buffer_checker.sv
rtl/checkers/bs_slot_buffer_bind.sv
rtl/checkers/bs_output_formatter_checker.sv
rtl/checkers/bs_output_formatter_bind.sv
rtl/checkers/bs_ldpc_decoder_checker.sv
rtl/checkers/bs_ldpc_decoder_bind.sv
rtl/checkers/bs_defect_cache_checker.sv
rtl/checkers/bs_defect_cache_bind.sv
rtl/checkers/bs_stuck_learner_checker.sv
rtl/checkers/bs_stuck_learner_bind.sv
rtl/checkers/bs_sched_order_checker.sv
rtl/checkers/bs_sched_order_bind.sv
rtl/checkers/bs_ldpc_top_checker.sv
rtl/checkers/bs_ldpc_top_bind.sv
dv/cover/bs_apb_regs_cover.sv
dv/cover/bs_job_scheduler_cover.sv
dv/cover/bs_sense_rx_cover.sv
dv/cover/bs_dec_term_cover.sv
dv/cover/bs_defect_cache_cover.sv
dv/cover/bs_stuck_learner_cover.sv
dv/cover/bs_ldpc_top_cover.sv
+incdir+dv/tb_top
dv/model/bs_dec_model_pkg.sv
dv/model/bs_ref_stall_pkg.sv
dv/model/bs_ref_defect_pkg.sv
dv/model/bs_ref_learner_pkg.sv
dv/model/bs_ref_model_pkg.sv
dv/model/bs_ref_regs_pkg.sv
dv/tb_decoder/tb_decoder_pkg.sv
dv/tb_top/bs_tb_apb_master.sv
dv/tb_top/bs_tb_flash_model.sv
dv/tb_top/bs_tb_out_sink.sv
dv/tb_top/bs_tb_dram_slave.sv
dv/tb_top/bs_tb_order_monitor.sv
dv/tb_top/tb_top.sv
