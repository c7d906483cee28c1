rtl/bs_defect_lru.sv
rtl/bs_defect_tags.sv
rtl/bs_defect_fill.sv
rtl/bs_defect_answer.sv
rtl/bs_defect_writeback.sv
rtl/bs_mask_expander.sv
rtl/bs_defect_cache.sv
