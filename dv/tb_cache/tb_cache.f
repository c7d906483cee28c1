rtl/bs_pkg.sv
rtl/bs_defect_pkg.sv
rtl/bs_slot_if.sv
rtl/bs_defect_if.sv
rtl/bs_learn_if.sv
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
-f rtl/bs_defect_cache.f
rtl/checkers/bs_ram_checker.sv
rtl/checkers/bs_defect_cache_checker.sv
rtl/checkers/bs_defect_cache_bind.sv
dv/cover/bs_defect_cache_cover.sv
+incdir+dv/tb_cache
dv/tb_cache/tb_cache_pkg.sv
dv/tb_cache/tb_cache_dram.sv
dv/tb_cache/tb_cache.sv
