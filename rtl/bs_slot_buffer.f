rtl/bs_pkg.sv
rtl/bs_slot_if.sv
rtl/macros/bs_fakeram_model.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/bs_ram_1rw.sv
rtl/bs_slot_buffer.sv
