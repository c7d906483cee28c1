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
rtl/checkers/bs_ram_checker.sv
dv/tb_ram/tb_ram_1rw_case.sv
dv/tb_ram/tb_ram_1r1w_case.sv
dv/tb_ram/tb_ram.sv
