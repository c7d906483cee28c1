rtl/bs_pkg.sv
rtl/bs_dec_pkg.sv
rtl/bs_sched_pkg.sv
rtl/bs_defect_pkg.sv
rtl/bs_slot_if.sv
rtl/bs_dec_if.sv
rtl/bs_matrix_if.sv
rtl/bs_job_if.sv
rtl/bs_rx_if.sv
rtl/bs_drain_if.sv
rtl/bs_sense_req_if.sv
rtl/bs_defect_if.sv
rtl/bs_learn_if.sv
rtl/bs_learn_job_if.sv
rtl/bs_axi_if.sv
rtl/macros/bs_fakeram_model.sv
rtl/macros/bs_fakeregfile_model.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/bs_ram_1rw.sv
rtl/bs_ram_1r1w.sv
rtl/bs_llr_mapper.sv
rtl/bs_dec_rotate.sv
rtl/bs_dec_fetch.sv
rtl/bs_dec_issue.sv
rtl/bs_dec_front.sv
rtl/bs_dec_check_node.sv
rtl/bs_dec_record.sv
rtl/bs_dec_qfifo.sv
rtl/bs_dec_back.sv
rtl/bs_dec_term.sv
rtl/bs_ldpc_decoder.sv
rtl/bs_fifo.sv
rtl/bs_regs_matrix_check.sv
rtl/bs_regs_llr_tables.sv
rtl/bs_apb_regs.sv
rtl/bs_sched_order.sv
rtl/bs_job_scheduler.sv
rtl/bs_popcount.sv
rtl/bs_sense_rx.sv
rtl/bs_slot_buffer.sv
rtl/bs_crc32_128.sv
rtl/bs_crc16_128.sv
-f rtl/bs_defect_cache.f
-f rtl/bs_stuck_learner.f
rtl/bs_output_formatter.sv
rtl/bs_ldpc_top.sv
