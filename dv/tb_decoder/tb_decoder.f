-f rtl/bs_ldpc_decoder.f
rtl/checkers/bs_ram_checker.sv
rtl/checkers/bs_ldpc_decoder_checker.sv
rtl/checkers/bs_ldpc_decoder_bind.sv
dv/cover/bs_dec_term_cover.sv
+incdir+dv/tb_decoder
dv/model/bs_dec_model_pkg.sv
dv/tb_decoder/tb_decoder_pkg.sv
dv/tb_decoder/tb_decoder_slots.sv
dv/tb_decoder/tb_decoder.sv
