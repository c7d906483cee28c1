[tasks]
ownership
answer

[options]
mode bmc
ownership: depth 24
answer: depth 40

[engines]
abc bmc3

[script]
ownership: read_slang -DBS_Z=128 -DBS_CACHE_WAYS=2 -DBS_CACHE_SETS=2 -DBS_NUM_MSHRS=2 bs_pkg.sv bs_defect_pkg.sv bs_defect_if.sv bs_learn_if.sv bs_slot_if.sv bs_axi_if.sv bs_fakeregfile_model.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bs_ram_1r1w.sv bs_crc16_128.sv bs_defect_lru.sv bs_defect_tags.sv bs_defect_fill.sv bs_defect_answer.sv bs_defect_writeback.sv bs_mask_expander.sv bs_defect_cache.sv bs_defect_cache_formal.sv --top bs_defect_cache_formal
answer: read_slang -DBS_Z=128 -DBS_CACHE_WAYS=2 -DBS_CACHE_SETS=2 -DBS_NUM_MSHRS=2 bs_pkg.sv bs_defect_pkg.sv bs_defect_if.sv bs_learn_if.sv bs_slot_if.sv bs_axi_if.sv bs_fakeregfile_model.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bs_ram_1r1w.sv bs_crc16_128.sv bs_defect_lru.sv bs_defect_tags.sv bs_defect_fill.sv bs_defect_answer.sv bs_defect_writeback.sv bs_mask_expander.sv bs_defect_cache.sv bs_defect_cache_formal.sv --top bs_defect_cache_formal -G SCHED_IDLE=1
cutpoint w:u_cache.ram_read_data
prep -top bs_defect_cache_formal

[files]
rtl/bs_pkg.sv
rtl/bs_defect_pkg.sv
rtl/bs_defect_if.sv
rtl/bs_learn_if.sv
rtl/bs_slot_if.sv
rtl/bs_axi_if.sv
rtl/macros/bs_fakeregfile_model.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/bs_ram_1r1w.sv
rtl/bs_crc16_128.sv
rtl/bs_defect_lru.sv
rtl/bs_defect_tags.sv
rtl/bs_defect_fill.sv
rtl/bs_defect_answer.sv
rtl/bs_defect_writeback.sv
rtl/bs_mask_expander.sv
rtl/bs_defect_cache.sv
dv/formal/bs_defect_cache_formal.sv
